// ============================================================================
// stress_test.cpp : saturating mix of unicast, multicast and reads
// ============================================================================

#include <algorithm>

#include "mcast_model.h"
#include "test_case.h"

namespace tb {

static int percent_of(const std::vector<std::string>& words, const std::string& key,
                      int fallback) {
  for (size_t index = 2; index < words.size(); ++index)
    if (words[index].rfind(key + "=", 0) == 0)
      return int(std::stoul(words[index].substr(key.size() + 1), nullptr, 0));
  return fallback;
}

// ----------------------------------------------------------------------------
// saturate COUNT [mcast=PCT] [read=PCT]
// ----------------------------------------------------------------------------

// Each source owns a run of 256-byte blocks at every tile: one block that it
// fills and then reads, blocks for unicast writes cycled per destination, and
// blocks for multicast writes. Sources never share a block, so the model's
// block locks hold back no source and the queues stay full.
void TestCase::saturate(const Command& command) {
  const Config& cfg      = env.cfg;
  const auto&   words    = command.words;
  uint64_t      count    = std::stoull(words[1], nullptr, 0);
  int           mcast_pct = percent_of(words, "mcast", 20);
  int           read_pct  = percent_of(words, "read", 10);
  int           tiles    = cfg.tiles();
  int           size     = cfg.max_size();
  int           len      = 256 / cfg.data_bytes() - 1;

  uint64_t blocks = std::min<uint64_t>(64, (1ull << cfg.local_addr_width) / 256 / uint64_t(tiles));
  if (blocks < 4) {
    env.error("line %d: the local space holds %llu blocks per source, saturate needs 4",
              command.line, (unsigned long long)blocks);
    return;
  }
  uint64_t mcast_blocks   = blocks / 4;
  uint64_t unicast_blocks = blocks - 1 - mcast_blocks;
  auto     local_of       = [&](int src, uint64_t block) {
    return (uint64_t(src) * blocks + block) * 256;
  };
  auto unicast = [&](int src, int dst, bool write, uint64_t local) {
    uint64_t addr = cfg.net_addr(cfg.tile_x(dst), cfg.tile_y(dst), local);
    uint32_t id   = uint32_t(env.rand_below(uint64_t(ids)));
    return make_txn(src, write, addr, len, size, kIncr, id, "full", int(env.rand_below(8)),
                    int(env.rand_below(16)), 0, 0);
  };

  for (int src = 0; src < tiles; ++src) {
    // Read block at every tile
    for (int dst = 0; dst < tiles; ++dst) push(src, unicast(src, dst, true, local_of(src, 0)));
    push_wait(src);

    std::vector<uint64_t> next_block(size_t(tiles), 0);
    uint64_t              next_mcast = 0;
    for (uint64_t done = 0; done < count; ++done) {
      int pick = env.rand_range(0, 99);
      int dst  = int(env.rand_below(uint64_t(tiles)));
      if (pick < read_pct) {
        push(src, unicast(src, dst, false, local_of(src, 0)));
      } else if (pick < read_pct + mcast_pct) {
        // Entry 0 broadcasts, the others hold the test's random windows
        int            entry  = env.chance(50) ? 0 : env.rand_range(1, 7);
        const McEntry& window = mcast.tables[src][entry];
        uint64_t local = local_of(src, 1 + unicast_blocks + next_mcast++ % mcast_blocks);
        uint64_t addr  = ((window.base & window.mask) | (local & ~window.mask)) & cfg.addr_mask();
        uint32_t id    = uint32_t(env.rand_below(uint64_t(ids)));
        push(src, make_txn(src, true, addr, len, size, kIncr, id, "full", 0,
                           int(env.rand_below(16)), 0, 0));
      } else {
        uint64_t block = 1 + next_block[size_t(dst)]++ % unicast_blocks;
        push(src, unicast(src, dst, true, local_of(src, block)));
      }
    }
  }
}

}  // namespace tb
