// ============================================================================
// stall_count.h : stall causes counted over a throughput window
// ============================================================================

#pragma once

namespace tb {

void stall_window(bool open);
void stall_clock(bool noc_edge, bool tile_edge);
void stall_report();

}  // namespace tb
