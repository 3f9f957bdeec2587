// ============================================================================
// axi_sram.cpp : AXI4 subordinate SRAM model for the target port
// ============================================================================

#include "axi_sram.h"

#include <algorithm>
#include <iterator>

#include "mcast_model.h"

namespace tb {

void AxiSram::reset() {
  writes_.clear();
  reads_.clear();
  b_active_ = false;
  r_active_ = false;
  aw_seen_  = false;
  ar_seen_  = false;
  w_inside_ = false;
  out       = TargOut{};
  out.r_data.assign(env.cfg.data_bytes(), 0);
}

// Bursts whose address was valid before the given time and whose response is still owed
int AxiSram::owed_before(uint64_t ps) const {
  int count = 0;
  for (const Write& write : writes_) count += write.burst.valid_ps < ps;
  for (const Read& read : reads_) count += read.burst.valid_ps < ps;
  return count;
}

// Write bursts whose AW was taken and that still owe W beats
int AxiSram::owing_beats() const {
  int count = 0;
  for (const Write& write : writes_) count += write.beats <= write.burst.len;
  return count;
}

uint8_t AxiSram::load(uint64_t addr) {
  auto found = mem_.find(addr);
  return found == mem_.end() ? mem_init_byte(tile, addr) : found->second;
}

uint64_t AxiSram::latency() { return uint64_t(env.rand_range(latency_min, latency_max)); }

TargBurst AxiSram::decode_ax(bool write, uint32_t id, uint64_t addr, uint32_t ctl,
                             uint64_t valid_ps) {
  TargBurst burst;
  burst.write    = write;
  burst.id       = int(id);
  burst.addr     = addr;
  burst.valid_ps = valid_ps;
  ax_fields(ctl, burst.len, burst.size, burst.burst, burst.lock, burst.cache, burst.prot,
            burst.qos);

  const char* channel = write ? "AW" : "AR";
  if (int(id) >= env.cfg.targ_outstanding)
    env.error("tile %d target port: %s id %u not below targ_outstanding %d", tile, channel, id,
              env.cfg.targ_outstanding);
  if (burst.lock || burst.cache || burst.qos)
    env.error("tile %d target port: %s lock %d cache %d qos %d, expected zero", tile, channel,
              burst.lock, burst.cache, burst.qos);
  if (burst.size > env.cfg.max_size() || burst.burst == 3)
    env.error("tile %d target port: %s size %d burst %d is illegal", tile, channel, burst.size,
              burst.burst);
  if (int(writes_.size() + reads_.size()) >= env.cfg.targ_outstanding)
    env.error("tile %d target port: more than %d requests outstanding", tile,
              env.cfg.targ_outstanding);
  return burst;
}

// ----------------------------------------------------------------------------
// Write beats land in AW order
// ----------------------------------------------------------------------------

void AxiSram::accept_beat(const TargIn& in) {
  Write* write = nullptr;
  for (Write& entry : writes_) {
    if (entry.beats <= entry.burst.len) {
      write = &entry;
      break;
    }
  }
  if (!write) {
    env.error("tile %d target port: W beat accepted with no AW", tile);
    return;
  }

  TargBurst& burst = write->burst;
  int        beat  = write->beats++;
  burst.data.push_back(in.w_data);
  burst.strb.push_back(in.w_strb);
  if (in.w_last != (beat == burst.len))
    env.error("tile %d target port: write addr 0x%llx beat %d of %d has WLAST %d", tile,
              (unsigned long long)burst.addr, beat, burst.len + 1, int(in.w_last));

  uint64_t addr       = beat_addresses(burst.addr, burst.len, burst.size, burst.burst)[beat];
  int      status     = model.beat_status(tile, addr);
  int      data_bytes = env.cfg.data_bytes();
  write->resp         = resp_worst(write->resp, status);
  if (status == kOkay) {
    uint64_t bus = addr & ~uint64_t(data_bytes - 1);
    for (int lane = 0; lane < data_bytes; ++lane)
      if (in.w_strb[lane]) mem_[bus + lane] = in.w_data[lane];
  }

  w_inside_ = beat != burst.len;
  if (beat == burst.len) {
    write->done     = true;
    write->ready_at = env.tile_cycle + latency();
    write->txn      = model.target_burst(tile, burst);
  }
}

// With one clock, an INCR write of port-wide beats and one beat per payload
// word may start its W beats before its payload is complete, and then pause
// while a late word arrives (interface specification, section 7)
bool AxiSram::may_pause(const TargBurst& burst) const {
  const Config& cfg = env.cfg;
  if (!cfg.tile_sync || burst.burst != kIncr || burst.size != cfg.max_size()) return false;
  uint64_t flit  = uint64_t(cfg.flit_width / 8);
  uint64_t word  = uint64_t(cfg.data_bytes());
  uint64_t first = burst.addr & 255;
  uint64_t last  = (first & ~(word - 1)) + uint64_t(burst.len + 1) * word - 1;
  uint64_t flits = last / flit - first / flit + 1;
  return uint64_t(burst.len + 1) == (flits * flit + word - 1) / word;
}

// ----------------------------------------------------------------------------
// One tile clock edge
// ----------------------------------------------------------------------------

void AxiSram::step(bool rst_n, const TargIn& in) {
  if (!rst_n) {
    reset();
    return;
  }

  if (in.aw_valid && !aw_seen_) {
    aw_seen_  = true;
    aw_since_ = env.time_ps;
  }
  if (in.ar_valid && !ar_seen_) {
    ar_seen_  = true;
    ar_since_ = env.time_ps;
  }

  // Requests
  if (in.aw_valid && out.aw_ready) {
    Write write;
    write.burst = decode_ax(true, in.aw_id, in.aw_addr, in.aw_ctl, aw_since_);
    writes_.push_back(write);
    aw_seen_ = false;
    packets++;
    env.progress();
  }

  bool aw_owing = in.aw_valid;
  for (const Write& entry : writes_) aw_owing |= entry.beats <= entry.burst.len;
  if (in.w_valid && !aw_owing)
    env.error("tile %d target port: W valid before its AW was issued", tile);
  // A held tile accepts nothing until its hold ends, then the model checks
  // that only traffic to this tile is still open
  bool closed = never_accept || env.noc_cycle < hold_until;
  if (hold_until && !closed) {
    mcast.hold_end(tile);
    hold_until = 0;
  }

  if (w_inside_ && !in.w_valid && ready_pct >= 100 && !closed) {
    auto open = std::find_if(writes_.begin(), writes_.end(),
                             [](const Write& entry) { return entry.beats <= entry.burst.len; });
    if (open != writes_.end() && may_pause(open->burst))
      env.cover("w_pause_early");
    else
      env.error("tile %d target port: gap in a W burst while w_ready was held high", tile);
  }
  if (in.w_valid && out.w_ready) {
    accept_beat(in);
    env.progress();
  }

  if (in.ar_valid && out.ar_ready) {
    Read read;
    read.burst    = decode_ax(false, in.ar_id, in.ar_addr, in.ar_ctl, ar_since_);
    read.addrs    = beat_addresses(read.burst.addr, read.burst.len, read.burst.size,
                                   read.burst.burst);
    read.ready_at = env.tile_cycle + latency();
    read.txn      = model.target_burst(tile, read.burst);
    reads_.push_back(read);
    ar_seen_ = false;
    packets++;
    env.progress();
  }

  // Responses taken
  if (out.b_valid && in.b_ready) {
    if (b_current_->txn) model.target_response(b_current_->txn);
    writes_.erase(b_current_);
    b_active_ = false;
    env.progress();
  }
  if (out.r_valid && in.r_ready) {
    if (++r_current_->sent > r_current_->burst.len) {
      if (r_current_->txn) model.target_response(r_current_->txn);
      reads_.erase(r_current_);
      r_active_ = false;
    }
    env.progress();
  }

  // Ready
  bool owing   = false;
  for (const Write& entry : writes_) owing |= entry.beats <= entry.burst.len;
  closed       = never_accept || env.noc_cycle < hold_until;
  out.aw_ready = !closed && env.chance(ready_pct);
  out.ar_ready = !closed && env.chance(ready_pct);
  out.w_ready  = !closed && owing && env.chance(ready_pct);

  // Write response: any ready burst whose ID has no older one pending
  if (!b_active_) {
    std::vector<std::list<Write>::iterator> ready;
    for (auto entry = writes_.begin(); entry != writes_.end(); ++entry) {
      bool older = false;
      for (auto before = writes_.begin(); before != entry; ++before)
        older |= before->burst.id == entry->burst.id;
      if (!older && entry->done && env.tile_cycle >= entry->ready_at) ready.push_back(entry);
    }
    if (!ready.empty() && env.chance(resp_pct)) {
      b_current_ = ready[env.rand_below(ready.size())];
      b_active_  = true;
    }
  }
  out.b_valid = b_active_;
  if (b_active_) {
    out.b_id   = uint32_t(b_current_->burst.id);
    out.b_resp = b_current_->resp;
  }

  // Read data, one burst at a time, bursts out of order across IDs
  if (!r_active_) {
    std::vector<std::list<Read>::iterator> ready;
    for (auto entry = reads_.begin(); entry != reads_.end(); ++entry) {
      bool older = false;
      for (auto before = reads_.begin(); before != entry; ++before)
        older |= before->burst.id == entry->burst.id;
      if (!older && env.tile_cycle >= entry->ready_at) ready.push_back(entry);
    }
    if (!ready.empty()) {
      r_current_ = ready[env.rand_below(ready.size())];
      r_active_  = true;
    }
  }
  bool r_hold = out.r_valid && !in.r_ready;
  if (!r_hold) {
    out.r_valid = r_active_ && env.chance(resp_pct);
    if (out.r_valid) {
      const Read& read       = *r_current_;
      int         data_bytes = env.cfg.data_bytes();
      uint64_t    addr       = read.addrs[read.sent];
      uint64_t    bus        = addr & ~uint64_t(data_bytes - 1);
      out.r_id               = uint32_t(read.burst.id);
      out.r_resp             = model.beat_status(tile, addr);
      out.r_last             = read.sent == read.burst.len;
      out.r_data.resize(data_bytes);
      for (int lane = 0; lane < data_bytes; ++lane) out.r_data[lane] = load(bus + lane);
    }
  }
}

}  // namespace tb
