// ============================================================================
// red_test.cpp : test file commands for in-network reduction
// ============================================================================

#include <algorithm>
#include <cstring>
#include <sstream>

#include "mcast_model.h"
#include "red_model.h"
#include "test_case.h"

namespace tb {

namespace {

uint64_t value_of(const std::string& text) { return std::stoull(text, nullptr, 0); }

std::string option(const std::vector<std::string>& words, size_t from, const std::string& key,
                   const std::string& fallback) {
  for (size_t index = from; index < words.size(); ++index)
    if (words[index].rfind(key + "=", 0) == 0) return words[index].substr(key.size() + 1);
  return fallback;
}

bool flag(const std::vector<std::string>& words, size_t from, const std::string& key) {
  for (size_t index = from; index < words.size(); ++index)
    if (words[index] == key) return true;
  return false;
}

int coord(const std::string& text, int span) {
  if (text == "last") return span - 1;
  if (text == "mid") return span / 2;
  return int(value_of(text)) % span;
}

ApbOp& queue(int tile, ApbOp::Kind kind, uint32_t addr, uint32_t data, const std::string& name) {
  ApbOp op;
  op.kind = kind;
  op.addr = addr;
  op.data = data;
  op.name = name;
  op.prot = uint32_t(env.rand_below(8));
  bench.apbs[tile]->ops.push_back(op);
  return bench.apbs[tile]->ops.back();
}

std::string group_name(const char* name, int group) {
  return std::string(name) + "[" + std::to_string(group) + "]";
}

// Register writes of one group at one tile, then ACTIVE and a read-back
void queue_program(int tile, int group) {
  const RedTile& rt   = red.tiles[tile][group];
  uint32_t       ctrl = red.ctrl_value(tile, group);
  queue(tile, ApbOp::kWrite, red_reg(group, kRedBaseLo), uint32_t(rt.base), group_name("RED_BASE_LO", group));
  queue(tile, ApbOp::kWrite, red_reg(group, kRedBaseHi), uint32_t(rt.base >> 32), group_name("RED_BASE_HI", group));
  queue(tile, ApbOp::kWrite, red_reg(group, kRedMaskLo), uint32_t(rt.mask), group_name("RED_MASK_LO", group));
  queue(tile, ApbOp::kWrite, red_reg(group, kRedMaskHi), uint32_t(rt.mask >> 32), group_name("RED_MASK_HI", group));
  uint32_t root = uint32_t(env.cfg.logical_x(rt.root)) | uint32_t(env.cfg.logical_y(rt.root)) << 8;
  queue(tile, ApbOp::kWrite, red_reg(group, kRedRoot), root, group_name("RED_ROOT", group));
  queue(tile, ApbOp::kWrite, red_reg(group, kRedCtrl), ctrl & kRedCtrlMask, group_name("RED_CTRL", group));
  if (red.engine()) {
    ApbOp& poll = queue(tile, ApbOp::kPoll, red_reg(group, kRedCtrl), kRedCtrlActive,
                        group_name("RED_CTRL.ACTIVE", group));
    poll.mask   = kRedCtrlActive;
  } else {
    // Without an engine ACTIVE stays 0, read here well past its settling time
    for (uint32_t wait : {0u, 8u, 32u}) {
      if (wait) queue(tile, ApbOp::kDelay, 0, wait, "delay");
      ApbOp& idle = queue(tile, ApbOp::kRead, red_reg(group, kRedCtrl), 0,
                          group_name("RED_CTRL.ACTIVE", group));
      idle.mask   = kRedCtrlActive;
    }
    env.cover("red_no_engine_inactive");
  }
  ApbOp& full = queue(tile, ApbOp::kRead, red_reg(group, kRedCtrl), ctrl, group_name("RED_CTRL", group));
  full.mask   = kRedCtrlMask | kRedCtrlGen | kRedCtrlActive;
  queue(tile, ApbOp::kRead, red_reg(group, kRedRoot), root, group_name("RED_ROOT", group));
  ApbOp& base = queue(tile, ApbOp::kRead, red_reg(group, kRedBaseLo), uint32_t(rt.base),
                      group_name("RED_BASE_LO", group));
  base.mask   = uint32_t(env.cfg.addr_mask());
}

void queue_disable(int tile, int group, uint64_t after) {
  if (after) queue(tile, ApbOp::kDelay, 0, uint32_t(after), "delay");
  uint32_t ctrl = red.ctrl_value(tile, group) & kRedCtrlMask & ~kRedCtrlEnable;
  queue(tile, ApbOp::kWrite, red_reg(group, kRedCtrl), ctrl, group_name("RED_CTRL", group));
  red.disable(tile, group);
  ApbOp& poll = queue(tile, ApbOp::kPoll, red_reg(group, kRedCtrl), 0, group_name("RED_CTRL.ACTIVE", group));
  poll.mask   = kRedCtrlActive;
  ApbOp& full = queue(tile, ApbOp::kRead, red_reg(group, kRedCtrl), red.ctrl_value(tile, group),
                      group_name("RED_CTRL", group));
  full.mask   = kRedCtrlMask | kRedCtrlGen | kRedCtrlActive;
}

// ----------------------------------------------------------------------------
// Contribution data, lane by lane
// ----------------------------------------------------------------------------

uint32_t lane_value(const std::string& kind) {
  if (kind == "small") return uint32_t(env.rand_range(-1000, 1000));
  if (kind == "fpint") {
    float value = float(env.rand_range(-4096, 4096));
    uint32_t bits;
    std::memcpy(&bits, &value, 4);
    return bits;
  }
  if (kind == "fprand") {
    // Normal numbers of moderate range and either sign
    uint32_t exponent = uint32_t(env.rand_range(100, 150));
    return uint32_t(env.rng() & 0x807FFFFFu) | exponent << 23;
  }
  if (kind == "fpspecial") {
    static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u,
                                        0x7FC00001u, 0xFFA00000u, 0x00000001u, 0x80400000u,
                                        0x3F800000u, 0xBF800000u};
    if (env.chance(25)) return specials[env.rand_below(10)];
    float value = float(env.rand_range(-64, 64));
    uint32_t bits;
    std::memcpy(&bits, &value, 4);
    return bits;
  }
  return uint32_t(env.rng());
}

void fill_lanes(Txn& txn, const std::string& kind, const std::string& strobes) {
  const int                    data_bytes = env.cfg.data_bytes();
  std::map<uint64_t, uint32_t> lanes;
  std::map<uint64_t, bool>     absent;
  for (int beat = 0; beat <= txn.len; ++beat) {
    uint64_t bus = txn.beat_addr[beat] & ~uint64_t(data_bytes - 1);
    for (int lane = 0; lane < data_bytes; ++lane) {
      uint64_t addr = bus + lane;
      uint64_t word = addr >> 2;
      if (!lanes.count(word)) {
        lanes[word]  = lane_value(kind);
        absent[word] = strobes.rfind("lanes", 0) == 0 && env.chance(60);
      }
      txn.data[beat][lane] = uint8_t(lanes[word] >> (8 * (addr & 3)));
      if (absent[word]) txn.strb[beat][lane] = 0;
    }
  }
  if (strobes == "partial") {
    // One byte of one lane of the first beat off, so that lane is partly enabled
    for (int lane = 0; lane < data_bytes; ++lane) {
      if (!txn.strb[0][lane]) continue;
      txn.strb[0][lane] = 0;
      break;
    }
  }
}

int tile_token(const std::string& token) {
  const Config& cfg = env.cfg;
  if (token == "last") return cfg.logical_at(cfg.logical_tiles() - 1);
  if (token == "mid") return cfg.logical_tile(cfg.map_x.span() / 2, cfg.map_y.span() / 2);
  if (token.rfind("xy:", 0) == 0) {
    size_t comma = token.find(',');
    return cfg.logical_tile(coord(token.substr(3, comma - 3), cfg.map_x.span()),
                            coord(token.substr(comma + 1), cfg.map_y.span()));
  }
  return cfg.logical_at(int(value_of(token)) % cfg.logical_tiles());
}

}  // namespace

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------

void TestCase::red_command(const Command& command) {
  const Config& cfg   = env.cfg;
  const auto&   words = command.words;
  const auto&   verb  = words[0];
  auto          bad   = [&](const char* usage) {
    env.error("line %d: %s takes %s", command.line, verb.c_str(), usage);
  };
  auto group_of = [&](const std::string& text) { return int(value_of(text)) % kRedGroups; };

  if (verb == "red_group") {
    if (words.size() < 5) return bad("TILES G ENTRY root=X,Y [op=int|fp] [prio]");
    std::vector<int> tiles = source_list(words[1]);
    int              group = group_of(words[2]);
    int              entry = int(value_of(words[3])) % kMcEntries;
    std::string      where = option(words, 4, "root", "0,0");
    size_t           comma = where.find(',');
    int root = cfg.logical_tile(coord(where.substr(0, comma), cfg.map_x.span()),
                                coord(where.substr(comma + 1), cfg.map_y.span()));
    int  op   = option(words, 4, "op", "int") == "fp" ? 1 : 0;
    bool prio = flag(words, 4, "prio");
    // The root takes its set first, so that every tile finds the instance
    std::stable_partition(tiles.begin(), tiles.end(), [&](int tile) { return tile == root; });
    for (int tile : tiles) {
      if (red.tiles[tile][group].enable)
        env.error("line %d: group %d of tile %d is enabled; abort it first", command.line, group, tile);
      red.program(tile, group, entry, root, op, prio);
      queue_program(tile, group);
    }
    env.cover(op ? "red_group_fp" : "red_group_int");
  } else if (verb == "red_bump") {
    if (words.size() < 3) return bad("TILES G");
    int group = group_of(words[2]);
    for (int tile : source_list(words[1])) {
      // Enabled on its own window with no instance, then disabled
      RedTile& rt = red.tiles[tile][group];
      rt.enable   = true;
      rt.op       = 0;
      rt.prio     = false;
      rt.mc_index = 0;
      rt.root     = tile;
      rt.base     = red.window_base(group);
      rt.mask     = red.window_mask();
      rt.inst     = nullptr;
      queue_program(tile, group);
      queue_disable(tile, group, 0);
    }
  } else if (verb == "red_abort") {
    if (words.size() < 3) return bad("TILES G [after=N]");
    int      group = group_of(words[2]);
    uint64_t after = value_of(option(words, 3, "after", "0"));
    for (int tile : source_list(words[1])) queue_disable(tile, group, after);
    env.cover("red_abort");
  } else if (verb == "red_write") {
    if (words.size() < 5) return bad("SRCS G LOCAL LEN [options]");
    int         group   = group_of(words[2]);
    uint64_t    local   = value_of(words[3]);
    std::string length  = words[4];
    int         count   = int(value_of(option(words, 5, "count", "1")));
    int         ring    = int(value_of(option(words, 5, "ring", std::to_string(2 * red.window()))));
    uint64_t    stride  = value_of(option(words, 5, "stride", "0"));
    std::string kind    = option(words, 5, "data", "int");
    std::string strobes = option(words, 5, "strb", "full");
    std::string ids_opt = option(words, 5, "id", "seq");
    std::string tag     = option(words, 5, "measure", "");
    std::string shape   = option(words, 5, "burst", "incr");
    bool        nopace  = flag(words, 5, "nopace");
    // A read of the window, or a write while the group is known to be off
    bool        reads    = flag(words, 5, "read");
    bool        disabled = flag(words, 5, "disabled");
    int         size    = option(words, 5, "size", "max") == "max"
                              ? cfg.max_size()
                              : std::min(cfg.max_size(), int(value_of(option(words, 5, "size", "0"))));
    int burst = shape == "wrap" ? kWrap : shape == "fixed" ? kFixed : kIncr;
    uint64_t bytes;
    int      len;
    if (length == "block" || length.rfind("blocks:", 0) == 0) {
      int blocks = length == "block" ? 1 : int(value_of(length.substr(7)));
      bytes      = 256ull * uint64_t(blocks);
      len        = int(bytes >> size) - 1;
    } else {
      len   = int(value_of(length));
      bytes = uint64_t(len + 1) << size;
    }
    len = std::max(0, std::min(len, 255));
    uint64_t span = std::max<uint64_t>(256, (bytes + 255) & ~uint64_t(255));
    uint64_t local_mask = (1ull << cfg.local_addr_width) - 1;
    int      index = 0;
    for (int src : source_list(words[1])) {
      uint64_t base = red.window_base(group);
      uint64_t mask = red.window_mask();
      for (int k = 0; k < count; ++k) {
        uint64_t at   = (local + stride * uint64_t(index) + uint64_t(k % std::max(1, ring)) * span) & local_mask;
        uint64_t addr = (base & mask) | (at & ~mask);
        uint32_t id   = ids_opt == "rand" ? uint32_t(env.rand_below(uint64_t(ids)))
                        : ids_opt == "seq" ? uint32_t(k % ids)
                                           : uint32_t(value_of(ids_opt));
        id &= (1u << cfg.axi_id_width) - 1;
        TxnPtr txn = make_txn(src, !reads, addr, len, size, burst, id, "full", 0, 0, 0, 0);
        if (reads) {
          push(src, txn);
          continue;
        }
        if (txn->red_group < 0 && !disabled)
          env.error("line %d: tile %d group %d is not enabled in the model, so 0x%llx is no "
                    "contribution", command.line, src, group, (unsigned long long)addr);
        fill_lanes(*txn, kind, strobes);
        txn->red_nopace = nopace;
        txn->red_tag    = tag;
        push(src, txn);
      }
      ++index;
    }
  } else if (verb == "red_check") {
    if (words.size() < 3) return bad("TILES G");
    int group = group_of(words[2]);
    for (int tile : source_list(words[1])) {
      ApbOp& ctrl = queue(tile, ApbOp::kRead, red_reg(group, kRedCtrl), red.ctrl_value(tile, group),
                          group_name("RED_CTRL", group));
      ctrl.mask   = kRedCtrlMask | kRedCtrlGen | kRedCtrlActive;
      if (!red.count_known(tile, group)) {
        // Only the refused count is known when the group's outcome was left open
        ApbOp& count = queue(tile, ApbOp::kRead, red_reg(group, kRedCount),
                             red.count_value(tile, group), group_name("RED_COUNT.REFUSED", group));
        count.mask   = red.tiles[tile][group].inst && !red.tiles[tile][group].inst->uncertain
                           ? 0xFFFF0000u : 0;
        continue;
      }
      queue(tile, ApbOp::kRead, red_reg(group, kRedCount), red.count_value(tile, group),
            group_name("RED_COUNT", group));
      env.cover("red_count_checked");
    }
  } else if (verb == "red_status") {
    if (words.size() < 2) return bad("TILES [expect=BITS] [mask=BITS]");
    uint32_t expect = uint32_t(value_of(option(words, 2, "expect", "0")));
    uint32_t extra  = uint32_t(value_of(option(words, 2, "mask", "0")));
    for (int tile : source_list(words[1])) {
      uint32_t value = red.status[tile] | expect;
      uint32_t mask  = ((kRedRefused | kRedLane) & ~red.status_may[tile]) | expect | extra;
      ApbOp&   op    = queue(tile, ApbOp::kRead, kRedStatusReg, value, "RED_STATUS");
      op.mask        = mask;
      if (expect) env.cover("red_status_fault_checked");
    }
  } else if (verb == "red_clear") {
    if (words.size() < 2) return bad("TILES");
    for (int tile : source_list(words[1])) {
      queue(tile, ApbOp::kWrite, kRedStatusReg, kRedAllBits, "RED_STATUS");
      red.status[tile]     = 0;
      red.status_may[tile] = 0;
      ApbOp& op = queue(tile, ApbOp::kRead, kRedStatusReg, 0, "RED_STATUS");
      op.mask   = kRedAllBits;
    }
  } else if (verb == "red_capture") {
    if (words.size() < 6) return bad("TILE G FAULT SEQ SRC");
    int      tile  = tile_token(words[1]);
    int      src   = tile_token(words[5]);
    uint32_t value = uint32_t(group_of(words[2])) | uint32_t(value_of(words[3]) & 7) << 2 |
                     uint32_t(value_of(words[4]) & 0xFF) << 8 | uint32_t(cfg.logical_x(src)) << 16 |
                     uint32_t(cfg.logical_y(src)) << 20 | 1u << 31;
    ApbOp& op = queue(tile, ApbOp::kRead, kRedCaptureReg, value, "RED_CAPTURE");
    op.mask   = 0x80FFFF1Fu;
    env.cover("red_capture_checked");
  } else if (verb == "red_drops") {
    if (words.size() < 3) return bad("TILE N");
    ApbOp& op = queue(tile_token(words[1]), ApbOp::kRead, kRedDropsReg,
                      uint32_t(value_of(words[2])), "RED_DROPS");
    op.mask   = 0xFFFFu;
  } else if (verb == "red_role") {
    if (words.size() < 3) return bad("TILES G");
    int group = group_of(words[2]);
    for (int tile : source_list(words[1])) {
      uint32_t role = red.role_value(tile, group);
      ApbOp&   op   = queue(tile, ApbOp::kRead, red_reg(group, kRedRole), role, group_name("RED_ROLE", group));
      op.mask       = 0x777u;
      if (role & 1) env.cover((role & 2) ? "red_role_member" : "red_role_pass_through");
      if (role & 4) env.cover("red_role_root");
    }
  } else if (verb == "red_expect_open") {
    // At N tile cycles from now, the only transactions still open are
    // contributions to group G, which has stopped
    if (words.size() < 3) return bad("G after=N");
    int      group = group_of(words[1]);
    uint64_t after = value_of(option(words, 2, "after", "1000"));
    int      line  = command.line;
    int      tile  = cfg.logical_at(0);
    queue(tile, ApbOp::kDelay, 0, uint32_t(after), "delay");
    ApbOp& op = queue(tile, ApbOp::kAction, 0, 0, "check");
    op.action = [group, line]() {
      int stalled = 0, others = 0;
      for (const TxnPtr& txn : model.open_transactions()) {
        if (txn->red_group == group && !txn->no_packet()) {
          stalled++;
          continue;
        }
        if (++others <= 4)
          env.error("line %d: %s from tile %d addr 0x%llx is still open while only group %d "
                    "should be", line, txn->write ? "write" : "read", txn->src,
                    (unsigned long long)txn->addr, group);
      }
      env.note("NOTE   %d contributions of group %d open, as the stopped group leaves them",
               stalled, group);
      if (stalled && !others) env.cover("red_stopped_group_alone");
    };
  } else if (verb == "red_sram") {
    if (words.size() < 2) return bad("TILES");
    for (int tile : source_list(words[1])) model.compare_memory(tile, *bench.srams[tile]);
  } else {
    env.error("line %d: unknown command %s", command.line, verb.c_str());
  }
}

}  // namespace tb
