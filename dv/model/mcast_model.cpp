// ============================================================================
// mcast_model.cpp : multicast windows, trees and link counts
// ============================================================================

#include "mcast_model.h"

#include <algorithm>

#include "Vtb_noc__Dpi.h"

namespace tb {

McastModel mcast;

static const uint32_t kErrMcastRead = 1u << 1;

static const int kPortEast  = 1;
static const int kPortWest  = 2;
static const int kPortNorth = 3;
static const int kPortSouth = 4;

void McastModel::init() {
  const Config& cfg = env.cfg;
  McEntry       off;
  off.map.assign(cfg.tiles(), false);
  tables.assign(cfg.tiles(), {});
  for (auto& table : tables) table.fill(off);
}

// A reset of both domains clears the tables, so windows are programmed again
void McastModel::reset() {
  records_.clear();
  init();
}

// ----------------------------------------------------------------------------
// Windows and destination sets
// ----------------------------------------------------------------------------

void McastModel::program(int tile, int entry, const McEntry& value) {
  McEntry& slot = tables[tile][entry];
  slot          = value;
  slot.base &= env.cfg.addr_mask();
  slot.mask &= env.cfg.addr_mask();
  slot.map.resize(env.cfg.tiles(), false);
}

// Entry n sits outside the network region, with n in the X field
uint64_t McastModel::window_base(int entry) const {
  const Config& cfg = env.cfg;
  return cfg.outside_addr(0) | (uint64_t(entry) << cfg.local_addr_width);
}

uint64_t McastModel::window_mask() const {
  return env.cfg.addr_mask() & ~((1ull << env.cfg.local_addr_width) - 1);
}

// The set is chosen on the logical grid of ex by ey enabled tiles, where
// bitmap bit b stands for (b mod num_x, b div num_x), and returned as
// physical tiles in ascending order
std::vector<int> McastModel::set_of(const McEntry& entry) const {
  const Config&    cfg        = env.cfg;
  int              columns    = cfg.map_x.count;
  int              rows       = cfg.map_y.count;
  std::vector<int> set;
  if (!entry.rect) {
    for (int bit = 0; bit < cfg.tiles(); ++bit) {
      int x = bit % cfg.num_x, y = bit / cfg.num_x;
      if (entry.map[bit] && x < columns && y < rows) set.push_back(cfg.logical_tile(x, y));
    }
  } else {
    auto inside = [](int value, int low, int high) {
      return low <= high ? value >= low && value <= high : value >= low || value <= high;
    };
    for (int y = 0; y < rows; ++y)
      for (int x = 0; x < columns; ++x)
        if (inside(x, entry.x0, entry.x1) && inside(y, entry.y0, entry.y1))
          set.push_back(cfg.logical_tile(x, y));
  }
  std::sort(set.begin(), set.end());
  return set;
}

// A window takes precedence over the network region
void McastModel::decode(Txn& txn) const {
  const auto& table = tables[txn.src];
  for (int index = 0; index < kMcEntries; ++index) {
    const McEntry& entry = table[index];
    if (!entry.enable || (txn.addr & entry.mask) != (entry.base & entry.mask)) continue;

    // Every window address is a decode error on an invalid harvest map
    if (!env.cfg.map_valid()) {
      txn.decerr = true;
      txn.local  = txn.addr & ((1ull << env.cfg.local_addr_width) - 1);
      txn.dests.clear();
      return;
    }
    txn.mcast  = true;
    txn.decerr = false;
    txn.local  = txn.addr & ((1ull << env.cfg.local_addr_width) - 1);
    txn.dests  = set_of(entry);
    // A build without multicast VCs answers every window write as an empty set
    if (!txn.write || txn.dests.empty() || env.cfg.vc_mcast == 0) {
      txn.refused = kSlverr;
      txn.dests.clear();
    }
    return;
  }
}

void McastModel::refuse(const Txn& txn) {
  uint32_t info = (txn.id & 0xffffu) | (txn.write ? 1u << 16 : 0) | uint32_t(kSlverr) << 18;
  model.error_event(txn.src, kErrMcastRead, RefModel::ErrCapture{{txn.addr}, {info}, true});
  if (txn.write && env.cfg.vc_mcast == 0) env.cover("mcast_no_vc_slverr");
  else env.cover(txn.write ? "mcast_empty_set_slverr" : "mcast_read_slverr");
}

// ----------------------------------------------------------------------------
// Trees
// ----------------------------------------------------------------------------

int McastModel::rows_per_copy() const {
  const Config& cfg  = env.cfg;
  int           bits = cfg.flit_width + cfg.flit_width / 8 - 128;
  return std::min(8, bits / cfg.num_x);
}

// Rows of one half of the tree in slot order. Half 0 (B) travels south from
// the row below the source and half 1 (A) north from the source row. In a
// line the halves split at the source by line position instead of at half
// the ring.
std::vector<int> McastModel::half_rows(int ys, int half) const {
  const Config&  cfg   = env.cfg;
  const LineMap& map   = cfg.map_y;
  int            size  = cfg.num_y;
  int            north = map.line ? map.count - map.position[ys] : (size + 1) / 2;
  int            south = map.line ? map.position[ys] : size / 2;
  std::vector<int> rows;
  if (half == 0)
    for (int slot = 0; slot < south; ++slot) rows.push_back(((ys - 1 - slot) % size + size) % size);
  else
    for (int slot = 0; slot < north; ++slot) rows.push_back((ys + slot) % size);
  return rows;
}

LinkCount McastModel::tree_links(int src, const std::vector<int>& set) const {
  const Config&  cfg = env.cfg;
  const LineMap& map = cfg.map_x;
  int            xs = cfg.tile_x(src), ys = cfg.tile_y(src);
  int            size_x = cfg.num_x;
  int            fit    = rows_per_copy();

  // Physical columns to reach in each physical row
  std::vector<std::vector<bool>> wanted(cfg.num_y, std::vector<bool>(size_x, false));
  std::vector<bool>              row_used(cfg.num_y, false);
  for (int tile : set) {
    wanted[cfg.tile_y(tile)][cfg.tile_x(tile)] = true;
    row_used[cfg.tile_y(tile)]                 = true;
  }

  LinkCount links;
  auto      walk = [&](int x, int y, int port, int hops) {
    int step_x = port == kPortEast ? 1 : port == kPortWest ? -1 : 0;
    int step_y = port == kPortNorth ? 1 : port == kPortSouth ? -1 : 0;
    for (int hop = 0; hop < hops; ++hop)
      links[LinkId(cfg.tile_at(x + step_x * hop, y + step_y * hop), port)]++;
  };

  // Branches leave the trunk in the source column
  auto branches = [&](int y) {
    int east = 0, west = 0;
    for (int column = 0; column < size_x; ++column) {
      if (!wanted[y][column] || column == xs) continue;
      int offset = ((column - xs) % size_x + size_x) % size_x;
      if (map.line) {
        int ahead = map.position[column] - map.position[xs];
        if (ahead > 0) east = std::max(east, ahead);
        if (ahead < 0) west = std::max(west, -ahead);
      } else if (offset <= size_x / 2) {
        east = std::max(east, offset);
      } else {
        west = std::max(west, size_x - offset);
      }
    }
    walk(xs, y, kPortEast, east);
    walk(xs, y, kPortWest, west);
  };

  // Each copy of a half carries up to fit rows from its first used slot
  for (int half = 0; half < 2; ++half) {
    std::vector<int> travel = half_rows(ys, half);
    size_t           next   = 0;
    while (true) {
      while (next < travel.size() && !row_used[travel[next]]) ++next;
      if (next >= travel.size()) break;
      size_t first = next, last = next;
      for (size_t index = first; index < travel.size() && index < first + size_t(fit); ++index)
        if (row_used[travel[index]]) last = index;
      int hops = half == 0 ? int(last) + 1 : int(last);
      walk(xs, ys, half == 0 ? kPortSouth : kPortNorth, hops);
      for (size_t index = first; index <= last; ++index)
        if (row_used[travel[index]]) branches(travel[index]);
      next = first + size_t(fit);
    }
  }
  return links;
}

// Bands of each half by the rule of the split, and the datelines the tree crosses
void McastModel::cover_tree(int src, const std::vector<int>& set, const LinkCount& tree) {
  const Config&     cfg = env.cfg;
  int               ys  = cfg.tile_y(src);
  std::vector<bool> row_used(cfg.num_y, false);
  for (int tile : set) row_used[cfg.tile_y(tile)] = true;

  int halves = 0;
  for (int half = 0; half < 2; ++half) {
    std::vector<int> travel = half_rows(ys, half);
    int              bands  = 0;
    for (size_t next = 0; next < travel.size();) {
      if (!row_used[travel[next]]) {
        ++next;
        continue;
      }
      int rows = 0;
      for (size_t index = next; index < travel.size() && index < next + size_t(rows_per_copy());
           ++index)
        rows += row_used[travel[index]];
      if (rows > 1) env.cover("mcast_band_several_rows");
      ++bands;
      next += size_t(rows_per_copy());
    }
    if (bands > 1) env.cover("mcast_half_several_bands");
    halves += bands > 0;
  }
  if (halves == 2) env.cover("mcast_both_halves");
  if (cfg.num_x == 1) env.cover("mcast_x_one_wide");
  if (cfg.num_y == 1) env.cover("mcast_y_one_wide");

  bool branch = false, trunk = false;
  for (const auto& link : tree) {
    int  tile = link.first.first, port = link.first.second;
    bool wrap = port == kPortEast    ? cfg.tile_x(tile) == cfg.num_x - 1
                : port == kPortWest  ? cfg.tile_x(tile) == 0
                : port == kPortNorth ? cfg.tile_y(tile) == cfg.num_y - 1
                                     : cfg.tile_y(tile) == 0;
    if (!wrap) continue;
    if (port == kPortEast || port == kPortWest)
      branch = true;
    else
      trunk = true;
  }
  if (branch) env.cover("mcast_branch_dateline");
  if (trunk) env.cover("mcast_trunk_dateline");
  if (cfg.map_x.line || cfg.map_y.line) {
    env.cover("mcast_harvested");
    if (branch && cfg.map_x.line) env.cover("mcast_harvested_branch_wrap");
    if (trunk && cfg.map_y.line) env.cover("mcast_harvested_trunk_wrap");
  }
}

// ----------------------------------------------------------------------------
// Link bookkeeping, one record per packet of the burst
// ----------------------------------------------------------------------------

void McastModel::issue(const TxnPtr& txn) {
  LinkCount tree = tree_links(txn->src, txn->dests);
  for (const Packet& packet : txn->packets) {
    if (packet.tile != txn->dests[0]) continue;
    Record record;
    record.txn  = txn;
    record.addr = packet.addr;
    record.owed = tree;
    records_[std::make_pair(txn->src, packet.addr)].push_back(record);
  }
  env.cover("mcast_write");
  cover_tree(txn->src, txn->dests, tree);
  if (txn->dests.size() == size_t(env.cfg.enabled_tiles())) {
    env.cover("mcast_broadcast");
    if (broadcast_sources_.insert(txn->src).second &&
        broadcast_sources_.size() == size_t(env.cfg.enabled_tiles()))
      env.cover("mcast_broadcast_every_tile");
  }
  if (txn->packets.size() > txn->dests.size()) env.cover("mcast_multi_packet");
  if (txn->bresp != kOkay) env.cover("mcast_error_ack");
}

void McastModel::complete(const TxnPtr& txn) {
  int crossed = 0;
  for (auto& entry : records_) {
    auto& list = entry.second;
    for (auto record = list.begin(); record != list.end();) {
      if (record->txn != txn) {
        ++record;
        continue;
      }
      for (const auto& owed : record->owed) {
        if (owed.second <= 0) continue;
        env.error("tile %d multicast write id %u addr 0x%llx: B returned, but its packet at local "
                  "0x%llx has not crossed link %d of tile %d (%d more head flits expected)",
                  txn->src, txn->id, (unsigned long long)txn->addr,
                  (unsigned long long)record->addr, owed.first.second, owed.first.first,
                  owed.second);
        break;
      }
      crossed += record->crossed;
      record = list.erase(record);
    }
  }
  links_of_[txn->serial] = crossed;
  if (txn->measure) measured.push_back(txn);
}

void McastModel::link_head(int tile, int port, int src, uint64_t addr) {
  heads_seen++;
  auto found = records_.find(std::make_pair(src, addr));
  if (found != records_.end()) {
    for (Record& record : found->second) {
      auto owed = record.owed.find(LinkId(tile, port));
      if (owed == record.owed.end() || owed->second <= 0) continue;
      owed->second--;
      record.crossed++;
      return;
    }
  }
  env.error("multicast packet from tile %d local 0x%llx crossed link %d of tile %d, which no "
            "open copy of it needs",
            src, (unsigned long long)addr, port, tile);
}

void McastModel::hold_end(int tile) {
  env.note("NOTE   tile %d target port opens at network cycle %llu", tile,
           (unsigned long long)env.noc_cycle);
  if (model.only_to(tile)) {
    env.cover("hold_others_complete");
    return;
  }
  env.error("tile %d ends its hold while traffic that does not involve it is still open", tile);
  model.dump_open_except(tile);
}

// ----------------------------------------------------------------------------
// Broadcast figures
// ----------------------------------------------------------------------------

void McastModel::report() {
  if (measured.empty()) return;
  const Config& cfg    = env.cfg;
  // The time target holds for the full 8x8 torus, so a harvested die gives
  // its broadcast times as figures and has only its link counts checked
  bool judged = judge && cfg.num_x == 8 && cfg.num_y == 8 && cfg.link_stages == 0 &&
                cfg.enabled_tiles() == cfg.tiles();
  double        period = double(env.noc_period_ps);
  env.note("");
  env.note("make perf : multicast latency, %dx%d, tile_sync %d, link_stages %d (network cycles)",
           cfg.num_x, cfg.num_y, int(cfg.tile_sync), cfg.link_stages);
  env.note("  %-5s %-6s %-7s %-7s %-11s %-10s %-7s %s", "src", "dests", "links", "model",
           "W->last W", "W->last AW", "target", judged ? "result" : "figure only");
  double worst = 0;
  int    wrong = 0, late = 0;
  for (const TxnPtr& txn : measured) {
    int tree = 0;
    for (const auto& entry : tree_links(txn->src, txn->dests)) tree += entry.second;
    tree *= int(txn->packets.size() / txn->dests.size());
    int    links   = links_of_[txn->serial];
    double last_w  = double(txn->last_w_ps - txn->accept_ps) / period;
    double last_aw =
        (double(txn->last_aw_ps) - double(txn->accept_ps) - double(env.tile_period_ps)) / period;
    int    ys      = cfg.tile_y(txn->src);
    size_t longest = std::max(half_rows(ys, 0).size(), half_rows(ys, 1).size());
    bool   whole   = txn->dests.size() == size_t(cfg.enabled_tiles()) &&
                 txn->packets.size() == txn->dests.size() && size_t(rows_per_copy()) >= longest;
    bool   counted = links == tree && (!whole || links == cfg.enabled_tiles() - 1);
    bool   in_time = !judged || !whole || last_w <= 48.0;
    worst          = std::max(worst, last_w);
    wrong += !counted;
    late += !in_time;
    env.note("  %-5d %-6zu %-7d %-7d %-11.1f %-10.1f %-7d %s", txn->src, txn->dests.size(), links,
             tree, last_w, last_aw, 48, !judged ? "-" : counted && in_time ? "met" : "MISSED");
  }
  if (wrong)
    env.error("%d of %zu broadcasts crossed a number of links other than their tree's", wrong,
              measured.size());
  if (late && late_known)
    env.note("KNOWN  %d of %zu broadcasts reached their last tile after more than 48 cycles "
             "(worst %.1f), listed in the known issues",
             late, measured.size(), worst);
  else if (late)
    env.error("%d of %zu broadcasts reached their last tile after more than 48 cycles (worst "
              "%.1f)",
              late, measured.size(), worst);
  env.note("  worst W->last W %.1f cycles over %zu broadcasts", worst, measured.size());
}

}  // namespace tb

// ----------------------------------------------------------------------------
// DPI entry point of the link monitor
// ----------------------------------------------------------------------------

void tb_link_head(int tile, int port, int src_x, int src_y, long long addr) {
  tb::mcast.link_head(tile, port, tb::env.cfg.tile_at(src_x, src_y), uint64_t(addr));
}
