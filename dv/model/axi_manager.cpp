// ============================================================================
// axi_manager.cpp : AXI4 manager bus-functional model
// ============================================================================

#include "axi_manager.h"

#include "red_model.h"
#include "reset_model.h"

namespace tb {

uint32_t ax_ctl(int len, int size, int burst, int lock, int cache, int prot, int qos) {
  return uint32_t(len & 0xff) | uint32_t(size & 7) << 8 | uint32_t(burst & 3) << 12 |
         uint32_t(lock & 1) << 14 | uint32_t(cache & 15) << 16 | uint32_t(prot & 7) << 20 |
         uint32_t(qos & 15) << 24;
}

void ax_fields(uint32_t ctl, int& len, int& size, int& burst, int& lock, int& cache, int& prot,
               int& qos) {
  len   = int(ctl & 0xff);
  size  = int((ctl >> 8) & 7);
  burst = int((ctl >> 12) & 3);
  lock  = int((ctl >> 14) & 1);
  cache = int((ctl >> 16) & 15);
  prot  = int((ctl >> 20) & 7);
  qos   = int((ctl >> 24) & 15);
}

static AxOut ax_of(const Txn& txn) {
  AxOut ax;
  ax.valid = true;
  ax.id    = txn.id;
  ax.addr  = txn.addr;
  ax.ctl   = ax_ctl(txn.len, txn.size, txn.burst, txn.lock, txn.cache, txn.prot, txn.qos);
  return ax;
}

// ----------------------------------------------------------------------------
// State
// ----------------------------------------------------------------------------

void AxiManager::reset() {
  pending.clear();
  stream = nullptr;
  reads_.clear();
  writes_.clear();
  w_queue_.clear();
  aw_current_.reset();
  ar_current_.reset();
  r_packet_.reset();
  reads_out_   = 0;
  writes_out_  = 0;
  delay_until_ = 0;
  aw_hold_until_ = 0;
  out          = IniOut{};
  out.w_data.assign(env.cfg.data_bytes(), 0);
  out.w_strb.assign(env.cfg.data_bytes(), 0);
}

bool AxiManager::idle() const {
  return pending.empty() && !stream && outstanding() == 0 && w_queue_.empty() && !aw_current_ &&
         !ar_current_;
}

void AxiManager::dump() const {
  env.note("       tile %d: %zu queued, %d reads and %d writes outstanding, %zu writes owing W", tile,
           pending.size(), reads_out_, writes_out_, w_queue_.size());
  int shown = 0;
  for (const auto* table : {&reads_, &writes_}) {
    for (const auto& entry : *table) {
      for (const TxnPtr& txn : entry.second) {
        if (++shown > 4) return;
        env.note("         %s id %u addr 0x%llx len %d %s: %s, %d beats done, %d of %zu packets "
                 "performed",
                 txn->write ? "write" : "read", txn->id, (unsigned long long)txn->addr, txn->len,
                 burst_name(txn->burst), txn->addr_done ? "accepted" : "address not accepted",
                 txn->beats_done, txn->delivered, txn->packets.size());
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Issue in queue order, one AW and one AR per cycle
// ----------------------------------------------------------------------------

bool AxiManager::issue_next() {
  if (pending.empty() && stream) {
    TxnPtr txn = stream();
    if (!txn) {
      stream = nullptr;
      return false;
    }
    pending.push_back(Item{Item::kTxn, txn, 0});
  }
  if (pending.empty()) return false;

  Item& item = pending.front();
  if (item.kind == Item::kDelay) {
    if (!delay_until_) delay_until_ = env.tile_cycle + item.cycles;
    if (env.tile_cycle < delay_until_) return false;
    delay_until_ = 0;
    pending.pop_front();
    return true;
  }
  if (item.kind == Item::kWait) {
    if (outstanding() || !w_queue_.empty() || aw_current_ || ar_current_) return false;
    pending.pop_front();
    return true;
  }

  TxnPtr txn = item.txn;
  if (txn->write ? bool(aw_current_) : bool(ar_current_)) return false;
  if (txn->write ? writes_out_ >= max_writes : reads_out_ >= max_reads) return false;
  if (!model.can_issue(*txn)) return false;
  if (!env.chance(100 - addr_gap_pct)) return false;

  model.issue(txn);
  if (txn->write) {
    // An early write offers its W beats some cycles before its AW
    if (w_early_pct && env.chance(w_early_pct))
      aw_hold_until_ = env.tile_cycle + uint64_t(env.rand_range(1, 8));
    aw_current_ = txn;
    writes_[txn->id].push_back(txn);
    w_queue_.push_back(txn);
    writes_out_++;
  } else {
    ar_current_ = txn;
    reads_[txn->id].push_back(txn);
    reads_out_++;
  }
  pending.pop_front();
  return true;
}

// ----------------------------------------------------------------------------
// One tile clock edge
// ----------------------------------------------------------------------------

void AxiManager::step(bool rst_n, const IniIn& in) {
  if (!rst_n) {
    reset();
    return;
  }

  // Handshakes of the cycle that ends at this edge
  if (out.aw.valid && in.aw_ready) {
    aw_current_->addr_done = true;
    aw_current_.reset();
    env.progress();
  }
  if (out.ar.valid && in.ar_ready) {
    ar_current_->addr_done = true;
    ar_current_->accept_ps = env.time_ps;
    ar_current_.reset();
    env.progress();
  }
  bool w_taken = out.w_valid && in.w_ready;
  if (w_taken) {
    TxnPtr txn = w_queue_.front();
    if (!txn->addr_done)
      env.error("tile %d initiator: W beat of write id %u addr 0x%llx taken before its AW", tile,
                txn->id, (unsigned long long)txn->addr);
    if (++txn->beats_done == txn->len + 1) {
      txn->accept_ps = env.time_ps;
      w_queue_.pop_front();
    }
    env.progress();
  }
  if (out.b_ready && in.b_valid) handle_b(in);
  if (out.r_ready && in.r_valid) handle_r(in);

  // New requests
  for (int tries = 0; tries < 4 && issue_next(); ++tries) {
  }
  bool aw_held = aw_current_ && env.tile_cycle < aw_hold_until_;
  if (aw_held && out.w_valid && w_queue_.front() == aw_current_) env.cover("w_before_aw");
  out.aw = aw_current_ && !aw_held ? ax_of(*aw_current_) : AxOut{};
  out.ar = ar_current_ ? ax_of(*ar_current_) : AxOut{};

  // Write data, held until taken
  if (!(out.w_valid && !w_taken)) {
    out.w_valid = false;
    if (!w_queue_.empty() && env.chance(100 - w_gap_pct)) {
      const Txn& txn = *w_queue_.front();
      int        beat = txn.beats_done;
      out.w_valid     = true;
      out.w_data      = txn.data[beat];
      out.w_strb      = txn.strb[beat];
      out.w_last      = beat == txn.len;
    }
  }

  out.b_ready = env.chance(resp_ready_pct);
  out.r_ready = env.chance(resp_ready_pct);
}

// ----------------------------------------------------------------------------
// Responses
// ----------------------------------------------------------------------------

void AxiManager::handle_b(const IniIn& in) {
  env.progress();
  auto& queue = writes_[in.b_id];
  if (queue.empty()) {
    env.error("tile %d initiator: B for id %u with no write outstanding", tile, in.b_id);
    return;
  }
  TxnPtr txn = queue.front();
  queue.pop_front();
  writes_out_--;
  reset_model.settle_b(txn, in.b_resp);
  txn->b_ps = env.time_ps;
  if (txn->red_group >= 0) red.b_seen(txn, in.b_resp);
  if (!txn->addr_done || txn->beats_done != txn->len + 1)
    env.error("tile %d initiator: B for id %u addr 0x%llx before its AW and last W were accepted",
              tile, in.b_id, (unsigned long long)txn->addr);
  if (in.b_resp != txn->bresp && !(txn->bresp_alt >= 0 && in.b_resp == txn->bresp_alt))
    env.error("tile %d initiator: write id %u addr 0x%llx len %d %s: B %s, expected %s", tile,
              in.b_id, (unsigned long long)txn->addr, txn->len, burst_name(txn->burst),
              resp_name(in.b_resp), resp_name(txn->bresp));
  env.cover(std::string("b_") + resp_name(in.b_resp));
  if (txn->packets.size() > 1) env.cover("multi_packet_write_one_b");
  model.complete(txn);
  completed++;
  if (txn->measure) measured.push_back(txn);
}

void AxiManager::handle_r(const IniIn& in) {
  env.progress();
  auto& queue = reads_[in.r_id];
  if (queue.empty()) {
    env.error("tile %d initiator: R for id %u with no read outstanding", tile, in.r_id);
    return;
  }
  TxnPtr txn = queue.front();
  if (r_packet_ && r_packet_ != txn)
    env.error("tile %d initiator: R id %u interleaved inside a packet of id %u", tile, in.r_id,
              r_packet_->id);
  if (!txn->addr_done)
    env.error("tile %d initiator: R for id %u before its AR was accepted", tile, in.r_id);

  int beat = txn->beats_done;
  reset_model.settle_r(txn, beat, in.r_resp);
  if (in.r_resp != txn->beat_resp[beat])
    env.error("tile %d initiator: read id %u addr 0x%llx beat %d of %d: %s, expected %s", tile,
              in.r_id, (unsigned long long)txn->addr, beat, txn->len + 1, resp_name(in.r_resp),
              resp_name(txn->beat_resp[beat]));
  for (size_t lane = 0; lane < in.r_data.size(); ++lane) {
    if (!txn->check[beat][lane] || in.r_data[lane] == txn->data[beat][lane]) continue;
    env.error("tile %d initiator: read id %u addr 0x%llx %s size %d beat %d lane %zu: 0x%02x, "
              "expected 0x%02x%s",
              tile, in.r_id, (unsigned long long)txn->addr, burst_name(txn->burst), txn->size,
              beat, lane, in.r_data[lane], txn->data[beat][lane],
              txn->beat_resp[beat] != kOkay ? " (error beats carry zero data)" : "");
    break;
  }
  if (in.r_last != (beat == txn->len))
    env.error("tile %d initiator: read id %u addr 0x%llx beat %d of %d has RLAST %d", tile,
              in.r_id, (unsigned long long)txn->addr, beat, txn->len + 1, int(in.r_last));
  if (txn->beat_resp[beat] != kOkay) env.cover("error_beat_zero_data");

  txn->beats_done++;
  r_packet_ = txn->packet_end[beat] ? nullptr : txn;
  if (beat == txn->len) {
    queue.pop_front();
    reads_out_--;
    if (txn->packets.size() > 1) env.cover("multi_packet_read_one_rlast");
    model.complete(txn);
    completed++;
    if (txn->measure) measured.push_back(txn);
  }
}

}  // namespace tb
