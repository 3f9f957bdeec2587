// ============================================================================
// reg_test.cpp : register map, error capture and interrupt checks
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "reg_map.h"
#include "red_model.h"
#include "tb_checks.h"
#include "test_case.h"

namespace tb {

namespace {

// ----------------------------------------------------------------------------
// APB operations
// ----------------------------------------------------------------------------

std::string indexed(const char* name, int index) {
  char text[48];
  snprintf(text, sizeof text, "%s[%d]", name, index);
  return text;
}

ApbOp& queue(int tile, ApbOp::Kind kind, uint32_t addr, const std::string& name) {
  ApbOp op;
  op.kind = kind;
  op.addr = addr;
  op.name = name;
  op.prot = uint32_t(env.rand_below(8));
  bench.apbs[tile]->ops.push_back(op);
  return bench.apbs[tile]->ops.back();
}

void read(int tile, uint32_t addr, uint32_t value, const std::string& name) {
  queue(tile, ApbOp::kRead, addr, name).data = value;
}

void write(int tile, uint32_t addr, uint32_t value, const std::string& name, uint32_t strb = 0xf) {
  ApbOp& op = queue(tile, ApbOp::kWrite, addr, name);
  op.data   = value;
  op.strb   = strb;
}

void unmapped(int tile, uint32_t addr, bool is_write) {
  ApbOp& op     = queue(tile, is_write ? ApbOp::kWrite : ApbOp::kRead, addr, "unmapped");
  op.data       = 0xffffffffu;
  op.expect_err = true;
}

void irq(int tile, bool level) { queue(tile, ApbOp::kIrq, 0, "irq").data = level; }

uint32_t merge(uint32_t old, uint32_t value, uint32_t strb) {
  uint32_t bytes = 0;
  for (int lane = 0; lane < 4; ++lane)
    if (strb >> lane & 1) bytes |= 0xffu << (8 * lane);
  return (old & ~bytes) | (value & bytes);
}

// ----------------------------------------------------------------------------
// Values the specification gives for this build and tile
// ----------------------------------------------------------------------------

struct RoReg {
  uint32_t    addr;
  uint32_t    value;
  const char* name;
};

std::vector<RoReg> read_only(int tile) {
  const Config& cfg  = env.cfg;
  uint32_t      flit = cfg.flit_width == 128 ? 0 : cfg.flit_width == 256 ? 1 : 2;
  uint32_t config = flit | uint32_t(cfg.vc_adaptive) << 2 | uint32_t(cfg.vc_escape) << 4 |
                    uint32_t(cfg.vc_mcast) << 6 | uint32_t(cfg.buf_packets) << 8 |
                    uint32_t(cfg.link_stages) << 12 | uint32_t(cfg.tile_sync) << 14;
  return {
      {REG_ID, REG_ID_VALUE, "ID"},
      {REG_COORD, uint32_t(cfg.tile_x(tile)) | uint32_t(cfg.tile_y(tile)) << 8, "COORD"},
      {REG_SIZE, uint32_t(cfg.num_x) | uint32_t(cfg.num_y) << 8, "SIZE"},
      {REG_DATELINE, uint32_t(cfg.num_x - 1) | uint32_t(cfg.num_y - 1) << 8, "DATELINE"},
      {REG_CONFIG, config, "CONFIG"},
      {REG_HARVEST, cfg.harvest_reg(), "HARVEST"},
      {REG_LOGICAL, cfg.logical_reg(tile), "LOGICAL"},
  };
}

struct RwReg {
  uint32_t    addr;
  uint32_t    mask;
  uint32_t    reset;
  std::string name;
};

std::vector<RwReg> read_write(int entries) {
  const Config& cfg   = env.cfg;
  uint64_t      addr  = cfg.addr_mask();
  uint32_t      lo    = uint32_t(addr);
  uint32_t      hi    = uint32_t(addr >> 32);
  std::vector<RwReg> regs = {
      {REG_IRQ_EN, REG_IRQ_EN_MASK, REG_IRQ_EN_RESET, "IRQ_EN"},
      {REG_QOS_CTRL, REG_QOS_CTRL_REQ_EN | REG_QOS_CTRL_RSP_EN | REG_QOS_CTRL_THRESH,
       REG_QOS_CTRL_RESET, "QOS_CTRL"},
      {REG_QOS_REQ, REG_QOS_RATE | REG_QOS_DEPTH, REG_QOS_RESET, "QOS_REQ"},
      {REG_QOS_RSP, REG_QOS_RATE | REG_QOS_DEPTH, REG_QOS_RESET, "QOS_RSP"},
  };
  for (int entry = 0; entry < entries; ++entry) {
    int n = entries < int(REG_MC_ENTRIES) && entry == entries - 1 ? int(REG_MC_ENTRIES) - 1 : entry;
    regs.push_back({REG_MC_BASE_LO(n), lo, 0, indexed("MC_BASE_LO", n)});
    regs.push_back({REG_MC_BASE_HI(n), hi, 0, indexed("MC_BASE_HI", n)});
    regs.push_back({REG_MC_MASK_LO(n), lo, 0, indexed("MC_MASK_LO", n)});
    regs.push_back({REG_MC_MASK_HI(n), hi, 0, indexed("MC_MASK_HI", n)});
    regs.push_back({REG_MC_CTRL(n), REG_MC_CTRL_ENABLE | REG_MC_CTRL_RECT, 0, indexed("MC_CTRL", n)});
    regs.push_back({REG_MC_RECT(n), 0xffffu, 0, indexed("MC_RECT", n)});
    for (int word = 0; word < int(REG_MC_WORDS); ++word) {
      uint32_t bits = 0;
      for (int bit = 0; bit < 32; ++bit)
        if (32 * word + bit < cfg.tiles()) bits |= 1u << bit;
      regs.push_back({REG_MC_MAP(n, word), bits, 0, indexed("MC_MAP", n * 8 + word)});
    }
  }
  return regs;
}

// ----------------------------------------------------------------------------
// Map test of one tile
// ----------------------------------------------------------------------------

void map_test(int tile, int entries) {
  // Reset values of the registers that the phase start does not read
  read(tile, REG_ERR_STATUS, env.cfg.status_fixed(), "ERR_STATUS");
  for (const RwReg& reg : read_write(entries))
    if (reg.addr != REG_IRQ_EN) read(tile, reg.addr, reg.reset, reg.name);

  // Every writable bit, reserved bits reading zero, byte strobes
  for (const RwReg& reg : read_write(entries)) {
    uint32_t pattern = 0xa5a5a5a5u ^ reg.addr;
    write(tile, reg.addr, 0xffffffffu, reg.name);
    read(tile, reg.addr, reg.mask, reg.name);
    write(tile, reg.addr, pattern, reg.name);
    read(tile, reg.addr, pattern & reg.mask, reg.name);
    write(tile, reg.addr, ~pattern, reg.name, 0x6);
    read(tile, reg.addr, merge(pattern, ~pattern, 0x6) & reg.mask, reg.name);
    write(tile, reg.addr, 0xffffffffu, reg.name, 0x0);
    read(tile, reg.addr, merge(pattern, ~pattern, 0x6) & reg.mask, reg.name);
    write(tile, reg.addr, reg.reset, reg.name);
    read(tile, reg.addr, reg.reset, reg.name);
  }
  write(tile, REG_IRQ_EN, env.cfg.irq_all(), "IRQ_EN");

  // Writes to read-only registers are ignored without error
  for (const RoReg& reg : read_only(tile)) {
    write(tile, reg.addr, ~reg.value, reg.name);
    read(tile, reg.addr, reg.value, reg.name);
  }

  // Unmapped and misaligned addresses, which must change nothing
  std::vector<uint32_t> holes = {0x01c, 0x034, 0x038, 0x03c, 0x04c,
                                 0x100, 0x3fc, 0x800, 0xa00, 0xffc, 0x001, 0x002, 0x003,
                                 0x022, 0x041, 0x042, 0x045, 0x403, 0x411};
  for (int n : {0, 7, 15}) {
    holes.push_back(REG_MC_CTRL(n) + 8);
    holes.push_back(REG_MC_CTRL(n) + 12);
  }
  for (uint32_t addr : holes) {
    unmapped(tile, addr, false);
    unmapped(tile, addr, true);
  }
  read(tile, REG_QOS_CTRL, REG_QOS_CTRL_RESET, "QOS_CTRL");
  read(tile, REG_QOS_REQ, REG_QOS_RESET, "QOS_REQ");
  read(tile, REG_IRQ_EN, env.cfg.irq_all(), "IRQ_EN");
  read(tile, REG_ERR_STATUS, env.cfg.status_fixed(), "ERR_STATUS");
  read(tile, REG_MC_CTRL(0), 0, "MC_CTRL[0]");
  read(tile, REG_MC_BASE_LO(0), 0, "MC_BASE_LO[0]");
}

// Reduction registers (section 12): reset values, the holes after them, and
// RED_ROOT, which enables nothing, bit by bit. The groups stay disabled. Run
// by red_regs, apart from the map test, which leaves 0x050 to 0x07C alone.
void red_map_test(int tile) {
  read(tile, kRedStatusReg, 0, "RED_STATUS");
  read(tile, kRedCaptureReg, 0, "RED_CAPTURE");
  read(tile, kRedDropsReg, 0, "RED_DROPS");
  for (int group = 0; group < kRedGroups; ++group) {
    for (uint32_t offset : {kRedCtrl, kRedRoot, kRedBaseLo, kRedBaseHi, kRedMaskLo, kRedMaskHi,
                            kRedRole, kRedCount})
      read(tile, red_reg(group, offset), 0, indexed("RED group register", group));
    uint32_t root = red_reg(group, kRedRoot);
    write(tile, root, 0xffffffffu, indexed("RED_ROOT", group));
    read(tile, root, 0x0F0Fu, indexed("RED_ROOT", group));
    write(tile, root, 0x1234u, indexed("RED_ROOT", group), 0x1);
    read(tile, root, 0x0F04u, indexed("RED_ROOT", group));
    write(tile, root, 0, indexed("RED_ROOT", group));
    read(tile, root, 0, indexed("RED_ROOT", group));
  }
  // Writes to the read-only registers are ignored
  write(tile, kRedCaptureReg, 0xffffffffu, "RED_CAPTURE");
  read(tile, kRedCaptureReg, 0, "RED_CAPTURE");
  write(tile, kRedDropsReg, 0xffffffffu, "RED_DROPS");
  read(tile, kRedDropsReg, 0, "RED_DROPS");
  write(tile, red_reg(0, kRedCount), 0xffffffffu, "RED_COUNT[0]");
  read(tile, red_reg(0, kRedCount), 0, "RED_COUNT[0]");
  write(tile, kRedStatusReg, 0xffffffffu, "RED_STATUS");
  read(tile, kRedStatusReg, 0, "RED_STATUS");
  for (uint32_t addr : {0x05cu, 0x060u, 0x07cu, 0x052u, 0x081u})
    for (bool is_write : {false, true}) unmapped(tile, addr, is_write);
}

// ----------------------------------------------------------------------------
// Error capture
// ----------------------------------------------------------------------------

// Logical tile index, as every test names tiles
int tile_of(const std::string& token) {
  const Config& cfg = env.cfg;
  if (token == "last") return cfg.logical_at(cfg.logical_tiles() - 1);
  if (token == "mid") return cfg.logical_tile(cfg.map_x.span() / 2, cfg.map_y.span() / 2);
  return cfg.logical_at(int(std::stoull(token, nullptr, 0)) % cfg.logical_tiles());
}

void error_issue(TestCase& test, const Command& command) {
  const auto& words = command.words;
  if (words.size() != 6) {
    env.error("line %d: errcap takes SRC read|write DST LOCAL ID", command.line);
    return;
  }
  const Config& cfg   = env.cfg;
  int           src   = tile_of(words[1]);
  bool          write = words[2] == "write";
  uint64_t      addr  = test.dest_addr(words[3], src, std::stoull(words[4], nullptr, 0));
  uint32_t      id    = uint32_t(std::stoull(words[5], nullptr, 0)) & ((1u << cfg.axi_id_width) - 1);
  test.push(src, test.make_txn(src, write, addr, 0, cfg.max_size(), kIncr, id, "full", 0, 0, 0, 0));
}

// Status, address and information as the model holds them now
void capture_reads(int tile) {
  const RefModel::ErrCapture& capture = model.err_capture[tile];
  read(tile, REG_ERR_STATUS, model.err_status[tile] | env.cfg.status_fixed(), "ERR_STATUS");
  ApbOp& lo = queue(tile, ApbOp::kRead, REG_ERR_ADDR_LO, "ERR_ADDR_LO");
  ApbOp& hi = queue(tile, ApbOp::kRead, REG_ERR_ADDR_HI, "ERR_ADDR_HI");
  lo.data   = uint32_t(capture.addrs[0]);
  hi.data   = uint32_t(capture.addrs[0] >> 32);
  lo.mask   = capture.addr_known ? 0xffffffffu : 0;
  hi.mask   = lo.mask;
  for (size_t index = 1; index < capture.addrs.size(); ++index) {
    lo.others.push_back(uint32_t(capture.addrs[index]));
    hi.others.push_back(uint32_t(capture.addrs[index] >> 32));
  }
  ApbOp& info = queue(tile, ApbOp::kRead, REG_ERR_INFO, "ERR_INFO");
  info.data   = capture.infos[0];
  info.others.assign(capture.infos.begin() + 1, capture.infos.end());
}

void error_check(const Command& command, int tile) {
  uint32_t status = model.err_status[tile];
  if (!status) {
    env.error("line %d: errcheck for tile %d with no error issued", command.line, tile);
    return;
  }
  const RefModel::ErrCapture capture = model.err_capture[tile];
  uint32_t addr_lo = uint32_t(capture.addrs[0]);
  uint32_t addr_hi = uint32_t(capture.addrs[0] >> 32);

  capture_reads(tile);
  irq(tile, true);

  // Interrupt enables, each followed by a read because irq_o is registered
  write(tile, REG_IRQ_EN, 0, "IRQ_EN");
  read(tile, REG_IRQ_EN, 0, "IRQ_EN");
  irq(tile, false);
  write(tile, REG_IRQ_EN, ~status & REG_IRQ_EN_ALL, "IRQ_EN");
  read(tile, REG_IRQ_EN, ~status & REG_IRQ_EN_ALL, "IRQ_EN");
  irq(tile, false);
  write(tile, REG_IRQ_EN, status, "IRQ_EN");
  read(tile, REG_IRQ_EN, status, "IRQ_EN");
  irq(tile, true);

  // Capture registers are read-only
  write(tile, REG_ERR_ADDR_LO, ~addr_lo, "ERR_ADDR_LO");
  write(tile, REG_ERR_ADDR_HI, ~addr_hi, "ERR_ADDR_HI");
  write(tile, REG_ERR_INFO, ~capture.infos[0], "ERR_INFO");
  capture_reads(tile);

  // Write one to clear, honouring the strobes. MAP_INVALID stays set.
  uint32_t fixed = env.cfg.status_fixed();
  write(tile, REG_ERR_STATUS, REG_IRQ_EN_ALL, "ERR_STATUS", 0x0);
  read(tile, REG_ERR_STATUS, status | fixed, "ERR_STATUS");
  write(tile, REG_ERR_STATUS, ~status & REG_IRQ_EN_ALL, "ERR_STATUS");
  read(tile, REG_ERR_STATUS, status | fixed, "ERR_STATUS");
  irq(tile, true);
  write(tile, REG_ERR_STATUS, 0xfffffff0u | status, "ERR_STATUS", 0x1);
  read(tile, REG_ERR_STATUS, fixed, "ERR_STATUS");
  irq(tile, false);
  write(tile, REG_IRQ_EN, env.cfg.irq_all(), "IRQ_EN");
  read(tile, REG_IRQ_EN, env.cfg.irq_all(), "IRQ_EN");
  irq(tile, fixed != 0);

  env.cover(status & REG_ERR_DECODE ? "err_capture_decode" : "err_capture_resp");
  if ((status & REG_ERR_DECODE) && (status & REG_ERR_RESP)) env.cover("err_capture_both_kinds");
  if (status & REG_ERR_MCAST_READ) env.cover("err_capture_mcast_read");
  if (status & REG_ERR_NET_RESET) env.cover("err_capture_net_reset");
  model.err_status[tile] = 0;
}

std::vector<int> tile_list(const Command& command) {
  std::vector<int> tiles;
  const auto&      words = command.words;
  for (size_t index = 1; index < words.size(); ++index) {
    if (words[index] == "all") {
      for (int tile = 0; tile < env.cfg.tiles(); ++tile)
        if (env.cfg.tile_on(tile)) tiles.push_back(tile);
      continue;
    }
    int tile = tile_of(words[index]);
    if (std::find(tiles.begin(), tiles.end(), tile) == tiles.end()) tiles.push_back(tile);
  }
  return tiles;
}

}  // namespace

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------

bool reg_verb(const std::string& verb) {
  return verb == "regs" || verb == "red_regs" || verb == "errcap" || verb == "errcheck" || verb == "errregs" ||
         verb == "errclear";
}

void reg_run(TestCase& test, const Command& command) {
  const auto& words = command.words;
  const auto& verb  = words[0];
  if (verb == "red_regs" && words.size() >= 2) {
    for (int tile : tile_list(command)) red_map_test(tile);
  } else if (verb == "errcap") {
    error_issue(test, command);
  } else if (verb == "errcheck" && words.size() >= 2) {
    // A tile named twice, as 0 and last on one tile, is checked once
    for (int tile : tile_list(command)) error_check(command, tile);
  } else if (verb == "errregs" && words.size() >= 2) {
    for (int tile : tile_list(command)) capture_reads(tile);
  } else if (verb == "errclear" && words.size() >= 2) {
    // The capture registers keep their values when ERR_STATUS is cleared
    for (int tile : tile_list(command)) {
      write(tile, REG_ERR_STATUS, REG_IRQ_EN_ALL, "ERR_STATUS");
      read(tile, REG_ERR_STATUS, env.cfg.status_fixed(), "ERR_STATUS");
      model.err_status[tile] = 0;
    }
  } else if (words.size() >= 2) {
    int entries = words.size() > 2 ? int(std::stoull(words[2], nullptr, 0)) : int(REG_MC_ENTRIES);
    for (int tile = 0; tile < env.cfg.tiles(); ++tile)
      if (words[1] == "all" ? env.cfg.tile_on(tile) : tile_of(words[1]) == tile)
        map_test(tile, entries);
  } else {
    env.error("line %d: regs takes TILE|all [ENTRIES]; errcheck, errregs and errclear take TILE...",
              command.line);
  }
}

}  // namespace tb
