// ============================================================================
// mcast_model.h : multicast windows, trees and link counts
// ============================================================================

#pragma once

#include <array>
#include <list>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "ref_model.h"

namespace tb {

// ----------------------------------------------------------------------------
// One entry of a tile's multicast table, as its registers hold it
// ----------------------------------------------------------------------------

struct McEntry {
  bool              enable = false;
  bool              rect   = false;
  uint64_t          base   = 0;
  uint64_t          mask   = 0;
  int               x0 = 0, y0 = 0, x1 = 0, y1 = 0;
  std::vector<bool> map;
};

const int kMcEntries = 16;

// Links named by the tile that drives them and the router port (1 to 4)
using LinkId    = std::pair<int, int>;
using LinkCount = std::map<LinkId, int>;

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------

class McastModel {
 public:
  void init();
  void reset();

  // Windows and destination sets
  void             program(int tile, int entry, const McEntry& value);
  std::vector<int> set_of(const McEntry& entry) const;
  uint64_t         window_base(int entry) const;
  uint64_t         window_mask() const;
  void             decode(Txn& txn) const;
  void             refuse(const Txn& txn);

  // Tree of one copy set, as the links it crosses
  std::vector<int> half_rows(int ys, int half) const;
  LinkCount        tree_links(int src, const std::vector<int>& set) const;
  int       rows_per_copy() const;
  void      cover_tree(int src, const std::vector<int>& set, const LinkCount& tree);

  // Link monitor and delivery bookkeeping
  void issue(const TxnPtr& txn);
  void complete(const TxnPtr& txn);
  void link_head(int tile, int port, int src, uint64_t addr);
  void hold_end(int tile);
  void report();

  // The test judges the broadcast time, or lists it as a known miss
  bool judge      = false;
  bool late_known = false;

  std::vector<std::array<McEntry, kMcEntries>> tables;
  std::vector<TxnPtr>                          measured;
  uint64_t                                     heads_seen = 0;

 private:
  struct Record {
    TxnPtr    txn;
    uint64_t  addr = 0;
    LinkCount owed;
    int       crossed = 0;
  };

  std::map<std::pair<int, uint64_t>, std::list<Record>> records_;
  std::map<uint64_t, int>                               links_of_;
  std::set<int>                                         broadcast_sources_;
};

extern McastModel mcast;

}  // namespace tb
