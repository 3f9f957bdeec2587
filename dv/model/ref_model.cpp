// ============================================================================
// ref_model.cpp : decode, packets, memory image and delivery scoreboard
// ============================================================================

#include "ref_model.h"

#include "mcast_model.h"
#include "red_model.h"
#include "axi_sram.h"

#include <algorithm>
#include <set>

#include "reset_model.h"

namespace tb {

RefModel model;

static const uint32_t kErrDecode = 1u << 0;
static const uint32_t kErrResp   = 1u << 2;
static const uint32_t kErrNetReset = 1u << 3;

static uint32_t error_info(const Txn& txn, int resp) {
  return (txn.id & 0xffffu) | (txn.write ? 1u << 16 : 0) | uint32_t(resp) << 18;
}

void RefModel::init() {
  error_ranges.assign(env.cfg.tiles(), {});
  err_status.assign(env.cfg.tiles(), 0);
  err_capture.assign(env.cfg.tiles(), ErrCapture{});
  expected_.assign(env.cfg.tiles(), {});
  reset_model.init();
}

// Only the first error while ERR_STATUS is zero is captured
void RefModel::error_event(int tile, uint32_t kind, const ErrCapture& capture) {
  if (!err_status[tile]) err_capture[tile] = capture;
  err_status[tile] |= kind;
}

void RefModel::clear_errors(int tile) {
  err_status[tile]  = 0;
  err_capture[tile] = ErrCapture{};
}

int RefModel::beat_status(int tile, uint64_t addr) const {
  for (const ErrorRange& range : error_ranges[tile])
    if (addr >= range.low && addr < range.high) return range.resp;
  return kOkay;
}

RefModel::MemByte& RefModel::mem_byte(int tile, uint64_t addr) {
  auto found = memory_.find(byte_key(tile, addr));
  if (found != memory_.end()) return found->second;
  return memory_[byte_key(tile, addr)] = MemByte{mem_init_byte(tile, addr), kKnown};
}

// ----------------------------------------------------------------------------
// Decode and packetization
// ----------------------------------------------------------------------------

void RefModel::prepare(Txn& txn) {
  const Config& cfg   = env.cfg;
  int           low   = cfg.local_addr_width;
  uint64_t      upper = cfg.addr_mask() & ((low + 8 >= 64) ? 0 : ~((1ull << (low + 8)) - 1));
  int           x     = int((txn.addr >> low) & 15);
  int           y     = int((txn.addr >> (low + 4)) & 15);

  // Address fields are logical, and an invalid harvest map decodes no tile
  txn.decerr = ((txn.addr ^ cfg.net_base) & upper) != 0 || !cfg.map_valid() ||
               x >= cfg.map_x.count || y >= cfg.map_y.count;
  txn.local  = txn.addr & ((1ull << low) - 1);
  txn.dests.clear();
  if (!txn.decerr) txn.dests.push_back(cfg.logical_tile(x, y));
  mcast.decode(txn);
  red.decode(txn);

  txn.beat_addr = beat_addresses(txn.local, txn.len, txn.size, txn.burst);
  txn.beat_resp.assign(txn.len + 1, kOkay);
  txn.packet_end.assign(txn.len + 1, false);
  txn.packets.clear();

  if (txn.no_packet()) {
    int status = txn.decerr ? kDecerr : txn.refused;
    txn.beat_resp.assign(txn.len + 1, status);
    txn.packet_end.assign(txn.len + 1, true);
    txn.bresp = status;
    return;
  }

  packetize(txn);
  txn.bresp = kOkay;
  for (Packet& packet : txn.packets) {
    packet.status = kOkay;
    for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat)
      packet.status = resp_worst(packet.status, beat_status(packet.tile, txn.beat_addr[beat]));
    for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat)
      txn.beat_resp[beat] = packet.status;
    txn.packet_end[packet.first_beat + packet.beats - 1] = true;
    txn.bresp = resp_worst(txn.bresp, packet.status);
  }
}

void RefModel::packetize(Txn& txn) {
  int      beats  = txn.len + 1;
  uint64_t bytes  = 1ull << txn.size;
  uint64_t window = bytes * uint64_t(beats);

  for (int tile : txn.dests) {
    if (txn.burst == kFixed) {
      int per = int(std::max<uint64_t>(1, 256 / bytes));
      for (int first = 0; first < beats; first += per) {
        Packet packet;
        packet.tile       = tile;
        packet.addr       = txn.beat_addr[first];
        packet.first_beat = first;
        packet.beats      = std::min(per, beats - first);
        packet.burst      = kFixed;
        txn.packets.push_back(packet);
      }
    } else if (txn.burst == kWrap && window <= 256) {
      Packet packet;
      packet.tile  = tile;
      packet.addr  = txn.beat_addr[0];
      packet.beats = beats;
      packet.burst = kWrap;
      txn.packets.push_back(packet);
    } else {
      for (int beat = 0; beat < beats; ++beat) {
        bool fresh = beat == 0 || (txn.beat_addr[beat] >> 8) != (txn.beat_addr[beat - 1] >> 8) ||
                     txn.beat_addr[beat] < txn.beat_addr[beat - 1];
        if (fresh) {
          Packet packet;
          packet.tile       = tile;
          packet.addr       = txn.beat_addr[beat];
          packet.first_beat = beat;
          packet.burst      = kIncr;
          txn.packets.push_back(packet);
        }
        txn.packets.back().beats++;
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Block locks keep concurrent accesses apart, so every read has one answer
// ----------------------------------------------------------------------------

std::vector<uint64_t> RefModel::lock_keys(const Txn& txn) const {
  std::set<uint64_t> keys;
  for (int tile : txn.dests)
    for (uint64_t addr : txn.beat_addr) keys.insert(byte_key(tile, addr >> 8));
  return std::vector<uint64_t>(keys.begin(), keys.end());
}

bool RefModel::can_issue(const Txn& txn) const {
  if (txn.no_packet()) return true;
  if (txn.red_group >= 0 && !red.can_issue(txn)) return false;
  for (uint64_t key : lock_keys(txn)) {
    auto found = locks_.find(key);
    if (found == locks_.end()) continue;
    const Lock& lock = found->second;
    if (!txn.write && lock.writers) return false;
    if (txn.write && lock.readers) return false;
    if (txn.write && lock.writers && (lock.writer_src != txn.src || lock.writer_id != txn.id))
      return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Issue and completion
// ----------------------------------------------------------------------------

void RefModel::issue(const TxnPtr& txn) {
  const int data_bytes = env.cfg.data_bytes();
  txn->issued          = true;
  txn->issue_ps        = env.time_ps;
  if (txn->red_group >= 0 && !txn->no_packet()) red.admit(txn);
  by_id_[std::make_tuple(txn->src, txn->write, txn->id)].push_back(txn);
  in_flight_.push_back(txn);

  if (txn->no_packet()) {
    if (txn->decerr)
      error_event(txn->src, kErrDecode, ErrCapture{{txn->addr}, {error_info(*txn, kDecerr)}, true});
    if (txn->decerr) env.cover(txn->write ? "decerr_write" : "decerr_read");
    if (txn->red_group >= 0 && !txn->decerr)
      red.refused(*txn);
    else if (txn->mcast)
      mcast.refuse(*txn);
    txn->check.assign(txn->len + 1, Bytes(data_bytes, 1));
    if (!txn->write) txn->data.assign(txn->len + 1, Bytes(data_bytes, 0));
    reset_model.on_issue(txn);
    return;
  }

  for (uint64_t key : lock_keys(*txn)) {
    Lock& lock = locks_[key];
    if (txn->write) {
      lock.writers++;
      lock.writer_src = txn->src;
      lock.writer_id  = txn->id;
    } else {
      lock.readers++;
    }
  }

  // A contribution writes nothing itself: its results are owed when the
  // sequences resolve (red_model.cpp)
  if (txn->red_group >= 0) return;

  int tile = txn->dests[0];
  if (txn->write) {
    for (int dest : txn->dests) {
      for (int beat = 0; beat <= txn->len; ++beat) {
        if (beat_status(dest, txn->beat_addr[beat]) != kOkay) continue;
        uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
        for (int lane = 0; lane < data_bytes; ++lane) {
          if (!txn->strb[beat][lane]) continue;
          MemByte& byte = mem_byte(dest, bus + lane);
          byte.value    = txn->data[beat][lane];
          byte.state    = kKnown;
        }
      }
    }
  } else {
    txn->data.assign(txn->len + 1, Bytes(data_bytes, 0));
    txn->check.assign(txn->len + 1, Bytes(data_bytes, 0));
    for (int beat = 0; beat <= txn->len; ++beat) {
      if (txn->beat_resp[beat] != kOkay) {
        std::fill(txn->check[beat].begin(), txn->check[beat].end(), 1);
        continue;
      }
      int low, high;
      beat_lanes(txn->beat_addr[beat], txn->size, data_bytes, low, high);
      uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
      for (int lane = low; lane <= high; ++lane) {
        MemByte& byte           = mem_byte(tile, bus + lane);
        txn->data[beat][lane]   = byte.value;
        txn->check[beat][lane]  = byte.state == kKnown;
      }
    }
  }

  for (size_t index = 0; index < txn->packets.size(); ++index)
    expected_[txn->packets[index].tile].push_back(Expected{txn, int(index)});
  if (txn->mcast) mcast.issue(txn);
  reset_model.on_issue(txn);
}

// Reads of one shape from several sources are told apart at the target only by
// arrival, so a read that completes first takes a delivery of its twin.
void RefModel::borrow_delivery(const TxnPtr& txn) {
  for (size_t index = 0; index < txn->packets.size(); ++index) {
    Packet& packet = txn->packets[index];
    if (packet.delivered) continue;
    for (const TxnPtr& other : in_flight_) {
      if (other == txn || other->write || other->size != txn->size || other->prot != txn->prot)
        continue;
      for (size_t twin = 0; twin < other->packets.size(); ++twin) {
        Packet& lent = other->packets[twin];
        if (!lent.delivered || lent.tile != packet.tile || lent.addr != packet.addr ||
            lent.beats != packet.beats || lent.burst != packet.burst)
          continue;
        lent.delivered   = false;
        packet.delivered = true;
        other->delivered--;
        txn->delivered++;
        for (Expected& entry : expected_[lent.tile]) {
          if (entry.txn != txn || entry.index != int(index)) continue;
          entry.txn   = other;
          entry.index = int(twin);
          break;
        }
        reset_model.on_delivery(txn, int(index), packet.tile);
        break;
      }
      if (packet.delivered) break;
    }
  }
}

void RefModel::complete(const TxnPtr& txn) {
  if (txn->red_group >= 0 && !txn->no_packet()) {
    red.complete(txn);
    for (uint64_t key : lock_keys(*txn)) {
      auto found = locks_.find(key);
      if (found == locks_.end()) continue;
      if (--found->second.writers <= 0 && !found->second.readers) locks_.erase(found);
    }
    // Results still owed are dropped, unless they may still land
    for (auto& list : expected_)
      list.remove_if([&](const Expected& entry) {
        return entry.txn == txn && !entry.txn->packets[entry.index].optional;
      });
    auto& queue = by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
    queue.erase(std::remove(queue.begin(), queue.end(), txn), queue.end());
    in_flight_.erase(std::remove(in_flight_.begin(), in_flight_.end(), txn), in_flight_.end());
    return;
  }
  if (!txn->write && txn->delivered != int(txn->packets.size())) borrow_delivery(txn);
  if (txn->delivered != int(txn->packets.size()) && !reset_model.excused(txn))
    env.error("tile %d %s id %u addr 0x%llx: response returned with %d of %zu packets performed at "
              "the target",
              txn->src, txn->write ? "write" : "read", txn->id, (unsigned long long)txn->addr,
              txn->delivered, txn->packets.size());

  if (txn->mcast && !txn->no_packet()) mcast.complete(txn);
  if (!txn->no_packet()) {
    for (uint64_t key : lock_keys(*txn)) {
      auto found = locks_.find(key);
      if (found == locks_.end()) continue;
      Lock& lock = found->second;
      if (txn->write) {
        lock.writers--;
      } else {
        lock.readers--;
      }
      if (!lock.readers && !lock.writers) locks_.erase(found);
    }
    bool failed = txn->write ? txn->bresp != kOkay : false;
    for (int resp : txn->beat_resp) failed |= !txn->write && resp != kOkay;
    if (failed && reset_model.net_failed(txn)) {
      error_event(txn->src, kErrNetReset, ErrCapture{{0}, {uint32_t(kSlverr) << 18}, true});
    } else if (failed) {
      // Each failing packet, at its first beat address, is a candidate
      const Config& cfg = env.cfg;
      ErrCapture    capture{{}, {}, true};
      for (const Packet& packet : txn->packets) {
        int resp = txn->write ? packet.status : txn->beat_resp[packet.first_beat];
        if (resp == kOkay) continue;
        capture.addrs.push_back(cfg.tile_addr(packet.tile, packet.addr));
        capture.infos.push_back(error_info(*txn, resp));
      }
      // A multicast ack names the logical tile that answered, and its status
      // is that of any failing packet. A failure that a reset caused has no
      // error range behind it, so a packet cut by a reset leaves the address
      // open.
      if (txn->mcast && !capture.infos.empty()) {
        capture.addr_known = txn->delivered == int(txn->packets.size());
        capture.infos      = {error_info(*txn, kSlverr), error_info(*txn, kDecerr)};
      } else if (capture.infos.empty()) {
        capture.addr_known = false;
        capture.addrs.push_back(0);
        capture.infos.push_back(error_info(*txn, kSlverr));
      }
      error_event(txn->src, kErrResp, capture);
    }
  }

  auto& queue = by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
  queue.erase(std::remove(queue.begin(), queue.end(), txn), queue.end());
  in_flight_.erase(std::remove(in_flight_.begin(), in_flight_.end(), txn), in_flight_.end());
  reset_model.on_complete(txn);
}

void RefModel::order_cover(const TxnPtr& txn) {
  auto& queue = by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
  if (std::find(queue.begin(), queue.end(), txn) == queue.end()) return;
  for (const TxnPtr& older : queue) {
    if (older == txn) break;
    if (older->delivered < int(older->packets.size())) {
      env.cover(txn->write ? "same_id_write_overtakes" : "same_id_read_overtakes");
      if (!txn->dests.empty() && !older->dests.empty() && txn->dests[0] != older->dests[0])
        env.cover("same_id_other_tile_overtakes");
      break;
    }
  }
}

// ----------------------------------------------------------------------------
// Delivery scoreboard
// ----------------------------------------------------------------------------

bool RefModel::match(const Txn& txn, const Packet& packet, const TargBurst& burst) const {
  if (burst.write != txn.write || burst.addr != packet.addr || burst.len != packet.beats - 1 ||
      burst.size != txn.size || burst.burst != packet.burst || burst.prot != txn.prot)
    return false;
  if (!txn.write) return true;
  for (int beat = 0; beat < packet.beats; ++beat) {
    const Bytes& strb = txn.strb[packet.first_beat + beat];
    const Bytes& data = txn.data[packet.first_beat + beat];
    for (size_t lane = 0; lane < strb.size(); ++lane) {
      if (burst.strb[beat][lane] != strb[lane]) return false;
      if (strb[lane] && burst.data[beat][lane] != data[lane]) return false;
    }
  }
  return true;
}

TxnPtr RefModel::target_burst(int tile, const TargBurst& burst) {
  auto& list = expected_[tile];
  // Owed packets first, then results that may or may not land
  for (int pass = 0; pass < 2; ++pass)
  for (auto entry = list.begin(); entry != list.end(); ++entry) {
    TxnPtr  txn    = entry->txn;
    Packet& packet = txn->packets[entry->index];
    if (packet.optional != (pass == 1)) continue;
    if (packet.red_expected) {
      if (!red.match(txn, entry->index, burst)) continue;
      packet.delivered = true;
      txn->delivered++;
      txn->last_w_ps = std::max(txn->last_w_ps, env.time_ps);
      list.erase(entry);
      return txn;
    }
    if (!match(*txn, packet, burst)) continue;

    packet.delivered = true;
    txn->delivered++;
    if (!txn->target_seen) {
      txn->target_seen = true;
      txn->target_ps   = burst.valid_ps;
    }
    int index = entry->index;
    txn->last_aw_ps = std::max(txn->last_aw_ps, burst.valid_ps);
    txn->last_w_ps  = std::max(txn->last_w_ps, env.time_ps);
    list.erase(entry);
    if (txn->delivered == int(txn->packets.size())) order_cover(txn);
    reset_model.on_delivery(txn, index, tile);
    return txn;
  }
  if (reset_model.other_burst(tile, burst)) return nullptr;

  env.error("tile %d target port: unexpected %s burst addr 0x%llx len %d size %d %s prot %d "
            "(no packet of that shape was sent to this tile, or it arrived twice)",
            tile, burst.write ? "write" : "read", (unsigned long long)burst.addr, burst.len,
            burst.size, burst_name(burst.burst), burst.prot);
  int shown = 0;
  for (const Expected& entry : list) {
    if (++shown > 4) break;
    const Packet& packet = entry.txn->packets[entry.index];
    env.note("       expected here: %s from tile %d addr 0x%llx len %d size %d %s prot %d",
             entry.txn->write ? "write" : "read", entry.txn->src, (unsigned long long)packet.addr,
             packet.beats - 1, entry.txn->size, burst_name(packet.burst), entry.txn->prot);
  }
  return nullptr;
}

// Responses leaving the targets against issue order, which the reorder buffer must undo
void RefModel::target_response(const TxnPtr& txn) {
  if (++txn->responded != int(txn->packets.size())) return;
  auto& queue = by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
  if (std::find(queue.begin(), queue.end(), txn) == queue.end()) return;
  for (const TxnPtr& older : queue) {
    if (older == txn) break;
    if (older->responded < int(older->packets.size())) {
      env.cover(txn->write ? "same_id_write_returns_reversed" : "same_id_read_returns_reversed");
      break;
    }
  }
}

// A transaction waits on a tile when an older one of its ID goes there,
// because responses of one ID return in issue order and same-ID writes to one
// block are held at the source. With itself set, its own set counts too.
bool RefModel::waits_on(const TxnPtr& txn, int tile, bool itself) const {
  auto found = by_id_.find(std::make_tuple(txn->src, txn->write, txn->id));
  if (found == by_id_.end()) return false;
  for (const TxnPtr& older : found->second) {
    if (older == txn && !itself) break;
    if (std::find(older->dests.begin(), older->dests.end(), tile) != older->dests.end())
      return true;
    if (older == txn) break;
  }
  return false;
}

// True when every packet still owed and every open transaction waits on the tile
bool RefModel::only_to(int tile) const {
  for (size_t other = 0; other < expected_.size(); ++other)
    for (const Expected& entry : expected_[other])
      if (int(other) != tile && !entry.txn->packets[entry.index].optional &&
          !waits_on(entry.txn, tile, false))
        return false;
  for (const TxnPtr& txn : in_flight_)
    if (!waits_on(txn, tile, true)) return false;
  return true;
}

void RefModel::dump_open_except(int tile) const {
  int shown = 0;
  for (size_t other = 0; other < expected_.size(); ++other) {
    for (const Expected& entry : expected_[other]) {
      if (int(other) == tile || waits_on(entry.txn, tile, false)) continue;
      if (++shown > 8) return;
      const Packet& packet = entry.txn->packets[entry.index];
      env.note("       undelivered: %s%s from tile %d to tile %zu addr 0x%llx beats %d %s",
               entry.txn->mcast ? "multicast " : "", entry.txn->write ? "write" : "read",
               entry.txn->src, other, (unsigned long long)packet.addr, packet.beats,
               burst_name(packet.burst));
    }
  }
  for (const TxnPtr& txn : in_flight_) {
    if (waits_on(txn, tile, true)) continue;
    if (++shown > 8) return;
    env.note("       open: %s from tile %d id %u addr 0x%llx, %d of %zu packets performed",
             txn->write ? "write" : "read", txn->src, txn->id, (unsigned long long)txn->addr,
             txn->delivered, txn->packets.size());
  }
}

size_t RefModel::expected_packets() const {
  size_t count = 0;
  for (const auto& list : expected_)
    for (const Expected& entry : list) count += !entry.txn->packets[entry.index].optional;
  return count;
}

// ----------------------------------------------------------------------------
// Reduction results
// ----------------------------------------------------------------------------

void RefModel::red_expect(int tile, const TxnPtr& txn, int index) {
  expected_[tile].push_back(Expected{txn, index});
}

void RefModel::red_set_byte(int tile, uint64_t addr, uint8_t value, bool known) {
  MemByte& byte = mem_byte(tile, addr);
  if (known) byte.value = value;
  byte.state = known ? kKnown : kUnknown;
}

// Every byte that the model knows must be in the SRAM, and every byte that
// the SRAM holds must be one the model knows or left open
void RefModel::compare_memory(int tile, AxiSram& sram) {
  int shown = 0;
  for (const auto& entry : memory_) {
    if (int(entry.first >> 40) != tile || entry.second.state != kKnown) continue;
    uint64_t addr = entry.first & ((1ull << 40) - 1);
    uint8_t  held = sram.peek(addr);
    if (held == entry.second.value) continue;
    if (++shown <= 4)
      env.error("tile %d SRAM byte 0x%llx holds 0x%02x, expected 0x%02x", tile,
                (unsigned long long)addr, held, entry.second.value);
  }
  for (const auto& entry : sram.memory()) {
    if (memory_.count(byte_key(tile, entry.first))) continue;
    if (entry.second == mem_init_byte(tile, entry.first)) continue;
    if (++shown <= 4)
      env.error("tile %d SRAM byte 0x%llx was written (0x%02x), which no transaction or result "
                "of the model did",
                tile, (unsigned long long)entry.first, entry.second);
  }
}

void RefModel::dump_expected(int limit) const {
  int shown = 0;
  for (size_t tile = 0; tile < expected_.size(); ++tile) {
    for (const Expected& entry : expected_[tile]) {
      if (++shown > limit) return;
      const Packet& packet = entry.txn->packets[entry.index];
      env.note("       undelivered: %s from tile %d to tile %zu addr 0x%llx beats %d %s",
               entry.txn->write ? "write" : "read", entry.txn->src, tile,
               (unsigned long long)packet.addr, packet.beats, burst_name(packet.burst));
    }
  }
}

// ----------------------------------------------------------------------------
// Reset of both domains
// ----------------------------------------------------------------------------

void RefModel::reset() {
  const int data_bytes = env.cfg.data_bytes();
  for (const TxnPtr& txn : in_flight_) {
    if (!txn->write || txn->no_packet()) continue;
    for (int tile : txn->dests) {
      for (int beat = 0; beat <= txn->len; ++beat) {
        uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
        for (int lane = 0; lane < data_bytes; ++lane)
          if (txn->strb[beat][lane]) mem_byte(tile, bus + lane).state = kUnknown;
      }
    }
  }
  mcast.reset();
  red.reset();
  in_flight_.clear();
  locks_.clear();
  by_id_.clear();
  for (auto& list : expected_) list.clear();
  for (int tile = 0; tile < env.cfg.tiles(); ++tile) clear_errors(tile);
  reset_model.clear();
}

void RefModel::final_check() {
  if (expected_packets()) {
    env.error("%zu request packets were never performed at their target", expected_packets());
    dump_expected(8);
  }
  if (!in_flight_.empty()) env.error("%zu transactions never completed", in_flight_.size());
}

}  // namespace tb
