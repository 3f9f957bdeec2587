// ============================================================================
// red_model.h : reference model of in-network reduction (interface spec. 14)
// ============================================================================

#pragma once

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "ref_model.h"

namespace tb {

// ----------------------------------------------------------------------------
// Registers, as section 12 gives them
// ----------------------------------------------------------------------------

const uint32_t kRedStatusReg  = 0x050u;
const uint32_t kRedCaptureReg = 0x054u;
const uint32_t kRedDropsReg   = 0x058u;
inline uint32_t red_reg(int group, uint32_t offset) { return 0x080u + 0x20u * uint32_t(group) + offset; }
const uint32_t kRedCtrl   = 0x00u;
const uint32_t kRedRoot   = 0x04u;
const uint32_t kRedBaseLo = 0x08u;
const uint32_t kRedBaseHi = 0x0Cu;
const uint32_t kRedMaskLo = 0x10u;
const uint32_t kRedMaskHi = 0x14u;
const uint32_t kRedRole   = 0x18u;
const uint32_t kRedCount  = 0x1Cu;

const uint32_t kRedCtrlEnable = 1u << 0;
const uint32_t kRedCtrlOp     = 1u << 1;
const uint32_t kRedCtrlPrio   = 1u << 2;
const uint32_t kRedCtrlIndex  = 0xFu << 4;
const uint32_t kRedCtrlGen    = 0x3u << 8;
const uint32_t kRedCtrlActive = 1u << 16;
const uint32_t kRedCtrlMask   = kRedCtrlEnable | kRedCtrlOp | kRedCtrlPrio | kRedCtrlIndex;

const uint32_t kRedGen      = 1u << 0;
const uint32_t kRedRootBit  = 1u << 1;
const uint32_t kRedSlot     = 1u << 2;
const uint32_t kRedMismatch = 1u << 3;
const uint32_t kRedRefused  = 1u << 4;
const uint32_t kRedLane     = 1u << 5;
const uint32_t kRedAllBits  = 0x3Fu;

const int kRedGroups = 4;
const int kRedLanes  = 64;

// IEEE binary32 sum of one lane as section 14.1 gives it, exact when every
// order of the additions gives the same bits
uint32_t red_fp_add(uint32_t a, uint32_t b);
uint32_t red_fp_sum(const std::vector<uint32_t>& values, bool& exact);

// ----------------------------------------------------------------------------
// Sequences of one group instance
// ----------------------------------------------------------------------------

struct RedInput {
  TxnPtr   txn;
  int      index  = 0;
  uint64_t addr   = 0;
  int      bytes  = 0;
  uint64_t present = 0;
  bool     partial = false;
  std::array<uint32_t, kRedLanes> value{};
};

struct RedSeq {
  std::map<int, RedInput> inputs;
  bool                    resolved = false;
  int                     status   = kOkay;
  uint64_t                present  = 0;
  bool                    exact    = true;
  std::array<uint32_t, kRedLanes> sum{};
  // Bytes of the first delivered copy, when an FP sum is not exact
  bool                    have_reference = false;
  std::map<uint64_t, uint8_t> reference;
};

// One all-reduce: a group number, a root and the members that the root's
// entry gave when the group was enabled
struct RedInstance {
  int              group  = 0;
  int              root   = 0;
  int              op     = 0;
  int              gen    = 0;
  int              serial = 0;
  bool             uncertain = false;
  std::vector<int> members;
  std::map<uint64_t, RedSeq> seqs;
  std::map<int, uint64_t>    next_seq;
  std::string      tag;
};

using RedInstPtr = std::shared_ptr<RedInstance>;

// A group as one tile's registers hold it
struct RedTile {
  bool             enable   = false;
  int              op       = 0;
  bool             prio     = false;
  int              mc_index = 0;
  int              root     = -1;
  uint64_t         base     = 0;
  uint64_t         mask     = 0;
  int              gen      = 0;
  std::vector<int> set;
  RedInstPtr       inst;
  uint32_t         seq      = 0;
  uint32_t         results  = 0;
  std::deque<std::pair<TxnPtr, int>> outstanding;
};

struct RedMeasure {
  uint64_t first_issue_ps = 0;
  uint64_t last_w_ps      = 0;
  uint64_t last_b_ps      = 0;
  double   blocks         = 0;
  uint64_t bursts         = 0;
  int      groups_mask    = 0;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------

class RedModel {
 public:
  void init();
  void reset();
  void net_reset();
  void tile_reset(int tile);

  int  slots  = 8;
  int  window() const { return slots / 2; }
  bool engine() const { return env.cfg.red_slots != 0; }
  bool used   = false;

  // Addresses
  uint64_t window_base(int group) const;
  uint64_t window_mask() const;

  // Hooks of the reference model
  bool decode(Txn& txn) const;
  bool can_issue(const Txn& txn) const;
  void admit(const TxnPtr& txn);
  void refused(const Txn& txn);
  bool match(const TxnPtr& txn, int index, const TargBurst& burst);
  void complete(const TxnPtr& txn);
  void b_seen(const TxnPtr& txn, int resp);

  // Registers and commands
  void program(int tile, int group, int entry, int root, int op, bool prio);
  void disable(int tile, int group);
  void uncertain(int group);
  uint32_t ctrl_value(int tile, int group) const;
  uint32_t count_value(int tile, int group) const;
  bool     count_known(int tile, int group) const;
  uint32_t role_value(int tile, int group) const;
  void     report();

  std::vector<std::array<RedTile, kRedGroups>> tiles;
  std::vector<uint32_t> status;       // RED_STATUS bits the model predicts
  std::vector<uint32_t> status_may;   // bits that may be set besides
  std::vector<std::array<uint32_t, kRedGroups>> refused_count;
  std::vector<uint32_t> err_may;      // ERR_STATUS bits a reduction may set
  std::map<std::string, RedMeasure> measures;

 private:
  void add_input(const TxnPtr& txn, int index);
  void resolve(RedInstance& inst, uint64_t seq);
  void expect_result(const TxnPtr& txn, int index, const RedSeq& seq, bool loose);
  void make_maybe(const TxnPtr& txn);

  std::map<std::pair<int, int>, RedInstPtr> latest_;
  int                                       serial_ = 0;
};

extern RedModel red;

}  // namespace tb
