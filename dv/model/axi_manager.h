// ============================================================================
// axi_manager.h : AXI4 manager bus-functional model
// ============================================================================

#pragma once

#include <deque>
#include <functional>
#include <map>

#include "ref_model.h"

namespace tb {

// ----------------------------------------------------------------------------
// Port values, one tile clock edge
// ----------------------------------------------------------------------------

struct AxOut {
  bool     valid = false;
  uint32_t id    = 0;
  uint64_t addr  = 0;
  uint32_t ctl   = 0;
};

uint32_t ax_ctl(int len, int size, int burst, int lock, int cache, int prot, int qos);
void     ax_fields(uint32_t ctl, int& len, int& size, int& burst, int& lock, int& cache, int& prot,
                   int& qos);

struct IniIn {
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

struct IniOut {
  AxOut aw;
  AxOut ar;
  bool  w_valid = false;
  Bytes w_data;
  Bytes w_strb;
  bool  w_last  = false;
  bool  b_ready = false;
  bool  r_ready = false;
};

// ----------------------------------------------------------------------------
// Manager with its issue queue
// ----------------------------------------------------------------------------

class AxiManager {
 public:
  struct Item {
    enum Kind { kTxn, kWait, kDelay } kind = kTxn;
    TxnPtr   txn;
    uint64_t cycles = 0;
  };

  explicit AxiManager(int tile_index) : tile(tile_index) {}

  void   step(bool rst_n, const IniIn& in);
  void   reset();
  bool   idle() const;
  size_t outstanding() const { return size_t(reads_out_ + writes_out_); }
  void   dump() const;

  int                     tile;
  std::deque<Item>        pending;
  std::function<TxnPtr()> stream;
  int                     max_reads      = 64;
  int                     max_writes     = 64;
  int                     resp_ready_pct = 100;
  int                     w_gap_pct      = 0;
  int                     addr_gap_pct   = 0;
  int                     w_early_pct    = 0;
  uint64_t                completed      = 0;
  std::vector<TxnPtr>     measured;
  IniOut                  out;

 private:
  void handle_b(const IniIn& in);
  void handle_r(const IniIn& in);
  bool issue_next();

  std::map<uint32_t, std::deque<TxnPtr>> reads_;
  std::map<uint32_t, std::deque<TxnPtr>> writes_;
  std::deque<TxnPtr>                     w_queue_;
  TxnPtr                                 aw_current_;
  TxnPtr                                 ar_current_;
  TxnPtr                                 r_packet_;
  int                                    reads_out_   = 0;
  int                                    writes_out_  = 0;
  uint64_t                               delay_until_ = 0;
  uint64_t                               aw_hold_until_ = 0;
};

}  // namespace tb
