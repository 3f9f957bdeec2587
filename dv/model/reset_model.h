// ============================================================================
// reset_model.h : outcomes of a single-domain reset
// ============================================================================

#pragma once

#include <list>
#include <map>
#include <unordered_map>
#include <vector>

#include "ref_model.h"

namespace tb {

class ResetModel {
 public:
  void init();
  void clear();

  // --------------------------------------------------------------------------
  // Reset events
  // --------------------------------------------------------------------------

  void tile_reset_begin(int tile);
  void tile_reset_end(int tile);
  void net_reset_begin();
  void net_reset_end();
  bool tile_in_reset(int tile) const { return tile_in_reset_[tile]; }
  bool net_in_reset() const { return net_in_reset_; }

  // --------------------------------------------------------------------------
  // Hooks of the reference model and the bus models
  // --------------------------------------------------------------------------

  void on_issue(const TxnPtr& txn);
  void on_delivery(const TxnPtr& txn, int index, int tile);
  bool other_burst(int tile, const TargBurst& burst);
  bool excused(const TxnPtr& txn) const;
  bool net_failed(const TxnPtr& txn) const;
  void on_complete(const TxnPtr& txn);
  void settle_b(const TxnPtr& txn, int resp);
  void settle_r(const TxnPtr& txn, int beat, int resp);

 private:
  enum Option { kNormal = 1, kError = 2 };

  struct Info {
    int              src_epoch       = 0;
    int              target_resets   = 0;
    bool             target_in_reset = false;
    bool             net_failed      = false;
    std::vector<int> delivered_at;
    std::vector<bool> before_net;
  };

  // A request packet that may still reach its target, or must never do so
  struct Stray {
    TxnPtr txn;
    int    index = 0;
    int    epoch = 0;
  };

  int  options(const Txn& txn, const Info& info, int index) const;
  bool swap_twin(const TxnPtr& txn, int index, int want);
  bool loose_match(const Txn& txn, const Packet& packet, const TargBurst& burst) const;
  void forget_bytes(const Txn& txn, int index);
  void taint(const Txn& txn, int index, int delta);
  void lose_older(int src, int epoch);
  bool take_stray(std::vector<std::list<Stray>>& lists, int tile, const TargBurst& burst,
                  Stray& found);

  std::vector<bool>     tile_in_reset_;
  std::vector<int>      tile_resets_;
  bool                  net_in_reset_ = false;
  int                   net_resets_   = 0;
  uint64_t              net_reset_ps_ = 0;
  std::vector<bool>     new_since_net_;
  std::map<TxnPtr, Info> info_;

  // Orphans: packets of a tile's transactions cut off by its reset, by target
  std::vector<std::list<Stray>> orphans_;

  // Packets that the epoch rule says can no longer arrive, by target
  std::vector<std::list<Stray>> lost_;

  // Packets of transactions ended by a network reset, by target
  std::vector<std::list<Stray>> old_;

  // Bytes that an orphan write may still overwrite, with its source
  std::unordered_map<uint64_t, std::map<int, int>> taint_;
};

extern ResetModel reset_model;

}  // namespace tb
