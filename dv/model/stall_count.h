// ============================================================================
// stall_count.h : stall causes counted over a throughput window
// ============================================================================

#pragma once

#include <cstdint>

namespace tb {

void stall_window(bool open);
void stall_clock(bool noc_edge, bool tile_edge);
void stall_report();

// Response flits handed to a tile inside every window so far
uint64_t stall_ejected(int tile);

}  // namespace tb
