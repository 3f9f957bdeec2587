// ============================================================================
// red_model.cpp : reference model of in-network reduction
// ============================================================================

#include "red_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>

#include "mcast_model.h"
#include "test_case.h"

namespace tb {

RedModel red;

// ----------------------------------------------------------------------------
// FP32 sums
// ----------------------------------------------------------------------------

namespace {

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

bool is_nan(uint32_t bits) { return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu); }
bool is_inf(uint32_t bits) { return (bits & 0x7FFFFFFFu) == 0x7F800000u; }

// A subnormal input is a zero of its sign
uint32_t flush(uint32_t bits) {
  if ((bits & 0x7F800000u) == 0 && (bits & 0x007FFFFFu)) return bits & 0x80000000u;
  return bits;
}

const uint32_t kQuietNan = 0x7FC00000u;

}  // namespace

uint32_t red_fp_add(uint32_t a, uint32_t b) {
  a = flush(a);
  b = flush(b);
  if (is_nan(a) || is_nan(b)) return kQuietNan;
  if (is_inf(a) && is_inf(b) && (a ^ b) >> 31) return kQuietNan;
  volatile float left = float_of(a), right = float_of(b);
  volatile float sum  = left + right;
  uint32_t       bits = bits_of(sum);
  if (is_nan(bits)) return kQuietNan;
  // A magnitude below 2^-126 is a zero of its sign
  if ((bits & 0x7F800000u) == 0) bits &= 0x80000000u;
  return bits;
}

// The sum is the same in every order when it has NaN or infinite inputs, when
// every input is zero, or when all inputs are multiples of one power of two
// no smaller than 2^-126 whose magnitudes add up to below 2^24 of that unit
uint32_t red_fp_sum(const std::vector<uint32_t>& values, bool& exact) {
  exact = true;
  if (values.empty()) return 0;
  std::vector<uint32_t> flushed;
  bool nan = false, pos_inf = false, neg_inf = false, all_neg_zero = true, any_nonzero = false;
  for (uint32_t value : values) {
    uint32_t bits = flush(value);
    flushed.push_back(bits);
    nan |= is_nan(bits);
    if (is_inf(bits)) (bits >> 31 ? neg_inf : pos_inf) = true;
    if (bits != 0x80000000u) all_neg_zero = false;
    if (bits & 0x7FFFFFFFu) any_nonzero = true;
  }
  if (nan || (pos_inf && neg_inf)) return kQuietNan;
  if (pos_inf) return 0x7F800000u;
  if (neg_inf) return 0xFF800000u;
  if (!any_nonzero) return all_neg_zero ? 0x80000000u : 0u;

  // Integer mantissas on a common unit
  struct Part {
    int64_t mantissa;
    int     exponent;
  };
  std::vector<Part> parts;
  int               low = 1000;
  for (uint32_t bits : flushed) {
    if (!(bits & 0x7FFFFFFFu)) continue;
    int     biased   = int(bits >> 23 & 0xFF);
    int64_t mantissa = int64_t((bits & 0x007FFFFFu) | 0x00800000u);
    int     exponent = biased - 150;
    while (!(mantissa & 1)) {
      mantissa >>= 1;
      exponent++;
    }
    if (bits >> 31) mantissa = -mantissa;
    parts.push_back(Part{mantissa, exponent});
    low = std::min(low, exponent);
  }
  int64_t total = 0, magnitude = 0;
  bool    fits  = true;
  for (const Part& part : parts) {
    int shift = part.exponent - low;
    if (shift > 30) {
      fits = false;
      break;
    }
    total += part.mantissa * (int64_t(1) << shift);
    magnitude += std::llabs(part.mantissa) * (int64_t(1) << shift);
    if (magnitude >= (int64_t(1) << 24)) {
      fits = false;
      break;
    }
  }
  if (fits && low >= -126) {
    if (total == 0) return 0u;
    return bits_of(float(std::ldexp(double(total), low)));
  }

  // Otherwise the bits depend on the order, and every member must agree
  exact        = false;
  uint32_t sum = flushed[0];
  for (size_t index = 1; index < flushed.size(); ++index) sum = red_fp_add(sum, flushed[index]);
  return sum;
}

// ----------------------------------------------------------------------------
// State
// ----------------------------------------------------------------------------

void RedModel::init() {
  const Config& cfg = env.cfg;
  tiles.assign(cfg.tiles(), {});
  status.assign(cfg.tiles(), 0);
  status_may.assign(cfg.tiles(), 0);
  err_may.assign(cfg.tiles(), 0);
  refused_count.assign(cfg.tiles(), {});
  latest_.clear();
}

// Both domains: every register returns to its reset value
void RedModel::reset() {
  if (used) env.cover("red_reset_both");
  init();
}

// The group registers, taken sets and sequence state are reset by the network
// reset. Outstanding contributions end with SLVERR, unless their results had
// arrived, and those results may have landed.
void RedModel::net_reset() {
  const Config& cfg = env.cfg;
  bool          any = false;
  for (int tile = 0; tile < cfg.tiles(); ++tile) {
    for (int group = 0; group < kRedGroups; ++group) {
      RedTile& rt = tiles[tile][group];
      for (auto& entry : rt.outstanding) {
        make_maybe(entry.first);
        any = true;
      }
      if (!rt.outstanding.empty()) err_may[tile] |= 0xEu;
      RedTile fresh;
      fresh.outstanding = rt.outstanding;
      rt                = fresh;
    }
  }
  for (auto& entry : latest_) entry.second->uncertain = true;
  latest_.clear();
  if (any) env.cover("red_net_reset_outstanding");
}

// A tile reset alone keeps the engine and the tree. The tile's own
// contributions are cut: their B is lost with the port, a contribution still
// in the crossing was never counted, so its groups must be aborted. Their
// results may still be written into its SRAM.
void RedModel::tile_reset(int tile) {
  status[tile]     = 0;
  status_may[tile] = 0;
  refused_count[tile].fill(0);
  std::vector<TxnPtr> cut;
  for (const TxnPtr& txn : model.in_flight_)
    if (txn->src == tile && txn->red_group >= 0 && !txn->no_packet()) cut.push_back(txn);
  for (const TxnPtr& txn : cut) {
    uncertain(txn->red_group);
    make_maybe(txn);
    auto& queue = model.by_id_[std::make_tuple(txn->src, txn->write, txn->id)];
    queue.erase(std::remove(queue.begin(), queue.end(), txn), queue.end());
    auto& flight = model.in_flight_;
    flight.erase(std::remove(flight.begin(), flight.end(), txn), flight.end());
    for (uint64_t key : model.lock_keys(*txn)) {
      auto found = model.locks_.find(key);
      if (found == model.locks_.end()) continue;
      if (--found->second.writers <= 0 && !found->second.readers) model.locks_.erase(found);
    }
    for (auto& group : tiles[tile])
      group.outstanding.erase(
          std::remove_if(group.outstanding.begin(), group.outstanding.end(),
                         [&](const std::pair<TxnPtr, int>& entry) { return entry.first == txn; }),
          group.outstanding.end());
    env.cover("red_tile_reset_cut_contribution");
  }
}

// ----------------------------------------------------------------------------
// Windows: outside the network region, with the Y field set and the group in X
// ----------------------------------------------------------------------------

uint64_t RedModel::window_base(int group) const {
  const Config& cfg = env.cfg;
  return (cfg.outside_addr(0) | (uint64_t(1) << (cfg.local_addr_width + 4)) |
          (uint64_t(group) << cfg.local_addr_width)) &
         cfg.addr_mask();
}

uint64_t RedModel::window_mask() const { return mcast.window_mask(); }

bool RedModel::decode(Txn& txn) const {
  if (tiles.empty()) return false;
  const Config& cfg = env.cfg;
  for (int group = 0; group < kRedGroups; ++group) {
    const RedTile& rt = tiles[txn.src][group];
    if (!rt.enable || (txn.addr & rt.mask) != (rt.base & rt.mask)) continue;
    txn.mcast     = false;
    txn.red_group = group;
    txn.red_inst  = rt.inst;
    txn.red_read  = !txn.write;
    txn.local     = txn.addr & ((1ull << cfg.local_addr_width) - 1);
    txn.dests.assign(1, txn.src);
    txn.refused = kOkay;
    txn.decerr  = false;
    if (!cfg.map_valid()) {
      txn.decerr = true;
      txn.dests.clear();
    } else if (!txn.write || txn.burst == kFixed || !engine()) {
      // Reads return SLVERR, and a FIXED contribution is refused whole.
      // Without an engine a write is no contribution, and is answered as a
      // multicast write to an empty set.
      txn.refused = kSlverr;
      txn.dests.clear();
    }
    return true;
  }
  return false;
}

// Contributions are paced on B: at most V packets of a group outstanding,
// unless the burst can never be admitted or the test asks for no pacing
bool RedModel::can_issue(const Txn& txn) const {
  if (txn.no_packet() || txn.red_nopace) return true;
  const RedTile& rt = tiles[txn.src][txn.red_group];
  int            n  = int(txn.packets.size());
  return n > window() || int(rt.outstanding.size()) + n <= window();
}

// ----------------------------------------------------------------------------
// Admission
// ----------------------------------------------------------------------------

void RedModel::make_maybe(const TxnPtr& txn) {
  if (txn->red_maybe) return;
  txn->red_maybe = true;
  txn->bresp     = kOkay;
  txn->bresp_alt = kSlverr;
  const int data_bytes = env.cfg.data_bytes();
  for (size_t index = 0; index < txn->packets.size(); ++index) {
    Packet& packet = txn->packets[index];
    if (packet.range.empty()) {
      for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat) {
        int low, high;
        beat_lanes(txn->beat_addr[beat], txn->size, data_bytes, low, high);
        uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
        for (int lane = low; lane <= high; ++lane) packet.range.insert(bus + lane);
      }
    }
    for (uint64_t addr : packet.range) model.red_set_byte(txn->src, addr, 0, false);
    packet.optional  = true;
    packet.red_any   = true;
    if (!packet.red_expected && !packet.delivered) {
      packet.red_expected = true;
      model.red_expect(txn->src, txn, int(index));
    }
    packet.red_expected = true;
  }
  err_may[txn->src] |= 0x6u;
  status_may[txn->src] |= kRedAllBits;
}

void RedModel::uncertain(int group) {
  for (auto& entry : latest_)
    if (entry.first.first == group) entry.second->uncertain = true;
  for (size_t tile = 0; tile < tiles.size(); ++tile) {
    for (auto& entry : tiles[tile][group].outstanding) make_maybe(entry.first);
    status_may[tile] |= kRedAllBits;
    err_may[tile] |= 0x6u;
  }
}

void RedModel::admit(const TxnPtr& txn) {
  used        = true;
  RedTile& rt = tiles[txn->src][txn->red_group];
  int      n  = int(txn->packets.size());
  txn->bresp  = kOkay;
  env.cover("red_contribution");
  if (n > 1) env.cover("red_multi_packet_burst");
  if (txn->burst == kWrap) env.cover("red_wrap_burst");
  if (!txn->red_tag.empty()) {
    RedMeasure& measure = measures[txn->red_tag];
    if (!measure.bursts) measure.first_issue_ps = env.time_ps;
    measure.bursts++;
    measure.groups_mask |= 1 << txn->red_group;
  }

  RedInstPtr inst    = rt.inst;
  bool       certain = inst && !inst->uncertain && rt.gen == inst->gen &&
                 std::count(inst->members.begin(), inst->members.end(), txn->src);

  // Room is V less the outstanding contributions: those whose B has returned
  // have their results for sure, those of resolved sequences may have them
  int low_room  = window() - int(rt.outstanding.size());
  int high_room = low_room;
  for (const auto& entry : rt.outstanding) {
    const Packet& packet = entry.first->packets[entry.second];
    if (!packet.red_expected || entry.first->red_maybe) break;
    high_room++;
  }
  bool admitted = n <= low_room;
  if (!admitted && n <= high_room) {
    if (certain)
      env.note("NOTE   tile %d group %d: admission of a %d-packet burst depends on when results "
               "arrive, so the group's outcome is left open",
               txn->src, txn->red_group, n);
    uncertain(txn->red_group);
    certain = false;
  }
  if (!certain) {
    if (!inst || rt.gen != (inst ? inst->gen : rt.gen)) env.cover("red_input_of_other_tree");
    uncertain(txn->red_group);
    make_maybe(txn);
    for (int index = 0; index < n; ++index) rt.outstanding.emplace_back(txn, index);
    return;
  }
  if (!admitted) {
    txn->refused = kSlverr;
    txn->packets.clear();
    txn->dests.clear();
    txn->beat_resp.assign(txn->len + 1, kSlverr);
    txn->packet_end.assign(txn->len + 1, true);
    txn->bresp = kSlverr;
    return;
  }
  rt.seq += uint32_t(n);
  for (int index = 0; index < n; ++index) {
    rt.outstanding.emplace_back(txn, index);
    add_input(txn, index);
  }
}

// A refused burst (window full, FIXED) or a read of a window
void RedModel::refused(const Txn& txn) {
  used = true;
  if (txn.red_read) {
    mcast.refuse(txn);
    env.cover("red_read_slverr");
    return;
  }
  if (!engine()) {
    mcast.refuse(txn);
    env.cover("red_no_engine_slverr");
    return;
  }
  status[txn.src] |= kRedRefused;
  refused_count[txn.src][txn.red_group]++;
  err_may[txn.src] |= 0x6u;
  env.cover(txn.burst == kFixed ? "red_refused_fixed" : "red_refused_window");
}

void RedModel::add_input(const TxnPtr& txn, int index) {
  RedInstance& inst       = *txn->red_inst;
  Packet&      packet     = txn->packets[index];
  const int    data_bytes = env.cfg.data_bytes();
  uint64_t     seq        = inst.next_seq[txn->src]++;
  packet.red_seq          = int64_t(seq);

  RedInput input;
  input.txn   = txn;
  input.index = index;
  input.addr  = packet.addr;
  std::array<uint8_t, 256> image{}, strobes{};
  for (int beat = packet.first_beat; beat < packet.first_beat + packet.beats; ++beat) {
    int low, high;
    beat_lanes(txn->beat_addr[beat], txn->size, data_bytes, low, high);
    uint64_t bus = txn->beat_addr[beat] & ~uint64_t(data_bytes - 1);
    for (int lane = low; lane <= high; ++lane) {
      uint64_t addr = bus + lane;
      packet.range.insert(addr);
      if (!txn->strb[beat][lane]) continue;
      image[addr & 255]   = txn->data[beat][lane];
      strobes[addr & 255] = 1;
    }
  }
  input.bytes = int(packet.range.size());
  for (int lane = 0; lane < kRedLanes; ++lane) {
    int set = strobes[4 * lane] + strobes[4 * lane + 1] + strobes[4 * lane + 2] + strobes[4 * lane + 3];
    if (set == 4) {
      input.present |= 1ull << lane;
      input.value[lane] = uint32_t(image[4 * lane]) | uint32_t(image[4 * lane + 1]) << 8 |
                          uint32_t(image[4 * lane + 2]) << 16 | uint32_t(image[4 * lane + 3]) << 24;
    } else if (set) {
      input.partial = true;
    }
  }
  if (input.partial) {
    status[txn->src] |= kRedLane;
    env.cover("red_partial_lane");
  }
  if (input.present != ~0ull && !input.partial) env.cover("red_lanes_absent");

  RedSeq& entry = inst.seqs[seq];
  entry.inputs[txn->src] = input;
  if (entry.inputs.size() == inst.members.size()) resolve(inst, seq);
}

// ----------------------------------------------------------------------------
// Sequences
// ----------------------------------------------------------------------------

void RedModel::resolve(RedInstance& inst, uint64_t seq_number) {
  RedSeq& seq  = inst.seqs[seq_number];
  seq.resolved = true;
  const RedInput& first = seq.inputs.begin()->second;
  bool mismatch = false;
  for (const auto& entry : seq.inputs) {
    const RedInput& input = entry.second;
    if (input.partial) seq.status = kSlverr;
    if (input.addr != first.addr || input.bytes != first.bytes) mismatch = true;
  }
  if (mismatch) {
    seq.status = kSlverr;
    env.cover("red_mismatch");
    for (size_t tile = 0; tile < tiles.size(); ++tile) status_may[tile] |= kRedMismatch;
  }
  if (seq.status != kOkay) {
    env.cover("red_result_slverr");
    for (const auto& entry : seq.inputs) err_may[entry.first] |= 0x6u;
  }

  for (int lane = 0; lane < kRedLanes; ++lane) {
    std::vector<uint32_t> values;
    for (const auto& entry : seq.inputs)
      if (entry.second.present >> lane & 1) values.push_back(entry.second.value[lane]);
    if (values.empty()) continue;
    seq.present |= 1ull << lane;
    if (inst.op == 0) {
      uint32_t sum = 0;
      for (uint32_t value : values) sum += value;
      seq.sum[lane] = sum;
    } else {
      bool exact    = true;
      seq.sum[lane] = red_fp_sum(values, exact);
      seq.exact &= exact;
    }
  }
  if (seq.present != ~0ull && seq.status == kOkay) env.cover("red_result_partial_lanes");
  if (inst.op == 1) env.cover(seq.exact ? "red_fp_exact" : "red_fp_inexact");
  env.cover("red_sequence");

  for (const auto& entry : seq.inputs) expect_result(entry.second.txn, entry.second.index, seq, !seq.exact);
}

void RedModel::expect_result(const TxnPtr& txn, int index, const RedSeq& seq, bool loose) {
  Packet& packet = txn->packets[index];
  if (txn->red_maybe) return;
  packet.red_expected = true;
  packet.red_loose    = loose;
  packet.result.clear();
  if (seq.status == kOkay) {
    uint64_t block = packet.addr & ~uint64_t(255);
    for (int lane = 0; lane < kRedLanes; ++lane) {
      if (!(seq.present >> lane & 1)) continue;
      for (int byte = 0; byte < 4; ++byte) {
        uint64_t addr        = block + 4 * lane + byte;
        uint8_t  value       = uint8_t(seq.sum[lane] >> (8 * byte));
        packet.result[addr]  = value;
        model.red_set_byte(txn->src, addr, value, !loose);
      }
    }
  } else {
    // Written with no byte enabled, which the SRAM may not even see
    packet.optional = true;
  }
  txn->bresp = resp_worst(txn->bresp, seq.status);
  model.red_expect(txn->src, txn, index);
}

// One write burst at a member's target port against an owed result
bool RedModel::match(const TxnPtr& txn, int index, const TargBurst& burst) {
  Packet& packet = txn->packets[index];
  if (!burst.write || (burst.addr != packet.addr && !packet.range.count(burst.addr))) return false;
  const int data_bytes = env.cfg.data_bytes();
  std::map<uint64_t, uint8_t> written;
  std::vector<uint64_t> addrs = beat_addresses(burst.addr, burst.len, burst.size, burst.burst);
  for (int beat = 0; beat <= burst.len && beat < int(burst.strb.size()); ++beat) {
    uint64_t bus = addrs[beat] & ~uint64_t(data_bytes - 1);
    for (int lane = 0; lane < data_bytes; ++lane)
      if (burst.strb[beat][lane]) written[bus + lane] = burst.data[beat][lane];
  }
  auto complain = [&](const char* what) {
    env.note("NOTE   tile %d result of group %d sequence %lld at 0x%llx: %s", txn->src,
             txn->red_group, (long long)packet.red_seq, (unsigned long long)packet.addr, what);
    return false;
  };
  if (packet.red_any) {
    for (const auto& byte : written)
      if (!packet.range.count(byte.first)) return complain("writes outside its contribution's bytes");
    env.cover("red_result_open_landed");
    return true;
  }
  if (packet.result.empty()) {
    if (!written.empty()) return complain("an SLVERR result wrote enabled bytes");
    env.cover("red_result_slverr_written");
    return true;
  }
  if (written.size() != packet.result.size())
    return complain("enables other lanes than those present in the result");
  for (const auto& byte : written)
    if (!packet.result.count(byte.first)) return complain("enables other lanes than those present");
  if (packet.red_loose) {
    RedSeq& seq = txn->red_inst->seqs[uint64_t(packet.red_seq)];
    if (!seq.have_reference) {
      seq.have_reference = true;
      seq.reference      = written;
      return true;
    }
    if (seq.reference != written) return complain("FP sum differs from another member's copy");
    env.cover("red_fp_copies_identical");
    return true;
  }
  for (const auto& byte : written) {
    if (packet.result.at(byte.first) == byte.second) continue;
    char text[160];
    snprintf(text, sizeof text, "byte 0x%llx is 0x%02x, the sum gives 0x%02x",
             (unsigned long long)byte.first, byte.second, packet.result.at(byte.first));
    return complain(text);
  }
  env.cover("red_result_written");
  return true;
}

// B of a contribution, before the status compare
void RedModel::b_seen(const TxnPtr& txn, int resp) {
  txn->red_b = resp;
  if (!txn->red_tag.empty() && !txn->no_packet()) {
    RedMeasure& measure = measures[txn->red_tag];
    measure.last_b_ps   = std::max(measure.last_b_ps, env.time_ps);
    measure.last_w_ps   = std::max(measure.last_w_ps, txn->accept_ps);
    // A block is one sequence of one group, to which every member gives a packet
    if (txn->red_inst && !txn->red_inst->members.empty())
      measure.blocks += double(txn->packets.size()) / double(txn->red_inst->members.size());
  }
}

void RedModel::complete(const TxnPtr& txn) {
  RedTile& rt = tiles[txn->src][txn->red_group];
  rt.outstanding.erase(
      std::remove_if(rt.outstanding.begin(), rt.outstanding.end(),
                     [&](const std::pair<TxnPtr, int>& entry) { return entry.first == txn; }),
      rt.outstanding.end());
  if (txn->red_maybe) {
    env.cover(txn->red_b == kSlverr ? "red_open_b_slverr" : "red_open_b");
    return;
  }
  rt.results += uint32_t(txn->packets.size());
  for (const Packet& packet : txn->packets) {
    if (!packet.red_expected) {
      std::string missing;
      const RedInstance& inst = *txn->red_inst;
      auto found = inst.seqs.find(uint64_t(packet.red_seq));
      for (int member : inst.members)
        if (found == inst.seqs.end() || !found->second.inputs.count(member))
          missing += " " + std::to_string(member);
      env.error("tile %d contribution id %u addr 0x%llx group %d: B returned before sequence %lld "
                "could be summed (no input yet from tiles%s)",
                txn->src, txn->id, (unsigned long long)txn->addr, txn->red_group,
                (long long)packet.red_seq, missing.c_str());
    } else if (!packet.optional && !packet.delivered) {
      env.error("tile %d contribution id %u addr 0x%llx group %d: B returned before the result of "
                "sequence %lld was written at local 0x%llx",
                txn->src, txn->id, (unsigned long long)txn->addr, txn->red_group,
                (long long)packet.red_seq, (unsigned long long)packet.addr);
    }
  }
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

void RedModel::program(int tile, int group, int entry, int root, int op, bool prio) {
  RedTile& rt = tiles[tile][group];
  if (!rt.outstanding.empty())
    env.error("tile %d group %d enabled again with %zu contributions outstanding", tile, group,
              rt.outstanding.size());
  rt.enable   = true;
  rt.op       = op;
  rt.prio     = prio;
  rt.mc_index = entry;
  rt.root     = root;
  rt.base     = window_base(group);
  rt.mask     = window_mask();
  rt.set      = mcast.set_of(mcast.tables[tile][entry]);
  rt.seq      = 0;
  rt.results  = 0;
  rt.outstanding.clear();
  auto key = std::make_pair(group, root);
  if (tile == root) {
    auto inst     = std::make_shared<RedInstance>();
    inst->group   = group;
    inst->root    = root;
    inst->op      = op;
    inst->gen     = rt.gen;
    inst->serial  = ++serial_;
    inst->members = rt.set;
    if (!std::count(rt.set.begin(), rt.set.end(), root))
      env.error("group %d: root tile %d is not a member of its set", group, root);
    latest_[key] = inst;
  }
  auto found = latest_.find(key);
  rt.inst    = found == latest_.end() ? nullptr : found->second;
  if (rt.inst && (rt.set != rt.inst->members || rt.op != rt.inst->op)) rt.inst = nullptr;
  used = true;
}

void RedModel::disable(int tile, int group) {
  RedTile& rt = tiles[tile][group];
  if (rt.enable) rt.gen = (rt.gen + 1) & 3;
  uncertain(group);
  rt.enable  = false;
  rt.seq     = 0;
  rt.results = 0;
  rt.inst    = nullptr;
}

uint32_t RedModel::ctrl_value(int tile, int group) const {
  const RedTile& rt = tiles[tile][group];
  return uint32_t(rt.enable) | uint32_t(rt.op) << 1 | uint32_t(rt.prio) << 2 |
         uint32_t(rt.mc_index) << 4 | uint32_t(rt.gen) << 8 |
         (rt.enable && engine() ? kRedCtrlActive : 0);
}

bool RedModel::count_known(int tile, int group) const {
  const RedTile& rt = tiles[tile][group];
  return rt.enable && rt.inst && !rt.inst->uncertain && rt.outstanding.empty();
}

uint32_t RedModel::count_value(int tile, int group) const {
  const RedTile& rt = tiles[tile][group];
  return (rt.seq & 0xFFu) | (rt.results & 0xFFu) << 8 | (refused_count[tile][group] & 0xFFFFu) << 16;
}

// Role by the tree rules of section 14.4, from the tile's own set and root
uint32_t RedModel::role_value(int tile, int group) const {
  const Config&  cfg = env.cfg;
  const RedTile& rt  = tiles[tile][group];
  if (!rt.enable || rt.root < 0) return 0;
  int  ex = cfg.map_x.count, ey = cfg.map_y.count;
  bool line_x = cfg.map_x.line, line_y = cfg.map_y.line;
  int  rx = cfg.logical_x(rt.root), ry = cfg.logical_y(rt.root);
  auto mod = [](int value, int size) { return ((value % size) + size) % size; };
  // Side of a column: 0 trunk, 1 east, 2 west, with its distance from the trunk
  auto side = [&](int c, int& dist) {
    if (c == rx) return dist = 0, 0;
    if (line_x) return dist = std::abs(c - rx), c > rx ? 1 : 2;
    int off = mod(c - rx, ex);
    if (off >= 1 && off <= ex / 2) return dist = off, 1;
    return dist = ex - off, 2;
  };
  // Half of a row: 0 is A (north), 1 is B (south), with its distance from the root row
  auto half = [&](int r, int& dist) {
    if (line_y) return r >= ry ? (dist = r - ry, 0) : (dist = ry - r, 1);
    int off = mod(r - ry, ey);
    if (off < (ey + 1) / 2) return dist = off, 0;
    return dist = ey - off, 1;
  };
  struct Spot {
    int x, y, side, dx, half, dy;
  };
  std::vector<Spot> members;
  for (int member : rt.set) {
    Spot spot{cfg.logical_x(member), cfg.logical_y(member), 0, 0, 0, 0};
    spot.side = side(spot.x, spot.dx);
    spot.half = half(spot.y, spot.dy);
    members.push_back(spot);
  }
  int  x = cfg.logical_x(tile), y = cfg.logical_y(tile);
  bool member = std::count(rt.set.begin(), rt.set.end(), tile) > 0;
  bool root   = tile == rt.root;
  int  dx, dy;
  int  my_side = side(x, dx);
  int  my_half = half(y, dy);
  auto any = [&](auto test) {
    for (const Spot& spot : members)
      if (test(spot)) return true;
    return false;
  };
  bool node   = false;
  int  parent = 0, inputs = member ? 1 : 0;
  auto row_sides = [&]() {
    inputs += any([&](const Spot& s) { return s.y == y && s.side == 1; });
    inputs += any([&](const Spot& s) { return s.y == y && s.side == 2; });
  };
  if (root) {
    node = true;
    inputs += any([&](const Spot& s) { return s.half == 0 && s.dy >= 1; });
    inputs += any([&](const Spot& s) { return s.half == 1 && s.dy >= 1; });
    row_sides();
  } else if (my_side == 0) {
    node   = any([&](const Spot& s) { return s.half == my_half && s.dy >= dy; });
    parent = my_half == 0 ? 4 : 3;
    inputs += any([&](const Spot& s) { return s.half == my_half && s.dy > dy; });
    row_sides();
  } else {
    node   = any([&](const Spot& s) { return s.y == y && s.side == my_side && s.dx >= dx; });
    parent = my_side == 1 ? 2 : 1;
    inputs += any([&](const Spot& s) { return s.y == y && s.side == my_side && s.dx > dx; });
  }
  if (!node) return 0;
  return 1u | uint32_t(member) << 1 | uint32_t(root) << 2 | uint32_t(parent) << 4 |
         uint32_t(inputs) << 8;
}

// ----------------------------------------------------------------------------
// Figures for make perf
// ----------------------------------------------------------------------------

void RedModel::report() {
  if (measures.empty()) return;
  const Config& cfg    = env.cfg;
  double        period = double(env.noc_period_ps);
  env.note("");
  env.note("make perf : in-network reduction, %dx%d, tile_sync %d, red_slots %d (figure only)",
           cfg.num_x, cfg.num_y, int(cfg.tile_sync), slots);
  env.note("  %-12s %-7s %-8s %-8s %-13s %-17s %s", "run", "groups", "bursts", "blocks",
           "cycles", "blocks per kc", "last W->last B");
  for (const auto& entry : measures) {
    const RedMeasure& measure = entry.second;
    int    groups = __builtin_popcount(unsigned(measure.groups_mask));
    double blocks = measure.blocks;
    double cycles = double(measure.last_b_ps - measure.first_issue_ps) / period;
    double tail   = double(measure.last_b_ps - measure.last_w_ps) / period;
    env.note("  %-12s %-7d %-8llu %-8.1f %-13.1f %-17.2f %.1f", entry.first.c_str(), groups,
             (unsigned long long)measure.bursts, blocks, cycles,
             cycles > 0 ? 1000.0 * blocks / cycles : 0.0, tail);
  }
}

}  // namespace tb
