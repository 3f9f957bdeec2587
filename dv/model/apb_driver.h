// ============================================================================
// apb_driver.h : APB4 requester for the tile registers
// ============================================================================

#pragma once

#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct ApbOp {
  enum Kind { kRead, kWrite, kIrq, kDelay, kPoll, kAction } kind = kRead;
  uint32_t    addr       = 0;
  uint32_t    data       = 0;
  uint32_t    mask       = 0xffffffffu;
  uint32_t    strb       = 0xfu;
  uint32_t    prot       = 0;
  bool        expect_err = false;
  std::string name;
  // kDelay waits data tile cycles; kPoll reads until the value matches under mask
  uint64_t    until = 0;
  int         tries = 0;
  // kAction runs a check of the models, with no bus cycle
  std::function<void()> action;
  // Further values that a read may return instead of data
  std::vector<uint32_t> others;
};

class ApbDriver {
 public:
  explicit ApbDriver(int tile_index) : tile(tile_index) {}

  void step(bool rst_n, bool pready, uint32_t prdata, bool pslverr, bool irq);
  bool idle() const { return ops.empty() && !psel; }

  int               tile;
  std::deque<ApbOp> ops;
  bool              psel    = false;
  bool              penable = false;
  bool              pwrite  = false;
  uint32_t          paddr   = 0;
  uint32_t          pwdata  = 0;
  uint32_t          pstrb   = 0xfu;
  uint32_t          pprot   = 0;
  bool              open    = false;
};

}  // namespace tb
