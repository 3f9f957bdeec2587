// ============================================================================
// apb_driver.cpp : APB4 requester for the tile registers
// ============================================================================

#include "apb_driver.h"

namespace tb {

void ApbDriver::step(bool rst_n, bool pready, uint32_t prdata, bool pslverr, bool irq) {
  if (!rst_n) {
    ops.clear();
    psel    = false;
    penable = false;
    open    = false;
    return;
  }

  // PREADY may be low until the tile's logic leaves reset, and never after
  if (psel && penable && !pready && open)
    env.error("tile %d APB %s 0x%03x: wait state on an open port", tile,
              pwrite ? "write" : "read", paddr);
  open |= pready;

  // Access phase ends
  if (psel && penable && pready) {
    ApbOp& op = ops.front();
    if (op.kind == ApbOp::kPoll && !pslverr && ((prdata ^ op.data) & op.mask)) {
      if (++op.tries < 4000) {
        env.progress();
        psel    = false;
        penable = false;
        return;
      }
      env.error("tile %d APB read 0x%03x (%s): 0x%08x after %d reads, waiting for 0x%08x under "
                "mask 0x%08x",
                tile, op.addr, op.name.c_str(), prdata, op.tries, op.data, op.mask);
    }
    if (pslverr != op.expect_err)
      env.error("tile %d APB %s 0x%03x (%s): PSLVERR %d, expected %d", tile,
                op.kind == ApbOp::kWrite ? "write" : "read", op.addr, op.name.c_str(),
                int(pslverr), int(op.expect_err));
    bool other = false;
    for (uint32_t value : op.others) other |= ((prdata ^ value) & op.mask) == 0;
    if (op.kind == ApbOp::kRead && !op.expect_err && ((prdata ^ op.data) & op.mask) && !other)
      env.error("tile %d APB read 0x%03x (%s): 0x%08x, expected 0x%08x%s under mask 0x%08x", tile,
                op.addr, op.name.c_str(), prdata, op.data,
                op.others.empty() ? "" : " or another failing packet's", op.mask);
    ops.pop_front();
    psel    = false;
    penable = false;
    env.progress();
    return;
  }
  if (psel) {
    penable = true;
    return;
  }

  // Interrupt level checks need no bus cycle
  while (!ops.empty() && (ops.front().kind == ApbOp::kIrq || ops.front().kind == ApbOp::kAction)) {
    if (ops.front().kind == ApbOp::kAction) {
      if (ops.front().action) ops.front().action();
      ops.pop_front();
      continue;
    }
    if (irq != bool(ops.front().data))
      env.error("tile %d irq_o is %d, expected %d", tile, int(irq), int(ops.front().data));
    ops.pop_front();
  }
  if (!ops.empty() && ops.front().kind == ApbOp::kDelay) {
    ApbOp& op = ops.front();
    if (!op.until) op.until = env.tile_cycle + op.data + 1;
    if (env.tile_cycle < op.until) return;
    ops.pop_front();
  }
  if (ops.empty() || ops.front().kind == ApbOp::kDelay || ops.front().kind == ApbOp::kIrq ||
      ops.front().kind == ApbOp::kAction)
    return;

  // Setup phase
  const ApbOp& op = ops.front();
  psel            = true;
  penable         = false;
  pwrite          = op.kind == ApbOp::kWrite;
  paddr           = op.addr;
  pwdata          = op.data;
  pstrb           = op.kind == ApbOp::kWrite ? op.strb : 0;
  pprot           = op.prot;
}

}  // namespace tb
