// ============================================================================
// tb_main.cpp : clocks, resets, DPI calls and test sequencing
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstring>
#include <memory>

#include "Vtb_noc.h"
#include "Vtb_noc__Dpi.h"
#include "mcast_model.h"
#include "red_model.h"
#include "reset_plan.h"
#include "stall_count.h"
#include "tb_checks.h"
#include "test_case.h"
#include "verilated.h"

using namespace tb;

namespace {

TestCase test;

// ----------------------------------------------------------------------------
// Port opening after a reset
// ----------------------------------------------------------------------------

// A reset ends at the second rising edge of its own clock after its input
// rises, and PREADY rises at the next tile edge, so the driver, which samples
// before each edge, sees it at the fourth. The initiator port opens in the
// first cycle after the later reset ends (tile_sync) or within 6 network and
// 3 tile cycles, and is allowed the same two edges more.
//
// The epoch of the initiator guard has two bits, so a tile reset can reuse
// the epoch of requests sent four resets earlier. While responses of that
// epoch are still owed the port stays closed, and each of them leaves the
// response router with the tile's current epoch. Such an opening is timed
// from the last of them instead of from the reset.
struct Opening {
  uint64_t release_ps = 0;
  uint64_t owed_ps    = 0;
  bool     ports      = false;
  bool     registers  = false;
  bool     closed     = false;
  int      port_steps = 0;
  int      reg_steps  = 0;
  int      epoch      = 0;
};

std::vector<Opening> openings;
uint64_t             longest_port_ps = 0;
uint64_t             longest_pready_ps = 0;

// A port with transactions still open may hold a request for a free slot or
// the hazard rule, so its opening is timed only when it has none.
void note_release(int tile) {
  Opening& open  = openings[tile];
  open.release_ps = env.time_ps;
  open.ports      = bench.managers[tile]->outstanding() == 0;
  open.registers  = true;
  open.port_steps = 0;
  open.reg_steps  = 0;
}

uint64_t port_bound_ps() {
  const uint64_t noc = env.noc_period_ps;
  return env.cfg.tile_sync ? 4 * noc : 8 * noc + 7 * env.tile_period_ps;
}

// The guard advances its epoch when the tile enters reset and starts again
// from zero in a network reset
void note_tile_reset(int tile) {
  Opening& open = openings[tile];
  open.epoch    = (open.epoch + 1) % 4;
  open.closed   = true;
  open.owed_ps  = 0;
}

void note_net_reset() {
  for (Opening& open : openings) {
    open.epoch   = 0;
    open.closed  = false;
    open.owed_ps = 0;
  }
}

// ----------------------------------------------------------------------------
// Packing of wide DPI vectors
// ----------------------------------------------------------------------------

const int kBusWords = 16;
const int kWarmStep = 500;

Bytes bytes_of(const svBitVecVal* words, int count) {
  Bytes out(count);
  for (int lane = 0; lane < count; ++lane) out[lane] = uint8_t(words[lane / 4] >> (8 * (lane % 4)));
  return out;
}

Bytes bits_of(const svBitVecVal* words, int count) {
  Bytes out(count);
  for (int lane = 0; lane < count; ++lane) out[lane] = (words[lane / 32] >> (lane % 32)) & 1;
  return out;
}

void put_bytes(const Bytes& bytes, svBitVecVal* words) {
  for (int word = 0; word < kBusWords; ++word) words[word] = 0;
  for (size_t lane = 0; lane < bytes.size(); ++lane)
    words[lane / 4] |= svBitVecVal(bytes[lane]) << (8 * (lane % 4));
}

void put_bits(const Bytes& bits, svBitVecVal* words) {
  words[0] = 0;
  words[1] = 0;
  for (size_t lane = 0; lane < bits.size(); ++lane)
    if (bits[lane]) words[lane / 32] |= 1u << (lane % 32);
}

}  // namespace

// ----------------------------------------------------------------------------
// DPI entry points
// ----------------------------------------------------------------------------

void tb_init(int num_x, int num_y, int flit_width, int vc_adaptive, int vc_escape, int vc_mcast,
             int buf_packets, int link_stages, int axi_data_width, int axi_id_width,
             int axi_addr_width, int local_addr_width, int targ_outstanding, long long net_base,
             int tile_sync, int red_slots) {
  Config& cfg          = env.cfg;
  cfg.num_x            = num_x;
  cfg.num_y            = num_y;
  cfg.flit_width       = flit_width;
  cfg.vc_adaptive      = vc_adaptive;
  cfg.vc_escape        = vc_escape;
  cfg.vc_mcast         = vc_mcast;
  cfg.buf_packets      = buf_packets;
  cfg.link_stages      = link_stages;
  cfg.axi_data_width   = axi_data_width;
  cfg.axi_id_width     = axi_id_width;
  cfg.axi_addr_width   = axi_addr_width;
  cfg.local_addr_width = local_addr_width;
  cfg.targ_outstanding = targ_outstanding;
  cfg.net_base         = uint64_t(net_base);
  cfg.tile_sync        = tile_sync != 0;
  cfg.red_slots        = red_slots;
  if (red_slots) red.slots = red_slots;
  cfg.set_map(0, 0);
  env.configured       = true;
}

void tb_check_fail(const char* message) { env.error("%s", message); }

void tb_rsp_epoch(int tile, int epoch) {
  Opening& open = openings[tile];
  if (open.closed && epoch == open.epoch) open.owed_ps = env.time_ps;
}

namespace {

void ini_step(int tile, svBit rst_n, svBit aw_ready, svBit w_ready, svBit ar_ready,
              svBit b_valid, int b_id, int b_resp, svBit r_valid, int r_id, int r_resp,
              svBit r_last, const svBitVecVal* r_data, svBit* aw_valid, int* aw_id,
              long long* aw_addr, int* aw_ctl, svBit* w_valid, svBitVecVal* w_data,
              svBitVecVal* w_strb, svBit* w_last, svBit* b_ready, svBit* ar_valid, int* ar_id,
              long long* ar_addr, int* ar_ctl, svBit* r_ready) {
  IniIn in;
  in.aw_ready = aw_ready;
  in.w_ready  = w_ready;
  in.ar_ready = ar_ready;
  in.b_valid  = b_valid;
  in.b_id     = uint32_t(b_id);
  in.b_resp   = b_resp;
  in.r_valid  = r_valid;
  in.r_id     = uint32_t(r_id);
  in.r_resp   = r_resp;
  in.r_last   = r_last;
  if (r_valid) in.r_data = bytes_of(r_data, env.cfg.data_bytes());

  AxiManager& manager = *bench.managers[tile];
  Opening&    open    = openings[tile];
  if (open.ports && rst_n && !reset_plan.noc_low()) {
    bool waiting = manager.out.aw.valid || manager.out.ar.valid;
    if (++open.port_steps >= 2 && waiting && (aw_ready || ar_ready)) {
      uint64_t delay = env.time_ps - std::max(open.release_ps, open.owed_ps);
      longest_port_ps = std::max(longest_port_ps, delay);
      env.cover("port_opening_measured");
      if (open.owed_ps > open.release_ps) env.cover("port_opening_after_owed_responses");
      if (test.open_time && delay > port_bound_ps())
        env.error("tile %d initiator port opened %llu ps after the later reset input rose, "
                  "above the bound of %llu ps",
                  tile, (unsigned long long)delay, (unsigned long long)port_bound_ps());
      open.ports  = false;
      open.closed = false;
    } else if (open.port_steps >= 2 && !waiting) {
      open.ports  = false;
      open.closed = false;
    }
  }
  manager.step(rst_n, in);
  const IniOut& out = manager.out;

  *aw_valid = out.aw.valid;
  *aw_id    = int(out.aw.id);
  *aw_addr  = (long long)out.aw.addr;
  *aw_ctl   = int(out.aw.ctl);
  *ar_valid = out.ar.valid;
  *ar_id    = int(out.ar.id);
  *ar_addr  = (long long)out.ar.addr;
  *ar_ctl   = int(out.ar.ctl);
  *w_valid  = out.w_valid;
  *w_last   = out.w_last;
  put_bytes(out.w_data, w_data);
  put_bits(out.w_strb, w_strb);
  *b_ready = out.b_ready;
  *r_ready = out.r_ready;
}

void targ_step(int tile, svBit rst_n, svBit aw_valid, int aw_id, long long aw_addr, int aw_ctl,
               svBit w_valid, const svBitVecVal* w_data, const svBitVecVal* w_strb,
               svBit w_last, svBit b_ready, svBit ar_valid, int ar_id, long long ar_addr,
               int ar_ctl, svBit r_ready, svBit* aw_ready, svBit* w_ready, svBit* ar_ready,
               svBit* b_valid, int* b_id, int* b_resp, svBit* r_valid, int* r_id, int* r_resp,
               svBit* r_last, svBitVecVal* r_data) {
  TargIn in;
  in.aw_valid = aw_valid;
  in.aw_id    = uint32_t(aw_id);
  in.aw_addr  = uint64_t(aw_addr);
  in.aw_ctl   = uint32_t(aw_ctl);
  in.w_valid  = w_valid;
  in.w_last   = w_last;
  if (w_valid) {
    in.w_data = bytes_of(w_data, env.cfg.data_bytes());
    in.w_strb = bits_of(w_strb, env.cfg.data_bytes());
  }
  in.b_ready  = b_ready;
  in.ar_valid = ar_valid;
  in.ar_id    = uint32_t(ar_id);
  in.ar_addr  = uint64_t(ar_addr);
  in.ar_ctl   = uint32_t(ar_ctl);
  in.r_ready  = r_ready;

  AxiSram& sram = *bench.srams[tile];
  sram.step(rst_n, in);
  const TargOut& out = sram.out;

  *aw_ready = out.aw_ready;
  *w_ready  = out.w_ready;
  *ar_ready = out.ar_ready;
  *b_valid  = out.b_valid;
  *b_id     = int(out.b_id);
  *b_resp   = out.b_resp;
  *r_valid  = out.r_valid;
  *r_id     = int(out.r_id);
  *r_resp   = out.r_resp;
  *r_last   = out.r_last;
  put_bytes(out.r_data, r_data);
}

void apb_step(int tile, svBit rst_n, svBit pready, int prdata, svBit pslverr, svBit irq,
              svBit* psel, svBit* penable, svBit* pwrite, int* paddr, int* pwdata, int* pstrb,
              int* pprot) {
  ApbDriver& apb  = *bench.apbs[tile];
  Opening&   open = openings[tile];
  if (open.registers && rst_n) {
    ++open.reg_steps;
    if (open.reg_steps == 2 && !apb.psel) {
      open.registers = false;
    } else if (apb.psel && apb.penable && pready) {
      uint64_t delay = env.time_ps - open.release_ps;
      uint64_t bound = 4 * env.tile_period_ps;
      longest_pready_ps = std::max(longest_pready_ps, delay);
      env.cover("pready_opening_measured");
      if (test.open_time && delay > bound)
        env.error("tile %d PREADY rose %llu ps after the tile reset input rose, above the bound "
                  "of %llu ps",
                  tile, (unsigned long long)delay, (unsigned long long)bound);
      open.registers = false;
    }
  }
  apb.step(rst_n, pready, uint32_t(prdata), pslverr, irq);
  *psel    = apb.psel;
  *penable = apb.penable;
  *pwrite  = apb.pwrite;
  *paddr   = int(apb.paddr);
  *pwdata  = int(apb.pwdata);
  *pstrb   = int(apb.pstrb);
  *pprot   = int(apb.pprot);
}

}  // namespace

void tb_tile_step(int tile, svBit rst_n, svBit aw_ready, svBit w_ready, svBit ar_ready,
                  svBit b_valid, int b_id, int b_resp, svBit r_valid, int r_id, int r_resp,
                  svBit r_last, const svBitVecVal* r_data, svBit t_aw_valid, int t_aw_id,
                  long long t_aw_addr, int t_aw_ctl, svBit t_w_valid, const svBitVecVal* t_w_data,
                  const svBitVecVal* t_w_strb, svBit t_w_last, svBit t_b_ready, svBit t_ar_valid,
                  int t_ar_id, long long t_ar_addr, int t_ar_ctl, svBit t_r_ready, svBit pready,
                  int prdata, svBit pslverr, svBit irq, svBit* aw_valid, int* aw_id,
                  long long* aw_addr, int* aw_ctl, svBit* w_valid, svBitVecVal* w_data,
                  svBitVecVal* w_strb, svBit* w_last, svBit* b_ready, svBit* ar_valid, int* ar_id,
                  long long* ar_addr, int* ar_ctl, svBit* r_ready, svBit* t_aw_ready,
                  svBit* t_w_ready, svBit* t_ar_ready, svBit* t_b_valid, int* t_b_id,
                  int* t_b_resp, svBit* t_r_valid, int* t_r_id, int* t_r_resp, svBit* t_r_last,
                  svBitVecVal* t_r_data, svBit* psel, svBit* penable, svBit* pwrite, int* paddr,
                  int* pwdata, int* pstrb, int* pprot) {
  ini_step(tile, rst_n, aw_ready, w_ready, ar_ready, b_valid, b_id, b_resp, r_valid, r_id, r_resp,
           r_last, r_data, aw_valid, aw_id, aw_addr, aw_ctl, w_valid, w_data, w_strb, w_last,
           b_ready, ar_valid, ar_id, ar_addr, ar_ctl, r_ready);
  targ_step(tile, rst_n, t_aw_valid, t_aw_id, t_aw_addr, t_aw_ctl, t_w_valid, t_w_data, t_w_strb,
            t_w_last, t_b_ready, t_ar_valid, t_ar_id, t_ar_addr, t_ar_ctl, t_r_ready, t_aw_ready,
            t_w_ready, t_ar_ready, t_b_valid, t_b_id, t_b_resp, t_r_valid, t_r_id, t_r_resp,
            t_r_last, t_r_data);
  apb_step(tile, rst_n, pready, prdata, pslverr, irq, psel, penable, pwrite, paddr, pwdata, pstrb,
           pprot);
}

// ----------------------------------------------------------------------------
// Register checks at the start of a phase and at the end of the test
// ----------------------------------------------------------------------------

namespace {

// A disabled tile answers every access at once with PSLVERR and holds irq_o
// low. The testbench checks the read data of its port on every edge.
void queue_disabled_checks(int tile) {
  auto& ops = bench.apbs[tile]->ops;
  for (uint32_t addr : {0x000u, 0x004u, 0x014u, 0x018u, 0x020u}) {
    ApbOp read;
    read.addr       = addr;
    read.expect_err = true;
    read.name       = "disabled tile";
    ops.push_back(read);
  }
  ApbOp write;
  write.kind       = ApbOp::kWrite;
  write.addr       = 0x030;
  write.data       = 0x1F;
  write.expect_err = true;
  write.name       = "disabled tile";
  ops.push_back(write);
  ApbOp irq;
  irq.kind = ApbOp::kIrq;
  irq.data = 0;
  irq.name = "irq";
  ops.push_back(irq);
}

void queue_register_checks(int tile) {
  const Config& cfg  = env.cfg;
  auto&         ops  = bench.apbs[tile]->ops;
  if (!cfg.tile_on(tile)) {
    queue_disabled_checks(tile);
    return;
  }
  int           flit = cfg.flit_width == 128 ? 0 : cfg.flit_width == 256 ? 1 : 2;
  uint32_t      config = uint32_t(flit) | uint32_t(cfg.vc_adaptive) << 2 |
                    uint32_t(cfg.vc_escape) << 4 | uint32_t(cfg.vc_mcast) << 6 |
                    uint32_t(cfg.buf_packets) << 8 | uint32_t(cfg.link_stages) << 12 |
                    uint32_t(cfg.tile_sync) << 14;
  uint32_t dateline = uint32_t(cfg.num_x - 1) | uint32_t(cfg.num_y - 1) << 8;

  auto read = [&](uint32_t addr, uint32_t value, const char* name) {
    ApbOp op;
    op.addr = addr;
    op.data = value;
    op.name = name;
    ops.push_back(op);
  };
  read(0x000, 0x574E0100u, "ID");
  read(0x004, uint32_t(cfg.tile_x(tile)) | uint32_t(cfg.tile_y(tile)) << 8, "COORD");
  read(0x008, uint32_t(cfg.num_x) | uint32_t(cfg.num_y) << 8, "SIZE");
  read(0x00C, dateline, "DATELINE");
  read(0x010, config, "CONFIG");
  read(0x040, 0x800, "QOS_CTRL");
  read(0x044, 0x00200100u, "QOS_REQ");
  read(0x048, 0x00200100u, "QOS_RSP");
  read(0x410, 0, "MC_CTRL[0]");

  // Harvest registers, and MAP_INVALID with its interrupt enabled from reset
  uint32_t irq_enable = 0xF;
  if (cfg.harvested) {
    irq_enable = 0x1F;
    ApbOp reset;
    reset.addr = 0x030;
    reset.data = 0x10;
    reset.mask = 0x10;
    reset.name = "IRQ_EN reset";
    ops.push_back(reset);
    read(0x014, cfg.harvest_reg(), "HARVEST");
    read(0x018, cfg.logical_reg(tile), "LOGICAL");
    ApbOp clear;
    clear.kind = ApbOp::kWrite;
    clear.addr = 0x020;
    clear.data = 0x10;
    clear.name = "ERR_STATUS";
    ops.push_back(clear);
    ApbOp status;
    status.addr = 0x020;
    status.data = cfg.status_fixed();
    status.mask = 0x10;
    status.name = "ERR_STATUS";
    ops.push_back(status);
    ApbOp irq;
    irq.kind = ApbOp::kIrq;
    irq.data = !cfg.map_valid();
    irq.name = "irq";
    ops.push_back(irq);
  }

  ApbOp unmapped;
  unmapped.addr       = 0xFFC;
  unmapped.expect_err = true;
  unmapped.name       = "unmapped";
  ops.push_back(unmapped);

  ApbOp enable;
  enable.kind = ApbOp::kWrite;
  enable.addr = 0x030;
  enable.data = irq_enable;
  enable.name = "IRQ_EN";
  ops.push_back(enable);
  read(0x030, irq_enable, "IRQ_EN");
}

void queue_error_checks(int tile) {
  const Config& cfg = env.cfg;
  if (!cfg.tile_on(tile)) {
    queue_disabled_checks(tile);
    return;
  }
  auto&    ops    = bench.apbs[tile]->ops;
  uint32_t status = model.err_status[tile] | cfg.status_fixed();
  ApbOp    read;
  read.addr = 0x020;
  read.data = status;
  // Bits that a reduction fault may or may not report (section 14 does not say)
  read.mask = (cfg.harvested ? 0x1F : 0xF) & ~red.err_may[tile];
  read.name = "ERR_STATUS";
  ops.push_back(read);
  if (red.err_may[tile] & ~status) return;
  ApbOp irq;
  irq.kind = ApbOp::kIrq;
  irq.data = status != 0;
  irq.name = "irq";
  ops.push_back(irq);
}

bool apb_idle() {
  for (const auto& apb : bench.apbs)
    if (!apb->idle()) return false;
  return true;
}

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------

void report_latency() {
  const Config& cfg = env.cfg;
  struct Row {
    int    reads = 0, writes = 0, full = 0;
    double read_max = 0, write_max = 0, full_max = 0;
  };
  std::map<int, Row> rows;
  for (const auto& manager : bench.managers) {
    for (const TxnPtr& txn : manager->measured) {
      if (!txn->target_seen) continue;
      // Valid is first sampled one tile edge after the edge that raised it,
      // and the latency is counted to the raising edge
      double raised = double(txn->target_ps) - double(env.tile_period_ps);
      double cycles = (raised - double(txn->accept_ps)) / double(env.noc_period_ps);
      Row&   row    = rows[cfg.hops(txn->src, txn->dests[0])];
      if (txn->write && txn->len > 0) {
        row.full++;
        row.full_max = std::max(row.full_max, cycles);
      } else if (txn->write) {
        row.writes++;
        row.write_max = std::max(row.write_max, cycles);
      } else {
        row.reads++;
        row.read_max = std::max(row.read_max, cycles);
      }
    }
  }
  // Full-size writes are judged apart, because the test may list them as a known miss
  bool judged     = test.judge_targets && cfg.link_stages == 0;
  bool full_known = std::count(test.known_miss.begin(), test.known_miss.end(), "full_write") > 0;
  bool any_full   = false;
  env.note("");
  env.note("make perf : zero-load latency, %dx%d, tile_sync %d, link_stages %d (network cycles)",
           cfg.num_x, cfg.num_y, int(cfg.tile_sync), cfg.link_stages);
  env.note("  %-5s %-6s %-10s %-7s %-10s %-7s %s", "hops", "reads", "AR max", "writes",
           "W->AW max", "3H+6", judged ? "result" : "figure only");
  for (const auto& entry : rows) {
    int         hops   = entry.first;
    const Row&  row    = entry.second;
    double      worst  = std::max(row.read_max, row.write_max);
    int         target = 3 * hops + 6;
    const char* result = !judged ? "-" : worst <= target ? "met" : "MISSED";
    any_full |= row.full > 0;
    env.note("  %-5d %-6d %-10.1f %-7d %-10.1f %-7d %s", hops, row.reads, row.read_max,
             row.writes, row.write_max, target, result);
    if (judged && worst > target)
      env.error("zero-load latency at %d hops is %.1f cycles, above the target %d", hops, worst,
                target);
  }
  if (!any_full) return;

  env.note("");
  env.note("make perf : zero-load latency of full 256-byte writes (last W to AW valid)");
  env.note("  %-5s %-7s %-10s %-7s %s", "hops", "writes", "W->AW max", "3H+6",
           judged ? "result" : "figure only");
  for (const auto& entry : rows) {
    int         hops   = entry.first;
    const Row&  row    = entry.second;
    int         target = 3 * hops + 6;
    bool        missed = row.full_max > target;
    const char* result = !judged  ? "-"
                         : !missed ? "met"
                         : full_known ? "MISSED (known issue)"
                                      : "MISSED";
    env.note("  %-5d %-7d %-10.1f %-7d %s", hops, row.full, row.full_max, target, result);
    if (judged && missed && !full_known)
      env.error("zero-load latency of full writes at %d hops is %.1f cycles, above the target %d",
                hops, row.full_max, target);
  }
}

uint64_t ejected_at(const Throughput& run) {
  uint64_t sum = 0;
  for (int src : run.sources) sum += stall_ejected(src);
  return sum;
}

void report_run(const Throughput& run) {
  const Config& cfg = env.cfg;
  if (!run.ended) {
    env.error("throughput window of pattern %s did not complete", run.pattern.c_str());
    return;
  }
  uint64_t packets = run.count_at_end - run.count_at_start;
  uint64_t window  = run.window_end - run.warm_end;
  if (run.pattern == "broadcast") {
    // Every broadcast leaves one packet at each enabled tile, the source
    // included, and each of those returns one write ack to the source
    double broadcasts = double(packets) / double(cfg.enabled_tiles());
    double acks       = double(run.ejected_at_end - run.ejected_at_start);
    env.note("");
    env.note("make perf : sustained 256-byte broadcasts, %dx%d, %d sources (figure only)",
             cfg.num_x, cfg.num_y, run.senders);
    env.note("  %-8s %-8s %-11s %-18s %-16s %s", "sources", "window", "broadcasts",
             "per source per kc", "flits/source/c", "delivered flits/tile/c");
    env.note("  %-8d %-8llu %-11.1f %-18.2f %-16.3f %.3f", run.senders,
             (unsigned long long)window, broadcasts,
             1000.0 * broadcasts / run.senders / double(window),
             broadcasts * cfg.max_pkt() / run.senders / double(window),
             double(packets) * cfg.max_pkt() / double(cfg.enabled_tiles()) / double(window));
    env.note("  %-29s %-18s %s", "write acks at the sources", "per source per c",
             "acknowledged per source per kc");
    env.note("  %-29.0f %-18.3f %.2f", acks, acks / run.senders / double(window),
             1000.0 * acks / cfg.enabled_tiles() / run.senders / double(window));
    return;
  }
  double rate   = double(packets) * cfg.max_pkt() / double(cfg.enabled_tiles()) / double(window);
  double target = run.pattern == "transpose" ? 0.45 : 0.6;

  // The targets hold for the full torus only, so a harvested die gives a figure
  if (cfg.enabled_tiles() != cfg.tiles()) {
    env.note("");
    env.note("make perf : accepted throughput, %dx%d with %d enabled tiles, 256-byte writes, "
             "pattern %s (figure only)",
             cfg.num_x, cfg.num_y, cfg.enabled_tiles(), run.pattern.c_str());
    env.note("  %-10s %-8s %-9s %s", "senders", "window", "packets", "flits/tile/c");
    env.note("  %-10d %-8llu %-9llu %.3f", run.senders, (unsigned long long)window,
             (unsigned long long)packets, rate);
    return;
  }
  env.note("");
  env.note("make perf : accepted throughput, %dx%d, 256-byte writes, pattern %s", cfg.num_x,
           cfg.num_y, run.pattern.c_str());
  env.note("  %-10s %-8s %-9s %-12s %-8s %s", "senders", "window", "packets", "flits/tile/c",
           "target", "result");
  bool known = std::count(test.known_miss.begin(), test.known_miss.end(), "throughput") > 0;
  env.note("  %-10d %-8llu %-9llu %-12.3f %-8.2f %s", run.senders, (unsigned long long)window,
           (unsigned long long)packets, rate, target,
           rate >= target ? "met" : known ? "MISSED (known issue)" : "MISSED");
  if (rate < target && !known)
    env.error("throughput for %s is %.3f flits per tile per cycle, below the target %.2f",
              run.pattern.c_str(), rate, target);
}

// Windows are reported when the next one opens and at the end, so that each
// gets stall causes of its own
void report_throughput(bool final) {
  bool any = false;
  for (Throughput& run : test.throughput) {
    if (run.reported || (!final && !run.ended)) continue;
    report_run(run);
    run.reported = true;
    any          = true;
  }
  if (any) stall_report();
}

}  // namespace

// ----------------------------------------------------------------------------
// Main loop
// ----------------------------------------------------------------------------

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string test_path;
  bool        keep_going = false;
  for (int index = 1; index < argc; ++index) {
    if (!strncmp(argv[index], "+test=", 6)) test_path = argv[index] + 6;
    if (!strcmp(argv[index], "+keep_going")) keep_going = true;
    if (keep_going) env.error_limit = 1000;
  }
  if (test_path.empty()) {
    printf("ERROR  no test given (+test=FILE)\n");
    return 1;
  }

  // Design assertions start once reset is asserted, because the random
  // initial state means nothing before it.
  context->assertOn(false);
  auto top        = std::make_unique<Vtb_noc>(context.get());
  top->clk_noc_i  = 0;
  top->clk_tile_i = 0;
  top->rst_noc_ni = 1;
  top->rst_tile_ni = 1;
  top->strict_reset_i = 0;
  top->stall_window_i = 0;
  top->disabled_x_i   = 0;
  top->disabled_y_i   = 0;
  top->eval();
  drive_tile_resets(top->rst_tiles_ni, reset_plan, env.cfg.tiles());
  top->eval();
  if (!env.configured) {
    printf("ERROR  testbench did not report its configuration\n");
    return 1;
  }

  const Config& cfg = env.cfg;
  for (int tile = 0; tile < cfg.tiles(); ++tile) {
    bench.managers.push_back(std::make_unique<AxiManager>(tile));
    bench.srams.push_back(std::make_unique<AxiSram>(tile));
    bench.apbs.push_back(std::make_unique<ApbDriver>(tile));
    bench.managers.back()->reset();
    bench.srams.back()->reset();
  }
  model.init();
  mcast.init();
  red.init();
  env.test_name = test_path;
  if (!test.load(test_path)) return 1;

  // Straps are static, so they are set before the first reset is asserted
  top->disabled_x_i = test.disabled_x;
  top->disabled_y_i = test.disabled_y;
  top->eval();
  env.test_name = test.name;
  env.seed      = test.seed;
  if (const char* seed = context->commandArgsPlusMatch("seed=")) {
    if (*seed) env.seed = std::stoull(std::string(seed).substr(6), nullptr, 0);
  }
  env.rng.seed(env.seed);
  test.apply_knobs();

  // Tile clock period: the test file, else +tile_period_ps, else 300 MHz
  uint64_t tile_period = 3334;
  if (const char* period = context->commandArgsPlusMatch("tile_period_ps=")) {
    if (*period) tile_period = std::stoull(std::string(period).substr(16), nullptr, 0);
  }
  if (test.tile_period_ps) tile_period = test.tile_period_ps;
  const uint64_t noc_half  = env.noc_period_ps / 2;
  const uint64_t tile_half = cfg.tile_sync ? noc_half : std::max<uint64_t>(tile_period / 2, 100);
  reset_plan.tile_half_ps   = tile_half;
  env.tile_period_ps        = 2 * tile_half;
  openings.assign(cfg.tiles(), Opening{});
  reset_plan.run            = [](const std::vector<Command>& group) { test.run_group(group); };
  reset_plan.on_tile_release = [](int tile) {
    queue_register_checks(tile);
    qos_tile_reset(tile);
  };
  env.note("TEST   %s on %dx%d flit %d axi %d vc %d/%d/%d buf %d links %d tile_sync %d "
           "tile period %llu ps seed %llu",
           test.name.c_str(), cfg.num_x, cfg.num_y, cfg.flit_width, cfg.axi_data_width,
           cfg.vc_adaptive, cfg.vc_escape, cfg.vc_mcast, cfg.buf_packets, cfg.link_stages,
           int(cfg.tile_sync), (unsigned long long)(2 * tile_half), (unsigned long long)env.seed);
  if (cfg.harvested)
    env.note("MAP    disabled columns 0x%x rows 0x%x, %s, %d by %d enabled tiles",
             cfg.map_x.disabled, cfg.map_y.disabled, cfg.map_valid() ? "valid" : "invalid",
             cfg.map_x.count, cfg.map_y.count);

  top->strict_reset_i = test.strict_reset;

  // Resets are asserted after time zero so asynchronous resets see an edge
  top->rst_noc_ni  = 0;
  top->rst_tile_ni = 0;
  top->eval();
  context->assertOn(true);

  enum Stage { kStartup, kRun, kInReset, kFinal, kDrain, kDone } stage = kStartup;
  size_t   phase = 0, group = 0;
  uint64_t phase_start = 0, reset_end = 0, strap_at = 0, drain_end = 0, first_error_cycle = 0;
  uint64_t group_txns = 0, group_done = 0;
  uint64_t next_noc = noc_half, next_tile = tile_half;

  auto count_group = [&]() {
    group_txns = 0;
    group_done = 0;
    for (const auto& manager : bench.managers) {
      group_done += manager->completed;
      for (const auto& item : manager->pending) group_txns += item.kind == AxiManager::Item::kTxn;
    }
  };

  auto start_phase = [&]() {
    phase_start = env.noc_cycle;
    group       = 0;
    for (int tile = 0; tile < cfg.tiles(); ++tile) queue_register_checks(tile);
    test.run_group(test.phases[phase].groups[0]);
    count_group();
    env.progress();
  };

  // A reset given as a share waits for the phase's last group and counts the
  // transactions of that group only, so the groups before it always complete
  auto reset_due = [&](const Phase& current) {
    if (!current.reset_share) return env.noc_cycle - phase_start >= current.reset_after;
    if (group + 1 < current.groups.size()) return false;
    uint64_t done = 0;
    for (const auto& manager : bench.managers) done += manager->completed;
    uint64_t goal = std::max<uint64_t>(1, group_txns * uint64_t(current.reset_share) / 100);
    return done - group_done >= goal;
  };

  while (stage != kDone) {
    // Advance to the next clock edge
    uint64_t now    = std::min(next_noc, cfg.tile_sync ? next_noc : next_tile);
    bool     noc_up = false;

    // Single-domain resets change between clock edges
    if (reset_plan.next_event_ps() < now) {
      env.time_ps = reset_plan.next_event_ps();
      bool              net_was = reset_plan.noc_low();
      std::vector<bool> tile_was(cfg.tiles());
      for (int tile = 0; tile < cfg.tiles(); ++tile) tile_was[tile] = reset_plan.tile_low(tile);
      reset_plan.fire();
      if (!net_was && reset_plan.noc_low()) note_net_reset();
      for (int tile = 0; tile < cfg.tiles(); ++tile) {
        if (!tile_was[tile] && reset_plan.tile_low(tile) && !reset_plan.noc_low())
          note_tile_reset(tile);
        bool net_end  = net_was && !reset_plan.noc_low() && !reset_plan.tile_low(tile);
        bool tile_end = tile_was[tile] && !reset_plan.tile_low(tile) && !reset_plan.noc_low();
        if (net_end || tile_end) note_release(tile);
        if (tile_end && !net_end) openings[tile].registers = true;
        if (net_end && !tile_end) openings[tile].registers = false;
      }
      top->rst_noc_ni = !reset_plan.noc_low();
      drive_tile_resets(top->rst_tiles_ni, reset_plan, cfg.tiles());
      top->eval();
      continue;
    }
    env.time_ps     = now;
    if (now == next_noc) {
      top->clk_noc_i = !top->clk_noc_i;
      next_noc += noc_half;
      if (top->clk_noc_i) {
        noc_up = true;
        env.noc_cycle++;
        if (cfg.tile_sync) env.tile_cycle++;
      }
    }
    bool tile_up = cfg.tile_sync && noc_up;
    if (!cfg.tile_sync && now == next_tile) {
      top->clk_tile_i = !top->clk_tile_i;
      next_tile += tile_half;
      if (top->clk_tile_i) env.tile_cycle++;
      tile_up = top->clk_tile_i;
    }
    stall_clock(noc_up, tile_up);
    top->eval();
    if (!noc_up) continue;

    // Sequencing, once per network cycle
    if (stage == kStartup && env.noc_cycle >= 20) {
      top->rst_noc_ni  = 1;
      top->rst_tile_ni = 1;
      top->eval();
      for (int tile = 0; tile < cfg.tiles(); ++tile) note_release(tile);
      stage = kRun;
      start_phase();
    } else if (stage == kRun) {
      Phase& current = test.phases[phase];
      for (Throughput& run : test.throughput) {
        // Rate of each step of the warm-up, which shows where it settles
        uint64_t warmed = env.noc_cycle - run.warm_start;
        if (!run.started && warmed > 0 && warmed % kWarmStep == 0) {
          uint64_t count = bench.target_packets();
          env.note("NOTE   warm-up cycles %llu to %llu: %.3f flits per tile per cycle",
                   (unsigned long long)(warmed - kWarmStep), (unsigned long long)warmed,
                   double(count - run.count_at_step) * env.cfg.max_pkt() /
                       double(env.cfg.tiles()) / double(kWarmStep));
          run.count_at_step = count;
        }
        if (!run.started && env.noc_cycle >= run.warm_end) {
          run.started        = true;
          report_throughput(false);
          run.count_at_start   = bench.target_packets();
          run.ejected_at_start = ejected_at(run);
          stall_window(true);
          top->stall_window_i = 1;
        }
        if (!run.ended && env.noc_cycle >= run.window_end) {
          run.ended        = true;
          run.count_at_end   = bench.target_packets();
          run.ejected_at_end = ejected_at(run);
          stall_window(false);
          top->stall_window_i = 0;
        }
      }
      if (current.reset && reset_due(current)) {
        if (!bench.traffic_idle()) env.cover("reset_in_traffic");
        top->rst_noc_ni  = 0;
        top->rst_tile_ni = 0;
        top->eval();
        note_net_reset();
        model.reset();
        for (auto& manager : bench.managers) manager->reset();
        for (auto& sram : bench.srams) sram->reset();
        reset_end = env.noc_cycle + current.reset_len;
        strap_at  = test.phases[phase + 1].straps ? env.noc_cycle + current.reset_len / 2 : 0;
        stage     = kInReset;
      } else if (bench.traffic_idle() && apb_idle() && reset_plan.idle()) {
        if (group + 1 < current.groups.size()) {
          test.run_group(current.groups[++group]);
          count_group();
        } else if (!current.reset) {
          for (int tile = 0; tile < cfg.tiles(); ++tile) queue_error_checks(tile);
          stage = kFinal;
        }
      }
    } else if (stage == kInReset) {
      env.progress();
      if (strap_at && env.noc_cycle >= strap_at) {
        // Every reset is asserted here, so the straps may change
        const Phase& next = test.phases[phase + 1];
        top->disabled_x_i = next.disabled_x;
        top->disabled_y_i = next.disabled_y;
        top->eval();
        env.cfg.harvested = true;
        env.cfg.set_map(next.disabled_x, next.disabled_y);
        env.note("MAP    network cycle %llu: disabled columns 0x%x rows 0x%x, %s, %d by %d "
                 "enabled tiles",
                 (unsigned long long)env.noc_cycle, cfg.map_x.disabled, cfg.map_y.disabled,
                 cfg.map_valid() ? "valid" : "invalid", cfg.map_x.count, cfg.map_y.count);
        env.cover("harvest_straps_changed");
        if (!cfg.enabled_tiles()) env.cover("harvest_straps_all_off");
        strap_at = 0;
      }
      if (env.noc_cycle >= reset_end) {
        top->rst_noc_ni  = 1;
        top->rst_tile_ni = 1;
        top->eval();
        for (int tile = 0; tile < cfg.tiles(); ++tile) note_release(tile);
        phase++;
        stage = kRun;
        start_phase();
      }
    } else if (stage == kFinal && apb_idle()) {
      drain_end = env.noc_cycle + 200;
      stage     = kDrain;
    } else if (stage == kDrain && env.noc_cycle >= drain_end) {
      stage = kDone;
    }

    // Watchdog and limits
    if (reset_plan.tick()) env.progress();
    if (stage != kDone && stage != kStartup && stage != kDrain &&
        env.noc_cycle - env.last_progress > test.timeout) {
      env.error("watchdog: no handshake on any port for %llu network cycles",
                (unsigned long long)test.timeout);
      for (const auto& manager : bench.managers)
        if (!manager->idle()) manager->dump();
      model.dump_expected(8);
      stage = kDone;
    }
    if (env.noc_cycle >= test.limit) {
      env.error("cycle limit %llu reached", (unsigned long long)test.limit);
      stage = kDone;
    }
    if (env.errors && !first_error_cycle) first_error_cycle = env.noc_cycle;
    if (first_error_cycle && !keep_going && env.noc_cycle > first_error_cycle + 100) stage = kDone;
    if (context->gotFinish()) {
      env.error("the simulation was stopped by $stop, $finish or a failed assertion");
      stage = kDone;
    }
  }

  // Final checks
  if (!env.errors) model.final_check();
  // Every SRAM byte against the model, where no reset of both domains came between
  if (!env.errors && red.used && test.phases.size() == 1)
    for (int tile = 0; tile < cfg.tiles(); ++tile)
      if (cfg.tile_on(tile)) model.compare_memory(tile, *bench.srams[tile]);
  if (test.latency_run) report_latency();
  if (!test.throughput.empty()) report_throughput(true);
  qos_final();
  mcast.judge      = test.judge_targets;
  mcast.late_known = std::count(test.known_miss.begin(), test.known_miss.end(), "broadcast") > 0;
  mcast.report();
  red.report();
  for (const auto& required : test.cover_min) {
    uint64_t seen = env.covers.count(required.first) ? env.covers[required.first] : 0;
    if (seen < required.second)
      env.error("cover point %s hit %llu times, the test needs %llu", required.first.c_str(),
                (unsigned long long)seen, (unsigned long long)required.second);
  }
  uint64_t completed = 0;
  for (const auto& manager : bench.managers) completed += manager->completed;

  env.note("NOTE   longest opening after a reset: initiator port %llu ps (bound %llu), PREADY "
           "%llu ps (bound %llu)",
           (unsigned long long)longest_port_ps, (unsigned long long)port_bound_ps(),
           (unsigned long long)longest_pready_ps, (unsigned long long)(4 * env.tile_period_ps));
  env.note("COVER  %s", test.name.c_str());
  for (const auto& entry : env.covers)
    env.note("  %-32s %llu", entry.first.c_str(), (unsigned long long)entry.second);
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  env.note("%s %s: %d errors, %llu transactions, %llu network cycles",
           env.errors ? "FAIL  " : "PASS  ", test.name.c_str(), env.errors,
           (unsigned long long)completed, (unsigned long long)env.noc_cycle);
  return env.errors ? 1 : 0;
}
