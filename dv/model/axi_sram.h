// ============================================================================
// axi_sram.h : AXI4 subordinate SRAM model for the target port
// ============================================================================

#pragma once

#include <list>
#include <unordered_map>

#include "axi_manager.h"

namespace tb {

struct TargIn {
  bool     aw_valid = false;
  uint32_t aw_id    = 0;
  uint64_t aw_addr  = 0;
  uint32_t aw_ctl   = 0;
  bool     w_valid  = false;
  Bytes    w_data;
  Bytes    w_strb;
  bool     w_last   = false;
  bool     b_ready  = false;
  bool     ar_valid = false;
  uint32_t ar_id    = 0;
  uint64_t ar_addr  = 0;
  uint32_t ar_ctl   = 0;
  bool     r_ready  = false;
};

struct TargOut {
  bool     aw_ready = false;
  bool     w_ready  = false;
  bool     ar_ready = false;
  bool     b_valid  = false;
  uint32_t b_id     = 0;
  int      b_resp   = 0;
  bool     r_valid  = false;
  uint32_t r_id     = 0;
  int      r_resp   = 0;
  bool     r_last   = false;
  Bytes    r_data;
};

class AxiSram {
 public:
  explicit AxiSram(int tile_index) : tile(tile_index) {}

  void step(bool rst_n, const TargIn& in);
  void reset();
  bool busy() const { return !writes_.empty() || !reads_.empty(); }
  int  owed_before(uint64_t ps) const;
  int  owing_beats() const;
  uint8_t peek(uint64_t addr) { return load(addr); }
  const std::unordered_map<uint64_t, uint8_t>& memory() const { return mem_; }

  int      tile;
  int      ready_pct    = 100;
  int      resp_pct     = 100;
  int      latency_min  = 0;
  int      latency_max  = 0;
  bool     never_accept = false;
  uint64_t hold_until   = 0;
  uint64_t packets      = 0;
  TargOut  out;

 private:
  struct Write {
    TargBurst burst;
    int       beats    = 0;
    int       resp     = kOkay;
    bool      done     = false;
    uint64_t  ready_at = 0;
    TxnPtr    txn;
  };
  struct Read {
    TargBurst             burst;
    std::vector<uint64_t> addrs;
    int                   sent     = 0;
    uint64_t              ready_at = 0;
    TxnPtr                txn;
  };

  uint8_t   load(uint64_t addr);
  TargBurst decode_ax(bool write, uint32_t id, uint64_t addr, uint32_t ctl, uint64_t valid_ps);
  void      accept_beat(const TargIn& in);
  bool      may_pause(const TargBurst& burst) const;
  uint64_t  latency();

  std::list<Write>                      writes_;
  std::list<Read>                       reads_;
  std::list<Write>::iterator            b_current_;
  std::list<Read>::iterator             r_current_;
  bool                                  b_active_ = false;
  bool                                  r_active_ = false;
  std::unordered_map<uint64_t, uint8_t> mem_;
  bool                                  aw_seen_  = false;
  bool                                  ar_seen_  = false;
  uint64_t                              aw_since_ = 0;
  uint64_t                              ar_since_ = 0;
  bool                                  w_inside_ = false;
};

}  // namespace tb
