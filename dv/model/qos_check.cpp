// ============================================================================
// qos_check.cpp : injection regulators and priority at the top level
// ============================================================================

#include <algorithm>

#include "Vtb_noc__Dpi.h"
#include "reg_map.h"
#include "tb_checks.h"
#include "test_case.h"

namespace tb {

namespace {

const char* const kNetName[2] = {"request", "response"};

// ----------------------------------------------------------------------------
// Programmed settings and one bucket per tile and network
// ----------------------------------------------------------------------------

struct Setting {
  bool enable = false;
  int  rate   = 256;
  int  depth  = 32;
};

struct Bucket {
  int64_t  count    = 0;
  int64_t  lowest   = 0;
  uint64_t last     = 0;
  uint64_t flits    = 0;
  uint64_t final    = 0;
  bool     reported = false;
};

struct State {
  Setting             setting[2];
  Setting             watched[2];
  int                 thresh      = 8;
  bool                armed       = false;
  bool                priority    = false;
  uint64_t            start       = 0;
  std::vector<Bucket> buckets[2];
  bool                count_error = false;
} state;

int64_t full_count(const Setting& setting) {
  return 256 * int64_t(std::max(setting.depth, env.cfg.max_pkt()));
}

int64_t floor_count() { return -256 * int64_t(env.cfg.max_pkt()); }

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------

void program(const Command& command) {
  const auto& words = command.words;
  if (words.size() != 8) {
    env.error("line %d: qos_program takes REQ_EN RSP_EN THRESH REQ_RATE REQ_DEPTH RSP_RATE "
              "RSP_DEPTH",
              command.line);
    return;
  }
  auto value = [&](int index) { return int(std::stoull(words[index], nullptr, 0)); };
  state.setting[0] = Setting{value(1) != 0, value(4), value(5)};
  state.setting[1] = Setting{value(2) != 0, value(6), value(7)};
  state.thresh     = value(3);

  uint32_t ctrl = (state.setting[0].enable ? REG_QOS_CTRL_REQ_EN : 0) |
                  (state.setting[1].enable ? REG_QOS_CTRL_RSP_EN : 0) | uint32_t(state.thresh) << 8;
  uint32_t req  = uint32_t(state.setting[0].rate) | uint32_t(state.setting[0].depth) << 16;
  uint32_t rsp  = uint32_t(state.setting[1].rate) | uint32_t(state.setting[1].depth) << 16;
  for (auto& apb : bench.apbs) {
    for (auto [addr, data, name] : {std::make_tuple(REG_QOS_REQ, req, "QOS_REQ"),
                                    std::make_tuple(REG_QOS_RSP, rsp, "QOS_RSP"),
                                    std::make_tuple(REG_QOS_CTRL, ctrl, "QOS_CTRL")}) {
      ApbOp op;
      op.kind = ApbOp::kWrite;
      op.addr = addr;
      op.data = data;
      op.name = name;
      apb->ops.push_back(op);
      op.kind = ApbOp::kRead;
      apb->ops.push_back(op);
    }
  }
}

void report_buckets();

// A new window reports the one before it
void arm() {
  if (state.armed) report_buckets();
  state.armed = true;
  state.start = env.noc_cycle;
  for (int net = 0; net < 2; ++net) {
    state.watched[net] = state.setting[net];
    Bucket fresh;
    fresh.count  = full_count(state.setting[net]);
    fresh.lowest = fresh.count;
    fresh.last   = env.noc_cycle;
    state.buckets[net].assign(env.cfg.tiles(), fresh);
  }
}

// Sources of even x + y send high priority, the others low, to the pattern's tiles
void priority_traffic(TestCase& test, const Command& command) {
  const auto& words = command.words;
  if (words.size() != 3) {
    env.error("line %d: qos_priority takes COUNT uniform|hotspot", command.line);
    return;
  }
  const Config& cfg   = env.cfg;
  uint64_t      count = std::stoull(words[1], nullptr, 0);
  int           hot   = cfg.tile_at(cfg.num_x / 2, cfg.num_y / 2);
  int           len   = 256 / cfg.data_bytes() - 1;
  uint64_t      local = (1ull << cfg.local_addr_width) - 1;
  state.priority      = true;

  for (int src = 0; src < cfg.tiles(); ++src) {
    bool high = (cfg.tile_x(src) + cfg.tile_y(src)) % 2 == 0;
    for (uint64_t index = 0; index < count; ++index) {
      int dst = words[2] == "hotspot" ? hot : int(env.rand_below(uint64_t(cfg.tiles())));
      if (dst == src && words[2] == "hotspot") continue;
      // Each source keeps to blocks of its own, so no request waits on another's block
      uint64_t block = ((uint64_t(src) << 12) + (index % 16) * 256) & local;
      uint64_t addr  = cfg.net_addr(cfg.tile_x(dst), cfg.tile_y(dst), block);
      bool     write = index % 2 == 0;
      uint32_t id    = uint32_t(index % 4) & ((1u << cfg.axi_id_width) - 1);
      TxnPtr   txn   = test.make_txn(src, write, addr, len, cfg.max_size(), kIncr, id, "full", 0,
                                     high ? 15 : 0, 0, 0);
      txn->measure   = true;
      test.push(src, txn);
    }
  }
}

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------

void report_buckets() {
  const Config& cfg = env.cfg;
  env.note("");
  env.note("QoS    injection per tile since cycle %llu (flits, network cycles)",
           (unsigned long long)state.start);
  env.note("  %-9s %-7s %-5s %-6s %-10s %-10s %-10s %-12s %s", "network", "enable", "rate",
           "depth", "min flits", "max flits", "min rate", "lowest/256", "result");
  for (int net = 0; net < 2; ++net) {
    const Setting& setting = state.watched[net];
    uint64_t       min_flits = ~0ull, max_flits = 0;
    double         min_rate = 1e9;
    int64_t        lowest   = INT64_MAX;
    int            exceeded = 0;
    int            active   = 0;
    bool           slow     = false;
    for (int tile = 0; tile < cfg.tiles(); ++tile) {
      const Bucket& bucket = state.buckets[net][tile];
      min_flits            = std::min(min_flits, bucket.flits);
      max_flits            = std::max(max_flits, bucket.flits);
      lowest               = std::min(lowest, bucket.lowest);
      if (bucket.lowest < floor_count()) exceeded++;
      if (bucket.flits < 4 * uint64_t(cfg.max_pkt())) continue;
      active++;
      double window = double(bucket.final - state.start);
      double rate   = double(bucket.flits) / window;
      min_rate      = std::min(min_rate, rate);
      // A saturated source must reach at least half of its programmed rate
      if (setting.enable && rate < 0.5 * setting.rate / 256.0) slow = true;
    }
    const char* result = "-";
    if (setting.enable) {
      result = exceeded ? "OVER BOUND" : slow ? "BELOW RATE" : "within";
      if (slow)
        env.error("%s regulator: a saturated source injected %.3f flits per cycle, below half of "
                  "the programmed %.3f",
                  kNetName[net], min_rate, setting.rate / 256.0);
    } else if (setting.rate < 256) {
      // A disabled regulator must let every busy source past its programmed bound
      result = active && exceeded == active ? "not limited" : "LIMITED";
      if (!active || exceeded != active)
        env.error("%s regulator disabled, yet %d of %d busy sources stayed within the programmed "
                  "bound",
                  kNetName[net], active - exceeded, active);
    }
    env.note("  %-9s %-7d %-5d %-6d %-10llu %-10llu %-10.3f %-12lld %s", kNetName[net],
             int(setting.enable), setting.rate, setting.depth, (unsigned long long)min_flits,
             (unsigned long long)max_flits, active ? min_rate : 0.0, (long long)(lowest / 256),
             result);
  }
}

void report_priority() {
  double   sum[2]   = {0, 0};
  uint64_t count[2] = {0, 0};
  for (const auto& manager : bench.managers) {
    for (const TxnPtr& txn : manager->measured) {
      if (!txn->target_seen) continue;
      int    high   = txn->qos >= state.thresh ? 1 : 0;
      double cycles = double(txn->target_ps - txn->accept_ps) / double(env.noc_period_ps);
      sum[high] += cycles;
      count[high]++;
    }
  }
  if (!count[0] && !count[1]) return;
  env.note("");
  env.note("QoS    request latency under load, handshake to target valid (network cycles)");
  env.note("  %-6s %-8s %s", "class", "packets", "mean");
  double mean[2];
  for (int high = 1; high >= 0; --high) {
    mean[high] = count[high] ? sum[high] / double(count[high]) : 0;
    env.note("  %-6s %-8llu %.1f", high ? "high" : "low", (unsigned long long)count[high],
             mean[high]);
  }
  if (!count[0] || !count[1])
    env.error("priority run measured %llu high and %llu low transactions, needs both",
              (unsigned long long)count[1], (unsigned long long)count[0]);
  else if (mean[1] >= mean[0])
    env.error("high-priority mean latency %.1f is not below the low-priority mean %.1f", mean[1],
              mean[0]);
}

}  // namespace

bool qos_verb(const std::string& verb) {
  return verb == "qos_program" || verb == "qos_watch" || verb == "qos_priority";
}

void qos_run(TestCase& test, const Command& command) {
  const auto& verb = command.words[0];
  if (verb == "qos_program") program(command);
  if (verb == "qos_watch") arm();
  if (verb == "qos_priority") priority_traffic(test, command);
}

void qos_final() {
  if (state.armed) report_buckets();
  if (state.priority) report_priority();
}

}  // namespace tb

// ----------------------------------------------------------------------------
// Flits entering the local input of a router, from tb_inj_count
// ----------------------------------------------------------------------------

void tb_inj_flits(int tile, int net, int flits) {
  using namespace tb;
  if (flits != 1 && !state.count_error) {
    state.count_error = true;
    env.error("tile %d %s injection: %d flits counted in one cycle", tile, kNetName[net], flits);
  }
  if (!state.armed) return;

  const Setting& setting = state.watched[net];
  Bucket&        bucket  = state.buckets[net][tile];
  uint64_t       now     = env.noc_cycle;
  int64_t        full    = full_count(setting);
  int64_t        idle    = int64_t(now - bucket.last - 1);
  if (now > bucket.last) {
    bucket.count = std::min(bucket.count + int64_t(setting.rate) * idle, full);
    bucket.count = std::min(bucket.count + setting.rate - 256 * int64_t(flits), full);
  } else {
    bucket.count -= 256 * int64_t(flits);
  }
  bucket.last   = now;
  bucket.lowest = std::min(bucket.lowest, bucket.count);
  bucket.flits += uint64_t(flits);
  bucket.final  = now;
  if (setting.enable && bucket.count < floor_count() && !bucket.reported) {
    bucket.reported = true;
    env.error("tile %d %s regulator: the flits of a window ending here exceed depth %d + rate %d "
              "x cycles / 256 + one packet of %d (bucket %.1f tokens)",
              tile, kNetName[net], std::max(setting.depth, env.cfg.max_pkt()), setting.rate,
              env.cfg.max_pkt(), double(bucket.count) / 256.0);
  }
}
