// ============================================================================
// tb_env.h : configuration, random source and error log
// ============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace tb {

// ----------------------------------------------------------------------------
// AXI encodings
// ----------------------------------------------------------------------------

enum Resp : int { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };
enum Burst : int { kFixed = 0, kIncr = 1, kWrap = 2 };

inline int resp_rank(int resp) {
  if (resp == kDecerr) return 2;
  if (resp == kSlverr) return 1;
  return 0;
}

inline int resp_worst(int a, int b) { return resp_rank(a) >= resp_rank(b) ? a : b; }

const char* resp_name(int resp);
const char* burst_name(int burst);

// ----------------------------------------------------------------------------
// Disabled indices of one dimension
// ----------------------------------------------------------------------------

// A dimension with a disabled run is a line of its enabled indices in ring
// order from start. Tests address the enabled tiles by logical index, which
// order translates to physical. An invalid map still orders its enabled
// indices, so that tests can name its tiles, but the design decodes no
// network address on it.
struct LineMap {
  int              size     = 1;
  uint32_t         disabled = 0;
  bool             valid    = true;
  bool             line     = false;
  int              start    = 0;
  int              count    = 1;
  std::vector<int> order;
  std::vector<int> position;

  void decode(int length, uint32_t bits);
  bool enabled(int index) const { return !(disabled >> index & 1); }
  int  span() const { return int(order.size()); }
  int  physical(int logical) const { return order[((logical % span()) + span()) % span()]; }
  int  distance(int from, int to) const;
};

// ----------------------------------------------------------------------------
// Design configuration, as elaborated
// ----------------------------------------------------------------------------

struct Config {
  int      num_x            = 1;
  int      num_y            = 1;
  int      flit_width       = 256;
  int      vc_adaptive      = 1;
  int      vc_escape        = 1;
  int      vc_mcast         = 1;
  int      buf_packets      = 2;
  int      link_stages      = 0;
  int      axi_data_width   = 512;
  int      axi_id_width     = 6;
  int      axi_addr_width   = 40;
  int      local_addr_width = 24;
  int      targ_outstanding = 16;
  uint64_t net_base         = 0;
  bool     tile_sync        = false;
  int      red_slots        = 8;

  int tiles() const { return num_x * num_y; }
  int data_bytes() const { return axi_data_width / 8; }
  int max_size() const {
    int size = 0;
    while ((1 << (size + 1)) <= data_bytes()) ++size;
    return size;
  }
  int max_pkt() const { return 1 + 2048 / flit_width; }
  int tile_x(int tile) const { return tile % num_x; }
  int tile_y(int tile) const { return tile / num_x; }
  int tile_at(int x, int y) const {
    return ((y % num_y + num_y) % num_y) * num_x + ((x % num_x + num_x) % num_x);
  }
  int hops(int a, int b) const;

  // Harvest map, set by the test before the first reset ends
  LineMap map_x;
  LineMap map_y;
  bool    harvested = false;

  void set_map(uint32_t disabled_x, uint32_t disabled_y);
  bool map_valid() const { return map_x.valid && map_y.valid; }
  bool tile_on(int tile) const {
    return map_x.enabled(tile_x(tile)) && map_y.enabled(tile_y(tile));
  }
  int  enabled_tiles() const { return map_x.count * map_y.count; }
  int  logical_x(int tile) const { return map_x.position[tile_x(tile)]; }
  int  logical_y(int tile) const { return map_y.position[tile_y(tile)]; }
  int  logical_tile(int x, int y) const { return tile_at(map_x.physical(x), map_y.physical(y)); }
  int  logical_tiles() const { return map_x.span() * map_y.span(); }
  int  logical_at(int index) const {
    return logical_tile(index % map_x.span(), index / map_x.span() % map_y.span());
  }
  uint32_t harvest_reg() const { return map_x.disabled | map_y.disabled << 16; }
  uint32_t logical_reg(int tile) const {
    if (!map_valid()) return 0;
    return uint32_t(logical_x(tile)) | uint32_t(logical_y(tile)) << 8 |
           uint32_t(map_x.count) << 16 | uint32_t(map_y.count) << 24;
  }
  uint32_t status_fixed() const { return map_valid() ? 0 : 0x10u; }
  uint32_t irq_all() const { return harvested ? 0x1Fu : 0xFu; }
  uint64_t tile_addr(int tile, uint64_t local) const {
    return net_addr(logical_x(tile), logical_y(tile), local);
  }

  uint64_t addr_mask() const {
    return axi_addr_width >= 64 ? ~0ull : ((1ull << axi_addr_width) - 1);
  }
  uint64_t net_addr(int x, int y, uint64_t local) const;
  uint64_t outside_addr(uint64_t local) const;
};

// ----------------------------------------------------------------------------
// Run context shared by every model
// ----------------------------------------------------------------------------

class Env {
 public:
  Config      cfg;
  uint64_t    seed           = 1;
  uint64_t    noc_cycle      = 0;
  uint64_t    tile_cycle     = 0;
  uint64_t    time_ps        = 0;
  uint64_t    noc_period_ps  = 2222;
  uint64_t    tile_period_ps = 2222;
  uint64_t    last_progress  = 0;
  int         errors         = 0;
  int         error_limit    = 30;
  bool        configured     = false;
  std::string test_name;

  std::mt19937_64                 rng{1};
  std::map<std::string, uint64_t> covers;

  void     error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void     note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  uint64_t rand_below(uint64_t limit) { return limit ? rng() % limit : 0; }
  int      rand_range(int low, int high) { return low + int(rand_below(uint64_t(high - low + 1))); }
  bool     chance(int percent) { return percent >= 100 || int(rng() % 100) < percent; }
  void     cover(const std::string& name, uint64_t count = 1) { covers[name] += count; }
  void     progress() { last_progress = noc_cycle; }
};

extern Env env;

// ----------------------------------------------------------------------------
// AXI beat geometry
// ----------------------------------------------------------------------------

// Beat start addresses of a burst, as the AXI rules give them
std::vector<uint64_t> beat_addresses(uint64_t start, int len, int size, int burst);

// Byte lanes [low, high] that a beat at addr of 2^size bytes occupies
void beat_lanes(uint64_t addr, int size, int data_bytes, int& low, int& high);

// Initial content of tile memory, the same for the SRAM models and the reference
uint8_t mem_init_byte(int tile, uint64_t addr);

}  // namespace tb
