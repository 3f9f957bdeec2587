// ============================================================================
// ref_model.h : transaction-level reference model of the network
// ============================================================================

#pragma once

#include <deque>
#include <list>
#include <map>
#include <tuple>
#include <memory>
#include <unordered_map>
#include <vector>

#include <set>
#include <string>

#include "tb_env.h"

namespace tb {

struct RedInstance;
class AxiSram;

// ----------------------------------------------------------------------------
// Transactions and packets
// ----------------------------------------------------------------------------

struct Packet {
  int      tile       = 0;
  uint64_t addr       = 0;
  int      first_beat = 0;
  int      beats      = 0;
  int      burst      = kIncr;
  int      status     = kOkay;
  bool     delivered  = false;

  // Reduction result owed at the member's own SRAM (red_model.h): its
  // sequence, the bytes it must write, or any bytes of its range when the
  // outcome is open. An optional result may also be dropped.
  int64_t                     red_seq      = -1;
  bool                        red_expected = false;
  bool                        optional     = false;
  bool                        red_any      = false;
  bool                        red_loose    = false;
  std::map<uint64_t, uint8_t> result;
  std::set<uint64_t>          range;
};

using Bytes = std::vector<uint8_t>;

struct Txn {
  uint64_t serial = 0;
  int      src    = 0;
  bool     write  = false;
  uint32_t id     = 0;
  uint64_t addr   = 0;
  int      len    = 0;
  int      size   = 0;
  int      burst  = kIncr;
  int      lock   = 0;
  int      cache  = 0;
  int      prot   = 0;
  int      qos    = 0;
  bool     measure = false;

  // Reduction contribution (group, or -1), its instance and open outcomes
  int                          red_group  = -1;
  bool                         red_read   = false;
  bool                         red_maybe  = false;
  int                          red_b      = -1;
  bool                         red_nopace = false;
  int                          bresp_alt  = -1;
  std::shared_ptr<RedInstance> red_inst;
  std::string                  red_tag;
  uint64_t                     issue_ps   = 0;
  uint64_t                     b_ps       = 0;

  // Decode
  bool             decerr  = false;
  bool             mcast   = false;
  int              refused = kOkay;
  std::vector<int> dests;
  uint64_t         local = 0;

  bool no_packet() const { return decerr || refused != kOkay; }

  // Beats: write payload, or expected read data with the lanes to compare
  std::vector<uint64_t> beat_addr;
  std::vector<Bytes>    data;
  std::vector<Bytes>    strb;
  std::vector<Bytes>    check;
  std::vector<int>      beat_resp;
  std::vector<bool>     packet_end;
  int                   bresp = kOkay;

  std::vector<Packet> packets;
  int                 delivered = 0;
  int                 responded = 0;

  // Progress at the initiator port
  bool     issued      = false;
  bool     addr_done   = false;
  int      beats_done  = 0;
  uint64_t accept_ps   = 0;
  uint64_t target_ps   = 0;
  bool     target_seen = false;
  uint64_t last_aw_ps  = 0;
  uint64_t last_w_ps   = 0;
};

using TxnPtr = std::shared_ptr<Txn>;

// A burst as the target port issued it
struct TargBurst {
  bool               write = false;
  uint64_t           addr  = 0;
  int                id    = 0;
  int                len   = 0;
  int                size  = 0;
  int                burst = 0;
  int                lock  = 0;
  int                cache = 0;
  int                prot  = 0;
  int                qos   = 0;
  std::vector<Bytes> data;
  std::vector<Bytes> strb;
  uint64_t           valid_ps = 0;
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

class ResetModel;

class RefModel {
 public:
  struct ErrorRange {
    uint64_t low;
    uint64_t high;
    int      resp;
  };

  // ERR_ADDR and ERR_INFO as the tile's registers may hold them. When several
  // packets of one burst fail, any of them may be the one captured.
  struct ErrCapture {
    std::vector<uint64_t> addrs{0};
    std::vector<uint32_t> infos{0};
    bool                  addr_known = true;
  };

  void   init();
  void   prepare(Txn& txn);
  bool   can_issue(const Txn& txn) const;
  void   issue(const TxnPtr& txn);
  void   complete(const TxnPtr& txn);
  TxnPtr target_burst(int tile, const TargBurst& burst);
  void   target_response(const TxnPtr& txn);
  void   reset();
  void   final_check();
  int    beat_status(int tile, uint64_t addr) const;
  size_t expected_packets() const;
  bool   only_to(int tile) const;
  void   dump_open_except(int tile) const;
  bool   waits_on(const TxnPtr& txn, int tile, bool itself) const;
  void   dump_expected(int limit) const;

  void   error_event(int tile, uint32_t kind, const ErrCapture& capture);
  void   clear_errors(int tile);

  std::vector<std::vector<ErrorRange>> error_ranges;
  std::vector<uint32_t>                err_status;
  std::vector<ErrCapture>              err_capture;

 private:
  friend class ResetModel;
  friend class RedModel;

 public:
  // Reduction results: an owed write at a member, and the memory image
  void red_expect(int tile, const TxnPtr& txn, int index);
  void red_set_byte(int tile, uint64_t addr, uint8_t value, bool known);
  void compare_memory(int tile, AxiSram& sram);
  const std::vector<TxnPtr>& open_transactions() const { return in_flight_; }

 private:

  enum ByteState : uint8_t { kKnown = 0, kUnknown = 1 };
  struct MemByte {
    uint8_t value;
    uint8_t state;
  };
  struct Lock {
    int      readers   = 0;
    int      writers   = 0;
    int      writer_src = -1;
    uint32_t writer_id = 0;
  };
  struct Expected {
    TxnPtr txn;
    int    index;
  };

  uint64_t              byte_key(int tile, uint64_t addr) const { return (uint64_t(tile) << 40) | addr; }
  MemByte&              mem_byte(int tile, uint64_t addr);
  std::vector<uint64_t> lock_keys(const Txn& txn) const;
  void                  packetize(Txn& txn);
  bool                  match(const Txn& txn, const Packet& packet, const TargBurst& burst) const;
  void                  order_cover(const TxnPtr& txn);
  void                  borrow_delivery(const TxnPtr& txn);

  std::unordered_map<uint64_t, MemByte>          memory_;
  std::unordered_map<uint64_t, Lock>             locks_;
  std::vector<std::list<Expected>>               expected_;
  std::map<std::tuple<int, bool, uint32_t>, std::deque<TxnPtr>> by_id_;
  std::vector<TxnPtr>                            in_flight_;
};

extern RefModel model;

}  // namespace tb
