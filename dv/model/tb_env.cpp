// ============================================================================
// tb_env.cpp : configuration helpers, error log and beat geometry
// ============================================================================

#include "tb_env.h"

#include <cstdlib>

namespace tb {

Env env;

const char* resp_name(int resp) {
  static const char* names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

const char* burst_name(int burst) {
  static const char* names[] = {"FIXED", "INCR", "WRAP", "RSVD"};
  return names[burst & 3];
}

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------

static int ring_hops(int from, int to, int size) {
  int offset = ((to - from) % size + size) % size;
  return offset <= size - offset ? offset : size - offset;
}

int Config::hops(int a, int b) const {
  return map_x.distance(tile_x(a), tile_x(b)) + map_y.distance(tile_y(a), tile_y(b));
}

// ----------------------------------------------------------------------------
// Harvest map
// ----------------------------------------------------------------------------

void LineMap::decode(int length, uint32_t bits) {
  size     = length;
  disabled = bits & ((1u << length) - 1);
  line     = disabled != 0;
  count    = 0;
  start    = 0;
  int runs = 0;
  for (int index = 0; index < size; ++index) {
    bool off      = !enabled(index);
    bool before   = !enabled((index + size - 1) % size);
    count += !off;
    if (!off && before) {
      if (!runs) start = index;
      ++runs;
    }
  }
  valid = count > 0 && runs <= 1;

  order.clear();
  position.assign(size, -1);
  for (int step = 0; step < size; ++step) {
    int index = (start + step) % size;
    if (!enabled(index)) continue;
    position[index] = int(order.size());
    order.push_back(index);
  }
  // No enabled index leaves nothing to address, so index 0 stands in
  if (order.empty()) {
    order.push_back(0);
    position[0] = 0;
    count       = 0;
  }
}

// Line distance in a line dimension, ring distance otherwise
int LineMap::distance(int from, int to) const {
  if (!line) return ring_hops(from, to, size);
  int low = position[from], high = position[to];
  return low > high ? low - high : high - low;
}

void Config::set_map(uint32_t disabled_x, uint32_t disabled_y) {
  map_x.decode(num_x, disabled_x);
  map_y.decode(num_y, disabled_y);
}

uint64_t Config::net_addr(int x, int y, uint64_t local) const {
  int      low   = local_addr_width;
  uint64_t above = (low + 8 >= 64) ? 0 : (net_base & addr_mask() & ~((1ull << (low + 8)) - 1));
  uint64_t local_mask = (1ull << low) - 1;
  return above | (uint64_t(y & 15) << (low + 4)) | (uint64_t(x & 15) << low) | (local & local_mask);
}

uint64_t Config::outside_addr(uint64_t local) const {
  uint64_t top = 1ull << (axi_addr_width - 1);
  return net_addr(0, 0, local) ^ top;
}

// ----------------------------------------------------------------------------
// Error log
// ----------------------------------------------------------------------------

void Env::error(const char* fmt, ...) {
  ++errors;
  if (errors > error_limit) return;
  char    text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("ERROR  [%s seed %llu noc cycle %llu] %s\n", test_name.c_str(), (unsigned long long)seed,
         (unsigned long long)noc_cycle, text);
  if (errors == error_limit) printf("ERROR  further errors suppressed\n");
  fflush(stdout);
}

void Env::note(const char* fmt, ...) {
  char    text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("%s\n", text);
  fflush(stdout);
}

// ----------------------------------------------------------------------------
// Beat geometry
// ----------------------------------------------------------------------------

std::vector<uint64_t> beat_addresses(uint64_t start, int len, int size, int burst) {
  std::vector<uint64_t> out;
  uint64_t              bytes   = 1ull << size;
  uint64_t              aligned = start & ~(bytes - 1);
  uint64_t              window  = bytes * uint64_t(len + 1);
  uint64_t              lower   = (start / window) * window;
  for (int beat = 0; beat <= len; ++beat) {
    if (beat == 0 || burst == kFixed) {
      out.push_back(start);
    } else if (burst == kWrap) {
      uint64_t addr = aligned + uint64_t(beat) * bytes;
      if (addr >= lower + window) addr -= window;
      out.push_back(addr);
    } else {
      out.push_back(aligned + uint64_t(beat) * bytes);
    }
  }
  return out;
}

void beat_lanes(uint64_t addr, int size, int data_bytes, int& low, int& high) {
  uint64_t bytes   = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t bus     = addr & ~uint64_t(data_bytes - 1);
  low              = int(addr - bus);
  high             = int(aligned + bytes - 1 - bus);
}

uint8_t mem_init_byte(int tile, uint64_t addr) {
  uint64_t value = (addr * 0x9E3779B97F4A7C15ull) ^ (uint64_t(tile + 1) * 0xC2B2AE3D27D4EB4Full) ^
                   (env.seed * 0x165667B19E3779F9ull);
  value ^= value >> 29;
  value *= 0xBF58476D1CE4E5B9ull;
  value ^= value >> 32;
  return uint8_t(value);
}

}  // namespace tb
