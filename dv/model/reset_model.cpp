// ============================================================================
// reset_model.cpp : outcomes of a single-domain reset
// ============================================================================

#include "reset_model.h"
#include "red_model.h"

#include <algorithm>
#include <set>

#include "mcast_model.h"
#include "test_case.h"

namespace tb {

ResetModel reset_model;

void ResetModel::init() {
  int tiles = env.cfg.tiles();
  tile_in_reset_.assign(tiles, false);
  tile_resets_.assign(tiles, 0);
  new_since_net_.assign(tiles, false);
  orphans_.assign(tiles, {});
  lost_.assign(tiles, {});
  old_.assign(tiles, {});
}

void ResetModel::clear() {
  int tiles = env.cfg.tiles();
  info_.clear();
  taint_.clear();
  orphans_.assign(tiles, {});
  lost_.assign(tiles, {});
  old_.assign(tiles, {});
  new_since_net_.assign(tiles, false);
  net_resets_ = 0;
}

// ----------------------------------------------------------------------------
// Byte bookkeeping
// ----------------------------------------------------------------------------

void ResetModel::forget_bytes(const Txn& txn, int index) {
  const Packet& packet     = txn.packets[index];
  const int     data_bytes = env.cfg.data_bytes();
  if (!txn.write) return;
  for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat) {
    uint64_t bus = txn.beat_addr[beat] & ~uint64_t(data_bytes - 1);
    for (int lane = 0; lane < data_bytes; ++lane)
      if (txn.strb[beat][lane]) model.mem_byte(packet.tile, bus + lane).state = RefModel::kUnknown;
  }
}

void ResetModel::taint(const Txn& txn, int index, int delta) {
  const Packet& packet     = txn.packets[index];
  const int     data_bytes = env.cfg.data_bytes();
  for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat) {
    uint64_t bus = txn.beat_addr[beat] & ~uint64_t(data_bytes - 1);
    for (int lane = 0; lane < data_bytes; ++lane) {
      if (!txn.strb[beat][lane]) continue;
      uint64_t key     = model.byte_key(packet.tile, bus + lane);
      auto&    sources = taint_[key];
      if ((sources[txn.src] += delta) <= 0) sources.erase(txn.src);
      if (sources.empty()) taint_.erase(key);
    }
  }
}

// ----------------------------------------------------------------------------
// Matching of bursts that no live packet explains
// ----------------------------------------------------------------------------

// Write beats cut off by a reset may arrive with zero strobes
bool ResetModel::loose_match(const Txn& txn, const Packet& packet, const TargBurst& burst) const {
  if (burst.write != txn.write || burst.addr != packet.addr || burst.len != packet.beats - 1 ||
      burst.size != txn.size || burst.burst != packet.burst || burst.prot != txn.prot)
    return false;
  if (!txn.write) return true;
  for (int beat = 0; beat < packet.beats; ++beat) {
    const Bytes& strb = txn.strb[packet.first_beat + beat];
    const Bytes& data = txn.data[packet.first_beat + beat];
    for (size_t lane = 0; lane < strb.size(); ++lane) {
      if (burst.strb[beat][lane] && !strb[lane]) return false;
      if (burst.strb[beat][lane] && burst.data[beat][lane] != data[lane]) return false;
    }
  }
  return true;
}

bool ResetModel::take_stray(std::vector<std::list<Stray>>& lists, int tile,
                            const TargBurst& burst, Stray& found) {
  auto& list = lists[tile];
  for (auto entry = list.begin(); entry != list.end(); ++entry) {
    if (!loose_match(*entry->txn, entry->txn->packets[entry->index], burst)) continue;
    found = *entry;
    list.erase(entry);
    return true;
  }
  return false;
}

bool ResetModel::other_burst(int tile, const TargBurst& burst) {
  Stray found;
  if (take_stray(old_, tile, burst, found)) {
    env.cover("net_reset_burst_finished");
    if (new_since_net_[tile])
      env.error("tile %d target port: %s burst addr 0x%llx of a transaction ended by the network "
                "reset was started after a newer request at this port",
                tile, burst.write ? "write" : "read", (unsigned long long)burst.addr);
    return true;
  }
  if (take_stray(orphans_, tile, burst, found)) {
    env.cover("orphan_performed");
    if (found.txn->write) taint(*found.txn, found.index, -1);
    return true;
  }
  if (take_stray(lost_, tile, burst, found)) {
    env.error("tile %d target port: %s burst addr 0x%llx of tile %d from before its reset was "
              "performed after a newer write of that tile had been performed",
              tile, burst.write ? "write" : "read", (unsigned long long)burst.addr,
              found.txn->src);
    return true;
  }
  return false;
}

// Older-epoch requests of a source have all been answered once its new write is performed
void ResetModel::lose_older(int src, int epoch) {
  for (auto& list : orphans_) {
    for (auto entry = list.begin(); entry != list.end();) {
      if (entry->txn->src != src || entry->epoch >= epoch) {
        ++entry;
        continue;
      }
      if (entry->txn->write) taint(*entry->txn, entry->index, -1);
      lost_[entry->txn->packets[entry->index].tile].push_back(*entry);
      entry = list.erase(entry);
    }
  }
}

// ----------------------------------------------------------------------------
// Reset events
// ----------------------------------------------------------------------------

void ResetModel::tile_reset_begin(int tile) {
  red.tile_reset(tile);
  tile_in_reset_[tile] = true;
  tile_resets_[tile]++;
  model.clear_errors(tile);
  env.cover("tile_reset");

  // The tile's registers return to their reset values, multicast table included
  for (McEntry& entry : mcast.tables[tile]) entry = McEntry{};

  std::vector<TxnPtr> cut;
  bool                target_busy = false;
  for (const TxnPtr& txn : model.in_flight_) {
    if (txn->src == tile) cut.push_back(txn);
    if (txn->src != tile && txn->addr_done && !txn->dests.empty() && txn->dests[0] == tile)
      target_busy = true;
  }
  if (target_busy) env.cover("tile_reset_target_in_traffic");
  if (bench.srams[tile]->busy()) env.cover("tile_reset_sram_busy");
  if (bench.srams[tile]->owing_beats()) env.cover("tile_reset_sram_mid_write");

  uint64_t reads = 0;
  for (const TxnPtr& txn : cut) {
    // Drop the transaction from the live bookkeeping
    auto& queue = model.by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
    queue.erase(std::remove(queue.begin(), queue.end(), txn), queue.end());
    auto& flight = model.in_flight_;
    flight.erase(std::remove(flight.begin(), flight.end(), txn), flight.end());
    if (!txn->decerr) {
      for (uint64_t key : model.lock_keys(*txn)) {
        auto found = model.locks_.find(key);
        if (found == model.locks_.end()) continue;
        if (txn->write) {
          found->second.writers--;
        } else {
          found->second.readers--;
        }
        if (!found->second.readers && !found->second.writers) model.locks_.erase(found);
      }
    }
    for (auto& list : model.expected_)
      list.remove_if([&](const RefModel::Expected& entry) { return entry.txn == txn; });

    auto  found = info_.find(txn);
    Info* info  = found == info_.end() ? nullptr : &found->second;
    if (!txn->addr_done) {
      for (size_t index = 0; index < txn->packets.size(); ++index) forget_bytes(*txn, int(index));
    } else {
      if (!txn->write) reads++;
      if (txn->write && txn->beats_done > 0 && txn->beats_done <= txn->len)
        env.cover("tile_reset_mid_write");
      if (txn->write && txn->packets.size() > 1) env.cover("tile_reset_multi_packet_write");
      if (info && !info->net_failed) {
        for (size_t index = 0; index < txn->packets.size(); ++index) {
          if (txn->packets[index].delivered) continue;
          orphans_[txn->packets[index].tile].push_back(Stray{txn, int(index), info->src_epoch});
          if (txn->write) {
            forget_bytes(*txn, int(index));
            taint(*txn, int(index), 1);
          }
        }
      }
    }
    if (found != info_.end()) info_.erase(found);
  }
  if (reads) env.cover("tile_reset_reads_outstanding", reads);
  if (!cut.empty()) env.cover("tile_reset_initiator_in_traffic");
}

void ResetModel::tile_reset_end(int tile) { tile_in_reset_[tile] = false; }

void ResetModel::net_reset_begin() {
  red.net_reset();
  net_in_reset_ = true;
  net_resets_++;
  net_reset_ps_ = env.time_ps;
  new_since_net_.assign(env.cfg.tiles(), false);
  env.cover("net_reset");

  // Packets in the network are lost, but a burst that a target had begun may finish
  taint_.clear();
  for (int tile = 0; tile < env.cfg.tiles(); ++tile) {
    old_[tile].splice(old_[tile].end(), orphans_[tile]);
    lost_[tile].clear();
    if (bench.srams[tile]->busy()) env.cover("net_reset_target_busy");
    if (bench.srams[tile]->owing_beats()) env.cover("net_reset_target_mid_write");
  }

  // A packet performed before the reset may keep its response, any other ends
  // with SLVERR; a burst answered at the port without a packet is untouched
  uint64_t ended = 0;
  for (const TxnPtr& txn : model.in_flight_) {
    if (!txn->addr_done || txn->decerr) continue;
    auto found = info_.find(txn);
    if (found == info_.end() || found->second.net_failed) continue;
    Info& info      = found->second;
    info.net_failed = true;
    info.before_net.assign(txn->packets.size(), false);
    for (size_t index = 0; index < txn->packets.size(); ++index)
      info.before_net[index] = txn->packets[index].delivered;
    ended++;
    if (txn->packets.size() > 1) env.cover("net_reset_multi_packet");

    for (auto& list : model.expected_) {
      for (auto entry = list.begin(); entry != list.end();) {
        if (entry->txn != txn) {
          ++entry;
          continue;
        }
        old_[entry->txn->packets[entry->index].tile].push_back(Stray{txn, entry->index, 0});
        entry = list.erase(entry);
      }
    }
  }
  if (ended) env.cover("net_reset_ended_transactions", ended);
}

void ResetModel::net_reset_end() { net_in_reset_ = false; }

// ----------------------------------------------------------------------------
// Transaction hooks
// ----------------------------------------------------------------------------

void ResetModel::on_issue(const TxnPtr& txn) {
  Info info;
  info.src_epoch = tile_resets_[txn->src];
  info.delivered_at.assign(txn->packets.size(), -1);
  if (!txn->dests.empty()) {
    int tile             = txn->dests[0];
    info.target_resets   = tile_resets_[tile];
    info.target_in_reset = tile_in_reset_[tile];
    if (info.target_in_reset) env.cover("request_to_tile_in_reset");
  }
  info_[txn] = info;
  if (!txn->write || txn->decerr || taint_.empty()) return;

  // Only the source's own newer writes are ordered after its orphans
  const int data_bytes = env.cfg.data_bytes();
  for (const Packet& packet : txn->packets) {
    for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat) {
      uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
      for (int lane = 0; lane < data_bytes; ++lane) {
        if (!txn->strb[beat][lane]) continue;
        auto found = taint_.find(model.byte_key(packet.tile, bus + lane));
        if (found == taint_.end()) continue;
        bool others = false;
        for (const auto& source : found->second) others |= source.first != txn->src;
        if (others) model.mem_byte(packet.tile, bus + lane).state = RefModel::kUnknown;
      }
    }
  }
}

void ResetModel::on_delivery(const TxnPtr& txn, int index, int tile) {
  auto found = info_.find(txn);
  if (found == info_.end()) return;
  found->second.delivered_at[index] = tile_resets_[tile];

  if (net_resets_ && !new_since_net_[tile]) {
    new_since_net_[tile] = true;
    int owed             = bench.srams[tile]->owed_before(net_reset_ps_);
    if (owed)
      env.error("tile %d target port: new %s burst addr 0x%llx issued while %d bursts from before "
                "the network reset still owe their response",
                tile, txn->write ? "write" : "read", (unsigned long long)txn->packets[index].addr,
                owed);
  }
  if (txn->write && found->second.src_epoch > 0) lose_older(txn->src, found->second.src_epoch);
}

bool ResetModel::net_failed(const TxnPtr& txn) const {
  auto found = info_.find(txn);
  return found != info_.end() && found->second.net_failed;
}

int ResetModel::options(const Txn& txn, const Info& info, int index) const {
  const Packet& packet = txn.packets[index];
  int           tile   = packet.tile;
  if (info.net_failed) return info.before_net[index] ? (kNormal | kError) : kError;
  if (packet.delivered) {
    return tile_resets_[tile] > info.delivered_at[index] ? (kNormal | kError) : kNormal;
  }
  bool exposed = info.target_in_reset || tile_resets_[tile] > info.target_resets;
  return exposed ? kError : kNormal;
}

bool ResetModel::excused(const TxnPtr& txn) const {
  auto found = info_.find(txn);
  if (found == info_.end()) return false;
  if (found->second.net_failed) return true;
  for (size_t index = 0; index < txn->packets.size(); ++index)
    if (!txn->packets[index].delivered && !(options(*txn, found->second, int(index)) & kError))
      return false;
  return true;
}

// A packet answered without reaching its target must never reach it later
void ResetModel::on_complete(const TxnPtr& txn) {
  info_.erase(txn);
  if (txn->delivered == int(txn->packets.size())) return;
  for (auto& list : model.expected_)
    list.remove_if([&](const RefModel::Expected& entry) { return entry.txn == txn; });
}

// Reads of one shape from several sources are told apart only by arrival, so a
// read whose response shows that it was performed, or not, takes the delivery
// state of a twin that is still waiting for its response.
bool ResetModel::swap_twin(const TxnPtr& txn, int index, int want) {
  Packet& packet = txn->packets[index];
  if (txn->write) return false;
  for (const TxnPtr& other : model.in_flight_) {
    if (other == txn || other->write || other->size != txn->size || other->prot != txn->prot)
      continue;

    // A same-ID read of the same source waits at the source for this one
    if (other->src == txn->src && other->id == txn->id) continue;
    for (size_t twin = 0; twin < other->packets.size(); ++twin) {
      Packet& peer = other->packets[twin];
      if (peer.delivered == packet.delivered || peer.tile != packet.tile ||
          peer.addr != packet.addr || peer.beats != packet.beats || peer.burst != packet.burst)
        continue;
      auto mine   = info_.find(txn);
      auto theirs = info_.find(other);
      if (mine == info_.end() || theirs == info_.end() || mine->second.net_failed ||
          theirs->second.net_failed)
        continue;

      // Only the waiting side has an entry in the expected list
      auto exchange = [&]() {
        const TxnPtr& waiting = packet.delivered ? other : txn;
        int           from    = packet.delivered ? int(twin) : index;
        const TxnPtr& taking  = packet.delivered ? txn : other;
        int           to      = packet.delivered ? index : int(twin);
        for (RefModel::Expected& entry : model.expected_[packet.tile]) {
          if (entry.txn != waiting || entry.index != from) continue;
          entry.txn   = taking;
          entry.index = to;
          break;
        }
        std::swap(packet.delivered, peer.delivered);
        std::swap(mine->second.delivered_at[index], theirs->second.delivered_at[twin]);
        txn->delivered += packet.delivered ? 1 : -1;
        other->delivered += peer.delivered ? 1 : -1;
      };
      exchange();
      if (options(*txn, mine->second, index) & want) return true;
      exchange();
      continue;
    }
  }
  return false;
}

// ----------------------------------------------------------------------------
// Responses whose status the specification leaves open
// ----------------------------------------------------------------------------

void ResetModel::settle_b(const TxnPtr& txn, int resp) {
  auto found = info_.find(txn);
  if (txn->decerr || found == info_.end()) return;

  std::set<int> reachable{kOkay};
  bool          open = false;
  for (size_t index = 0; index < txn->packets.size(); ++index) {
    int              opts = options(*txn, found->second, int(index));
    std::vector<int> outcomes;
    if (opts & kNormal) outcomes.push_back(txn->packets[index].status);
    if (opts & kError) outcomes.push_back(kSlverr);
    open |= opts != kNormal;
    std::set<int> next;
    for (int before : reachable)
      for (int outcome : outcomes) next.insert(resp_worst(before, outcome));
    reachable = next;
  }
  if (!open) return;

  if (!reachable.count(resp)) {
    if (reachable.size() == 1) txn->bresp = *reachable.begin();
    std::string names;
    for (int allowed : reachable) names += std::string(" ") + resp_name(allowed);
    env.note("       write id %u from tile %d: a reset left B open, allowed:%s", txn->id, txn->src,
             names.c_str());
    return;
  }
  txn->bresp = resp;
  if (resp != kSlverr) return;
  env.cover("reset_write_slverr");
  for (size_t index = 0; index < txn->packets.size(); ++index)
    if (options(*txn, found->second, int(index)) & kError) forget_bytes(*txn, int(index));
}

void ResetModel::settle_r(const TxnPtr& txn, int beat, int resp) {
  auto found = info_.find(txn);
  if (txn->decerr || found == info_.end()) return;

  for (size_t index = 0; index < txn->packets.size(); ++index) {
    const Packet& packet = txn->packets[index];
    if (packet.first_beat != beat) continue;
    // An error response gives its delivery to a waiting twin where it can
    bool error_resp = resp == kSlverr && packet.status != kSlverr;
    int  want       = error_resp ? kError : kNormal;
    int  opts       = options(*txn, found->second, int(index));
    if ((!(opts & want) || (error_resp && packet.delivered)) && swap_twin(txn, int(index), want))
      opts = options(*txn, found->second, int(index));
    if (opts == kNormal) return;
    bool error = opts == kError || (resp == kSlverr && packet.status != kSlverr);
    if (!error) return;
    env.cover("reset_read_slverr");
    if (!packet.delivered)
      model.expected_[packet.tile].remove_if([&](const RefModel::Expected& entry) {
        return entry.txn == txn && entry.index == int(index);
      });
    const int data_bytes = env.cfg.data_bytes();
    for (int each = packet.first_beat; each < packet.first_beat + packet.beats; ++each) {
      txn->beat_resp[each] = kSlverr;
      txn->data[each].assign(data_bytes, 0);
      txn->check[each].assign(data_bytes, 1);
    }
    return;
  }
}

}  // namespace tb
