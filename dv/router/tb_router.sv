// ============================================================================
// tb_router.sv : single-router and torus tests of wn_router
// ============================================================================

`include "wn_typedef.svh"

`ifndef TB_NUM_X
`define TB_NUM_X 8
`endif
`ifndef TB_NUM_Y
`define TB_NUM_Y 8
`endif
`ifndef TB_FLIT
`define TB_FLIT 256
`endif
`ifndef TB_VC_ADAPTIVE
`define TB_VC_ADAPTIVE 1
`endif
`ifndef TB_VC_ESCAPE
`define TB_VC_ESCAPE 1
`endif
`ifndef TB_VC_MCAST
`define TB_VC_MCAST 1
`endif
`ifndef TB_BUF_PACKETS
`define TB_BUF_PACKETS 2
`endif
`ifndef TB_LINK_STAGES
`define TB_LINK_STAGES 0
`endif
`ifndef TB_SINGLE
`define TB_SINGLE 0
`endif

module tb_router;

  import wn_pkg::*;
  import tb_router_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  function automatic wn_cfg_t tb_cfg();
    wn_cfg_t cfg;
    cfg             = WnCfgDefault;
    cfg.num_x       = `TB_NUM_X;
    cfg.num_y       = `TB_NUM_Y;
    cfg.flit_width  = `TB_FLIT;
    cfg.vc_adaptive = `TB_VC_ADAPTIVE;
    cfg.vc_escape   = `TB_VC_ESCAPE;
    cfg.vc_mcast    = `TB_VC_MCAST;
    cfg.buf_packets = `TB_BUF_PACKETS;
    cfg.link_stages = `TB_LINK_STAGES;
    // Reduction needs the multicast VCs, so a build without them is the
    // response network's, which has no reduction
    cfg.red_slots   = (`TB_VC_MCAST == 0) ? 0 : WnCfgDefault.red_slots;
    return cfg;
  endfunction

  localparam wn_cfg_t Cfg = tb_cfg();
  localparam bit Single = `TB_SINGLE;
  localparam int unsigned NumX = Cfg.num_x;
  localparam int unsigned NumY = Cfg.num_y;
  localparam int unsigned NumNodes = Single ? 1 : NumX * NumY;
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned BufDepth = buf_depth(Cfg);
  localparam int unsigned EjectDepth = eject_depth(Cfg);
  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned UnicastVcs = Cfg.vc_adaptive + 2 * Cfg.vc_escape;
  localparam int unsigned CreditLoop = credit_loop(Cfg);
  localparam wn_harvest_t NoHarvest = harvest_map(Cfg, '0, '0);
  // With reduction the local output has VC 1 of MaxPkt flits for partials
  localparam bit RedVc = Cfg.red_slots != 0;
  localparam int unsigned LocalVcs = RedVc ? 2 : 1;
  localparam int unsigned RedFlits = RedVc ? MaxPkt : 0;

  // Router under test in single mode, away from the datelines
  localparam int unsigned DutX = 5;
  localparam int unsigned DutY = 5;

  localparam int unsigned PortL = WnPortLocal;
  localparam int unsigned PortE = WnPortEast;
  localparam int unsigned PortW = WnPortWest;
  localparam int unsigned PortN = WnPortNorth;
  localparam int unsigned PortS = WnPortSouth;

  `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Counted on the falling edge so that every block sees one value per edge
  always @(negedge clk) cycle++;

  // --------------------------------------------------------------------------
  // Router ports
  // --------------------------------------------------------------------------

  flit_t      [WnNumPorts-1:0]                rt_in_flit     [NumNodes];
  wn_credit_t [WnNumPorts-1:0]                rt_in_credit   [NumNodes];
  flit_t      [WnNumPorts-1:0]                rt_out_flit    [NumNodes];
  wn_credit_t [WnNumPorts-1:0]                rt_out_credit  [NumNodes];
  logic       [WnNumPorts-1:0][WnCntBits-1:0] rt_out_credits [NumNodes];
  logic       [WnNumPorts-1:0][WnCntBits-1:0] rt_in_occupancy[NumNodes];

  // Testbench side of the invariant
  logic       [WnNumPorts-1:0][WnCntBits-1:0] bfm_credits    [NumNodes];
  logic       [WnNumPorts-1:0][WnCntBits-1:0] bfm_occupancy  [NumNodes];
  logic       [WnNumPorts-1:0][WnCntBits-1:0] link_flits     [NumNodes];
  logic       [WnNumPorts-1:0][WnCntBits-1:0] link_credits   [NumNodes];

  // Local VC 1: the router's credit count, read from its port, and the
  // engine model's occupancy
  logic       [ WnCntBits-1:0]                red_credits    [NumNodes];
  logic       [ WnCntBits-1:0]                red_occupancy  [NumNodes];

  // ==========================================================================
  // Single router with a model on every port
  // ==========================================================================

  // Admissions of a header that did not leave in the same cycle, per input
  longint unsigned admit_unread[WnNumPorts];

  // Cycles in which a claimed VC could take its unicast claimant, and those
  // of them in which the claimant did not ask
  longint unsigned claim_cycles = 0;
  longint unsigned claim_idle = 0;

  if (Single) begin : g_single

    always @(posedge clk) begin
      if (rst_n) begin
        for (int p = 0; p < WnNumPorts; p++) begin
          if (u_dut.va_won[p] && !u_dut.rd_spec[p]) admit_unread[p]++;
        end
      end
    end

    // A unicast claimant whose claim is older than one cycle must ask in every
    // cycle in which its claimed VC can take it. The claim's first cycle is
    // left out, because the target in use was registered before the claim.
    logic [WnNumPorts-1:0]                 claim_seen;
    logic [WnNumPorts-1:0][  WnVcBits-1:0] claim_seen_vc;
    logic [WnNumPorts-1:0][WnPortBits-1:0] claim_seen_in;
    logic [WnNumPorts-1:0][  WnVcBits-1:0] claim_seen_owner;

    always @(posedge clk) begin
      if (!rst_n) begin
        claim_seen <= '0;
      end else begin
        for (int o = 0; o < WnNumPorts; o++) begin
          int unsigned in;
          int unsigned owner;
          int unsigned vc;
          bit          room;
          in    = u_dut.u_vcalloc.claim_q[o].in;
          owner = u_dut.u_vcalloc.claim_q[o].owner;
          vc    = u_dut.u_vcalloc.claim_q[o].vc;
          if (u_dut.u_vcalloc.claim_q[o].valid && claim_seen[o] && claim_seen_vc[o] == vc &&
              claim_seen_in[o] == in && claim_seen_owner[o] == owner &&
              !u_dut.u_vcalloc.stored_info_i[in][owner].mcast &&
              u_dut.u_vcalloc.waiting[in][owner]) begin
            room = (u_dut.u_vcalloc.stored_info_i[in][owner].len == 1) ?
                u_dut.u_vcalloc.can_one_i[o][vc] : u_dut.u_vcalloc.can_max_i[o][vc];
            if (room) begin
              claim_cycles++;
              if (!u_dut.u_vcalloc.eligible[in][owner]) begin
                claim_idle++;
                tb_error($sformatf(
                         "claimant %0d.%0d idle while its claimed VC %0d of output %0d has room",
                         in,
                         owner,
                         vc,
                         o
                         ));
              end
            end
          end
          claim_seen[o]       <= u_dut.u_vcalloc.claim_q[o].valid;
          claim_seen_vc[o]    <= u_dut.u_vcalloc.claim_q[o].vc;
          claim_seen_in[o]    <= u_dut.u_vcalloc.claim_q[o].in;
          claim_seen_owner[o] <= WnVcBits'(u_dut.u_vcalloc.claim_q[o].owner);
        end
      end
    end

    wn_router #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_dut (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .my_x_i        (WnCoordBits'(DutX)),
        .my_y_i        (WnCoordBits'(DutY)),
        .harvest_i     (NoHarvest),
        .in_flit_i     (rt_in_flit[0]),
        .in_credit_o   (rt_in_credit[0]),
        .out_flit_o    (rt_out_flit[0]),
        .out_credit_i  (rt_out_credit[0]),
        .out_credits_o (rt_out_credits[0]),
        .in_occupancy_o(rt_in_occupancy[0])
    );

    logic [WnNumPorts-1:0][WnCntBits-1:0] port_red_occupancy;

    assign red_occupancy[0] = port_red_occupancy[PortL];
    if (RedVc) begin : g_red
      assign red_credits[0] = u_dut.g_red_port.u_red_port.credits_o;
    end else begin : g_no_red
      assign red_credits[0] = '0;
    end

    for (genvar p = 0; p < WnNumPorts; p++) begin : g_port

      tb_inject #(
          .Cfg   (Cfg),
          .flit_t(flit_t),
          .Index (p)
      ) u_inject (
          .clk_i    (clk),
          .rst_ni   (rst_n),
          .cur_x_i  (WnCoordBits'(DutX)),
          .cur_y_i  (WnCoordBits'(DutY)),
          .flit_o   (rt_in_flit[0][p]),
          .credit_i (rt_in_credit[0][p]),
          .credits_o(bfm_credits[0][p])
      );

      tb_receive #(
          .Cfg        (Cfg),
          .flit_t     (flit_t),
          .Index      (p),
          .NumVcs     ((p == 0) ? LocalVcs : NumVcs),
          .Depth      ((p == 0) ? EjectDepth : BufDepth),
          .ResFlits   ((p == 0) ? EjectDepth : MaxPkt),
          .SharedFlits((p == 0) ? 0 : shared_flits(Cfg)),
          .SharedVcs  ((p == 0) ? 1 : UnicastVcs),
          .RedFlits   ((p == 0) ? RedFlits : 0)
      ) u_receive (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .flit_i         (rt_out_flit[0][p]),
          .credit_o       (rt_out_credit[0][p]),
          .occupancy_o    (bfm_occupancy[0][p]),
          .red_occupancy_o(port_red_occupancy[p])
      );

      tb_monitor #(
          .Cfg   (Cfg),
          .flit_t(flit_t),
          .X     (DutX),
          .Y     (DutY),
          .Port  (p)
      ) u_monitor (
          .clk_i   (clk),
          .rst_ni  (rst_n),
          .flit_i  (rt_out_flit[0][p]),
          .credit_i(rt_out_credit[0][p])
      );

      assign link_flits[0][p]   = '0;
      assign link_credits[0][p] = '0;
    end

  end else begin : g_net

    // ==========================================================================
    // Torus of routers and links
    // ==========================================================================

    for (genvar n = 0; n < NumNodes; n++) begin : g_node
      localparam int unsigned X = n % NumX;
      localparam int unsigned Y = n / NumX;

      wn_router #(
          .Cfg   (Cfg),
          .flit_t(flit_t)
      ) u_router (
          .clk_i         (clk),
          .rst_ni        (rst_n),
          .my_x_i        (WnCoordBits'(X)),
          .my_y_i        (WnCoordBits'(Y)),
          .harvest_i     (NoHarvest),
          .in_flit_i     (rt_in_flit[n]),
          .in_credit_o   (rt_in_credit[n]),
          .out_flit_o    (rt_out_flit[n]),
          .out_credit_i  (rt_out_credit[n]),
          .out_credits_o (rt_out_credits[n]),
          .in_occupancy_o(rt_in_occupancy[n])
      );

      tb_inject #(
          .Cfg   (Cfg),
          .flit_t(flit_t),
          .Index (n)
      ) u_inject (
          .clk_i    (clk),
          .rst_ni   (rst_n),
          .cur_x_i  (WnCoordBits'(X)),
          .cur_y_i  (WnCoordBits'(Y)),
          .flit_o   (rt_in_flit[n][PortL]),
          .credit_i (rt_in_credit[n][PortL]),
          .credits_o(bfm_credits[n][PortL])
      );

      tb_receive #(
          .Cfg        (Cfg),
          .flit_t     (flit_t),
          .Index      (n),
          .NumVcs     (LocalVcs),
          .Depth      (EjectDepth),
          .ResFlits   (EjectDepth),
          .SharedFlits(0),
          .SharedVcs  (1),
          .RedFlits   (RedFlits)
      ) u_eject (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .flit_i         (rt_out_flit[n][PortL]),
          .credit_o       (rt_out_credit[n][PortL]),
          .occupancy_o    (bfm_occupancy[n][PortL]),
          .red_occupancy_o(red_occupancy[n])
      );

      if (RedVc) begin : g_red
        assign red_credits[n] = u_router.g_red_port.u_red_port.credits_o;
      end else begin : g_no_red
        assign red_credits[n] = '0;
      end

      assign link_flits[n][PortL]   = '0;
      assign link_credits[n][PortL] = '0;

      tb_monitor #(
          .Cfg   (Cfg),
          .flit_t(flit_t),
          .X     (X),
          .Y     (Y),
          .Port  (PortL)
      ) u_monitor (
          .clk_i   (clk),
          .rst_ni  (rst_n),
          .flit_i  (rt_out_flit[n][PortL]),
          .credit_i(rt_out_credit[n][PortL])
      );

      for (genvar d = 1; d < WnNumPorts; d++) begin : g_link
        localparam int unsigned NextX = (d == 1) ? (X + 1) % NumX :
                                        (d == 2) ? (X + NumX - 1) % NumX : X;
        localparam int unsigned NextY = (d == 3) ? (Y + 1) % NumY :
                                        (d == 4) ? (Y + NumY - 1) % NumY : Y;
        localparam int unsigned Next = NextY * NumX + NextX;
        localparam int unsigned Back = (d == 1) ? 2 : (d == 2) ? 1 : (d == 3) ? 4 : 3;

        assign bfm_credits[n][d]   = '0;
        assign bfm_occupancy[n][d] = '0;

        // Checks the credit of the downstream buffer where a link exists
        tb_monitor #(
            .Cfg   (Cfg),
            .flit_t(flit_t),
            .X     (X),
            .Y     (Y),
            .Port  (d)
        ) u_monitor (
            .clk_i   (clk),
            .rst_ni  (rst_n),
            .flit_i  (rt_out_flit[n][d]),
            .credit_i(port_exists(Cfg, d) ? rt_in_credit[Next][Back] : '0)
        );

        if (port_exists(Cfg, d)) begin : g_wire
          wn_link #(
              .Cfg   (Cfg),
              .flit_t(flit_t)
          ) u_link (
              .clk_i              (clk),
              .rst_ni             (rst_n),
              .in_flit_i          (rt_out_flit[n][d]),
              .out_flit_o         (rt_in_flit[Next][Back]),
              .credit_i           (rt_in_credit[Next][Back]),
              .credit_o           (rt_out_credit[n][d]),
              .flits_in_flight_o  (link_flits[n][d]),
              .credits_in_flight_o(link_credits[n][d])
          );
        end else begin : g_none
          assign rt_in_flit[n][d]    = '0;
          assign rt_out_credit[n][d] = '0;
          assign link_flits[n][d]    = '0;
          assign link_credits[n][d]  = '0;
        end
      end
    end

  end

  // ==========================================================================
  // Credit invariant
  // ==========================================================================

  function automatic int unsigned next_node(input int unsigned n, input int unsigned port);
    if (Single) return 0;
    return next_y(Cfg, n / NumX, port) * NumX + next_x(Cfg, n % NumX, port);
  endfunction

  int unsigned invariant_errors = 0;

  function automatic void invariant_fail(input string what, input int unsigned sum,
                                         input int unsigned size);
    invariant_errors++;
    tb_error($sformatf("credit invariant, %s: sum %0d, buffer %0d", what, sum, size));
  endfunction

  always @(posedge clk) begin
    int unsigned sum;
    int unsigned m;
    if (rst_n) begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        for (int unsigned p = 0; p < WnNumPorts; p++) begin
          if (!port_exists(Cfg, p) && !Single) continue;

          // Into input p of node n
          if (Single || p == PortL) begin
            sum = bfm_credits[n][p] + rt_in_occupancy[n][p] + rt_in_credit[n][p].valid;
            if (sum != BufDepth)
              invariant_fail($sformatf("node %0d input %0d", n, p), sum, BufDepth);
          end

          // Out of output p of node n. Local VC 0 and VC 1 close apart.
          if (Single || p == PortL) begin
            sum = rt_out_credits[n][p] + bfm_occupancy[n][p] + (rt_out_flit[n][p].valid &&
                  !(RedVc && p == PortL && rt_out_flit[n][p].vc != '0));
            if (sum != ((p == PortL) ? EjectDepth : BufDepth)) begin
              invariant_fail($sformatf("node %0d output %0d", n, p), sum,
                             (p == PortL) ? EjectDepth : BufDepth);
            end
            if (RedVc && p == PortL) begin
              sum = red_credits[n] + red_occupancy[n] +
                    (rt_out_flit[n][p].valid && rt_out_flit[n][p].vc != '0);
              if (sum != MaxPkt) invariant_fail($sformatf("node %0d local VC 1", n), sum, MaxPkt);
            end
          end else begin
            m = next_node(n, p);
            sum = rt_out_credits[n][p] + link_flits[n][p] + link_credits[n][p] +
                  rt_in_occupancy[m][opposite(p)];
            if (sum != BufDepth)
              invariant_fail($sformatf("link node %0d port %0d", n, p), sum, BufDepth);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  function automatic int unsigned node_of(input int unsigned x, input int unsigned y);
    return y * NumX + x;
  endfunction

  function automatic int unsigned random_len();
    int unsigned pick;
    pick = rnd_below(100);
    if (pick < 35) return 1;
    if (pick < 75) return MaxPkt;
    return 2 + rnd_below(MaxPkt - 2);
  endfunction

  // A packet at input port p of the single router must have arrived from the
  // neighbour on that side, so that side's router had it on a productive hop
  function automatic bit consistent(input int unsigned port, input int unsigned dx,
                                    input int unsigned dy);
    wn_route_t   prev;
    int unsigned px;
    int unsigned py;
    if (port == PortL) return 1'b1;
    px   = next_x(Cfg, DutX, port);
    py   = next_y(Cfg, DutY, port);
    prev = ref_route(Cfg, px, py, dx, dy);
    return prev.cand[opposite(port)];
  endfunction

  // Packet into input port p of the single router
  function automatic int unsigned single_packet(input int unsigned port, input int unsigned dx,
                                                input int unsigned dy, input int unsigned len,
                                                input bit qos);
    int unsigned id;
    if (!consistent(port, dx, dy)) begin
      tb_error($sformatf("test error: (%0d,%0d) cannot arrive on port %0d", dx, dy, port));
    end
    id = new_packet(next_x(Cfg, DutX, port), next_y(Cfg, DutY, port), dx, dy, len, qos);
    inject(port, id);
    return id;
  endfunction

  function automatic int unsigned net_packet(input int unsigned src, input int unsigned dst,
                                             input int unsigned len, input bit qos);
    int unsigned id;
    id = new_packet(src % NumX, src / NumX, dst % NumX, dst / NumX, len, qos);
    inject(src, id);
    return id;
  endfunction

  function automatic void dump_outstanding();
    int unsigned shown;
    shown = 0;
    foreach (db[id]) begin
      if (!db[id].delivered && shown < 10) begin
        $display("  outstanding %0d: (%0d,%0d)->(%0d,%0d) len %0d started %0b hops %0d", id,
                 db[id].src_x, db[id].src_y, db[id].dst_x, db[id].dst_y, db[id].len,
                 db[id].started, db[id].hops);
        shown++;
      end
    end
  endfunction

  // Run until every packet is out or nothing has moved for a while
  task automatic run_until_done(input int unsigned watchdog, input bit vary = 1'b0);
    last_progress = cycle;
    while (outstanding > 0) begin
      @(negedge clk);
      if (vary && cycle % 400 == 0) begin
        for (int unsigned i = 0; i < TbMaxBfm; i++) begin
          drain_pct[i] = chance(10) ? 0 : 30 + rnd_below(71);
          send_pct[i]  = chance(50) ? 100 : 40 + rnd_below(61);
        end
      end
      if (cycle - last_progress > watchdog) begin
        tb_error(
            $sformatf(
            "watchdog: no packet delivered for %0d cycles, %0d outstanding", watchdog, outstanding
            ));
        dump_outstanding();
        return;
      end
    end
  endtask

  task automatic wait_out(input int unsigned id, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !db[id].delivered; i++) @(negedge clk);
  endtask

  task automatic wait_started(input int unsigned id, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !db[id].started; i++) @(negedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Everything returned: full credits and empty buffers
  task automatic check_quiet();
    bit busy;
    for (int unsigned i = 0; i < 2000; i++) begin
      busy = 1'b0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        for (int unsigned p = 0; p < WnNumPorts; p++) if (bfm_occupancy[n][p] != 0) busy = 1'b1;
      end
      if (!busy) break;
      idle(1);
    end
    idle(4 * CreditLoop + 10);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      for (int unsigned p = 0; p < WnNumPorts; p++) begin
        if (!Single && !port_exists(Cfg, p)) continue;
        if (rt_in_occupancy[n][p] != 0) begin
          tb_error($sformatf("idle: node %0d input %0d occupancy %0d", n, p, rt_in_occupancy[n][p]
                   ));
        end
        if (rt_out_credits[n][p] != ((p == PortL) ? EjectDepth : BufDepth)) begin
          tb_error($sformatf(
                   "idle: node %0d output %0d holds %0d credits", n, p, rt_out_credits[n][p]));
        end
        if (RedVc && p == PortL && red_credits[n] != MaxPkt) begin
          tb_error($sformatf("idle: node %0d local VC 1 holds %0d credits", n, red_credits[n]));
        end
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Random uniform traffic at saturation
  // --------------------------------------------------------------------------

  task automatic test_random(input int unsigned packets);
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1 + rnd_below(3);
    queue_random(packets);
    run_until_done(4000, 1'b1);
    $display("random: headers on adaptive VCs %0d, on escape VCs %0d (minus VC1 flits %0d)",
             adaptive_heads, escape_heads, esc_vc1_minus);
    for (int unsigned i = 0; i < TbMaxBfm; i++) drain_pct[i] = 100;
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Zero-load latency, one packet at a time
  // --------------------------------------------------------------------------

  task automatic test_latency();
    int unsigned id;
    int unsigned hops;
    int unsigned len;
    longint      head_expect;
    longint      head_seen;
    longint      tail_seen;
    int unsigned bad;
    bad = 0;
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1;
    for (int unsigned s = 0; s < NumNodes; s++) begin
      // Every pair up to 3x3, every fifth source beyond
      if (NumNodes > 9 && s % 5 != 0) continue;
      for (int unsigned d = 0; d < NumNodes; d++) begin
        len  = ((s + d) % 2 == 0) ? MaxPkt : 1;
        id   = net_packet(s, d, len, 1'b0);
        hops = min_hops(Cfg, s % NumX, s / NumX, d % NumX, d / NumX);
        wait_out(id, 500);
        if (!db[id].delivered) begin
          tb_error($sformatf("latency: packet %0d node %0d to %0d not delivered", id, s, d));
          return;
        end
        head_expect = 3 * (hops + 1) + Cfg.link_stages * hops;
        head_seen   = db[id].t_head_out - db[id].t_head_in;
        tail_seen   = db[id].t_tail_out - db[id].t_head_out;
        if (head_seen != head_expect || tail_seen != len - 1) begin
          bad++;
          tb_error($sformatf(
                   "latency: node %0d to %0d, %0d links, len %0d: header %0d cycles (expected %0d), tail %0d after header (expected %0d)",
                   s,
                   d,
                   hops,
                   len,
                   head_seen,
                   head_expect,
                   tail_seen,
                   len - 1
                   ));
        end
        idle(2 * CreditLoop);
      end
    end
    $display("latency: %0d off the zero-load figure", bad);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Ring with every node sending to offsets -3 and -4
  // --------------------------------------------------------------------------

  task automatic test_ring_escape(input int unsigned packets);
    int unsigned size;
    int unsigned dst;
    size = NumNodes;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      for (int unsigned k = 0; k < packets; k++) begin
        dst = (n + size - ((k % 2 == 0) ? 3 : 4)) % size;
        void'(net_packet(n, dst, (k % 8 == 7) ? 1 : MaxPkt, 1'b0));
      end
    end
    run_until_done(3000);
    $display("ring: escape flits plus %0d minus %0d (VC1 %0d), headers adaptive %0d escape %0d",
             esc_flits_plus, esc_flits_minus, esc_vc1_minus, adaptive_heads, escape_heads);
    if (esc_flits_minus == 0 || esc_vc1_minus == 0) begin
      tb_error("ring: minus-direction escape VC1 never used, so the test did not saturate");
    end
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Every node into one ejection port
  // --------------------------------------------------------------------------

  task automatic test_hotspot(input int unsigned packets);
    int unsigned hot;
    int unsigned ids   [$];
    longint      first;
    longint      last;
    longint      flits;
    int unsigned count;
    real         rate;
    hot = node_of(NumX / 2, NumY / 2);
    for (int unsigned k = 0; k < packets; k++) begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (n != hot) ids.push_back(net_packet(n, hot, MaxPkt, chance(20)));
      end
    end
    run_until_done(3000);

    // Measured over the middle of the run, where the port is backlogged
    ids.sort() with (db[item].t_head_out);
    first = db[ids[ids.size()/5]].t_head_out;
    last  = db[ids[ids.size()*4/5]].t_tail_out;
    flits = 0;
    count = 0;
    foreach (ids[i]) begin
      if (db[ids[i]].t_head_out >= first && db[ids[i]].t_tail_out <= last) begin
        flits += db[ids[i]].len;
        count++;
      end
    end
    rate = real'(flits) / real'(last - first + 1);
    $display("hotspot: %0d flits ejected in %0d cycles, %0.3f flits per cycle", flits,
             last - first + 1, rate);

    // The ejection VC is free again in the cycle after its tail wins the
    // switch, so a backlogged port ejects without a gap. A gap means the
    // release or the credit loop limits ejection.
    if (last - first + 1 > flits + CreditLoop) begin
      tb_error($sformatf(
               "hotspot: %0d cycles for %0d flits in %0d packets", last - first + 1, flits, count));
    end
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Two headers race for the last shared packet of one output
  // --------------------------------------------------------------------------

  task automatic test_race(input bit swap, input int unsigned len);
    int unsigned held;
    int unsigned fill   [$];
    int unsigned left;
    int unsigned part;
    int unsigned first;
    int unsigned second;
    int unsigned port_a;
    int unsigned port_b;
    port_a           = swap ? PortL : PortS;
    port_b           = swap ? PortS : PortL;

    // East neighbour returns no credits while the space is set up
    drain_pct[PortE] = 0;

    // Adaptive VC held busy by a packet without its tail
    held             = single_packet(PortW, 6, 5, MaxPkt, 1'b0);
    db[held].hold_at = MaxPkt - 1;
    db[held].hold    = 1'b1;
    idle(30);

    // Escape VC0 and VC1 reservations, then shared space on VC0 until only
    // len flits are left
    fill.push_back(single_packet(PortN, 6, 5, MaxPkt, 1'b0));
    idle(30);
    fill.push_back(single_packet(PortN, 0, 5, MaxPkt, 1'b0));
    idle(30);
    left = shared_flits(Cfg) - len;
    while (left > 0) begin
      part = (left > MaxPkt) ? MaxPkt : left;
      fill.push_back(single_packet(PortN, 6, 5, part, 1'b0));
      left -= part;
      idle(30);
    end
    foreach (fill[i]) begin
      if (!db[fill[i]].delivered) tb_error($sformatf("race: fill packet %0d held back", i));
    end

    // Both headers enter in the same cycle, for VC0 and VC1 of east
    paused[port_a] = 1'b1;
    paused[port_b] = 1'b1;
    first          = single_packet(port_a, 6, 5, len, 1'b0);
    second         = single_packet(port_b, 0, 5, len, 1'b0);
    idle(10);
    paused[port_a] = 1'b0;
    paused[port_b] = 1'b0;
    idle(40);
    if (db[first].t_head_in != db[second].t_head_in) begin
      tb_error("race: headers did not enter in the same cycle");
    end
    if (db[first].started && db[second].started) begin
      tb_error($sformatf("race: both %0d-flit packets admitted into %0d shared flits", len, len));
    end else if (!db[first].started && !db[second].started && (len == 1 || len == MaxPkt)) begin
      // Admission flags exist for one-flit and maximum-size packets only, so
      // a packet of another length may wait for room for a maximum-size one
      tb_error($sformatf("race: neither %0d-flit packet admitted although one fits", len));
    end

    drain_pct[PortE] = 100;
    db[held].hold    = 1'b0;
    run_until_done(1000);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Body flits of a low-priority packet against high-priority headers
  // --------------------------------------------------------------------------

  task automatic test_priority_body();
    int unsigned slow;
    longint      release_cycle;
    longint      bound;
    longint      seen;

    slow             = single_packet(PortW, 6, 5, MaxPkt, 1'b0);
    db[slow].hold_at = 1;
    db[slow].hold    = 1'b1;
    idle(20);
    if (!db[slow].started) tb_error("priority: low-priority header not sent at zero load");

    for (int unsigned k = 0; k < 40; k++) begin
      void'(single_packet(PortN, (k % 2) ? 0 : 6, 5, MaxPkt, 1'b1));
      void'(single_packet(PortS, (k % 2) ? 6 : 0, 5, MaxPkt, 1'b1));
      void'(single_packet(PortL, (k % 2) ? 0 : 6, 5, MaxPkt, 1'b1));
    end
    idle(40);

    release_cycle = cycle;
    db[slow].hold = 1'b0;
    wait_out(slow, 1000);
    bound = 4 + (WnNumPorts - 1) * MaxPkt;
    seen  = db[slow].t_tail_out - release_cycle;
    $display("priority: held packet finished %0d cycles after release, bound %0d", seen, bound);
    if (!db[slow].delivered || seen > bound) begin
      tb_error($sformatf(
               "priority: held packet took %0d cycles after release, bound %0d", seen, bound));
    end
    run_until_done(2000);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // High priority first, then age against a high-priority stream
  // --------------------------------------------------------------------------

  task automatic test_priority_head();
    int unsigned low_port [4] = '{PortW, PortN, PortS, PortL};
    int unsigned high_port[4] = '{PortN, PortW, PortL, PortS};
    int unsigned low;
    int unsigned high;
    int unsigned slow;
    longint      bound;
    longint      seen;

    for (int unsigned t = 0; t < 4; t++) begin
      paused[low_port[t]]  = 1'b1;
      paused[high_port[t]] = 1'b1;
      low                  = single_packet(low_port[t], 6, 5, MaxPkt, 1'b0);
      high                 = single_packet(high_port[t], 6, 5, MaxPkt, 1'b1);
      idle(5);
      paused[low_port[t]]  = 1'b0;
      paused[high_port[t]] = 1'b0;
      wait_out(low, 200);
      wait_out(high, 200);
      if (db[low].t_head_in != db[high].t_head_in) begin
        tb_error("priority: headers did not enter in the same cycle");
      end
      if (!(db[high].t_head_out < db[low].t_head_out)) begin
        tb_error($sformatf(
                 "priority: high-priority header from port %0d left at %0d, low-priority from port %0d at %0d",
                 high_port[t],
                 db[high].t_head_out,
                 low_port[t],
                 db[low].t_head_out
                 ));
      end
      idle(20);
    end

    // Age lets a low-priority header through a saturating high-priority stream
    for (int unsigned k = 0; k < 60; k++) begin
      void'(single_packet(PortN, (k % 2) ? 0 : 6, 5, MaxPkt, 1'b1));
      void'(single_packet(PortS, (k % 2) ? 6 : 0, 5, MaxPkt, 1'b1));
      void'(single_packet(PortL, (k % 3) ? 0 : 6, 5, MaxPkt, 1'b1));
    end
    idle(60);
    slow = single_packet(PortW, 6, 5, MaxPkt, 1'b0);
    wait_started(slow, 1500);
    bound = 3 + (2 ** WnAgeBits) + (WnNumPorts - 1) * (MaxPkt + CreditLoop);
    seen  = db[slow].t_head_out - db[slow].t_head_in;
    $display("priority: low-priority header waited %0d cycles, bound %0d, %0d still queued", seen,
             bound, outstanding);
    if (!db[slow].started || seen > bound) begin
      tb_error($sformatf("priority: low-priority header took %0d cycles, bound %0d", seen, bound));
    end
    run_until_done(2000);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Back-to-back streams, with and without contention
  // --------------------------------------------------------------------------

  task automatic check_stream(input int unsigned ids[$], input string what,
                              input bit first_zero_load);
    int unsigned gaps;
    longint      span;
    gaps = 0;
    foreach (ids[i]) begin
      span = db[ids[i]].t_tail_out - db[ids[i]].t_head_out;
      if (span != db[ids[i]].len - 1) gaps++;
    end
    if (gaps > 0) tb_error($sformatf("%s: %0d packets not contiguous at the output", what, gaps));
    if (first_zero_load && db[ids[0]].t_head_out - db[ids[0]].t_head_in != 3) begin
      tb_error($sformatf(
               "%s: first header took %0d cycles through the router, expected 3",
               what,
               db[ids[0]].t_head_out - db[ids[0]].t_head_in
               ));
    end
    span = db[ids[$]].t_tail_out - db[ids[0]].t_head_out + 1;
    $display("%s: %0d packets, %0d flits in %0d output cycles", what, ids.size(),
             ids.size() * db[ids[0]].len, span);
  endtask

  task automatic test_stream();
    int unsigned ids  [WnNumPorts]                                                [$];
    int unsigned dst_x[WnNumPorts] = '{5, 4, 6, 5, 5};
    int unsigned dst_y[WnNumPorts] = '{5, 5, 5, 4, 6};
    string       name [WnNumPorts] = '{"local", "east", "west", "north", "south"};

    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1;

    // One stream, west to east
    for (int unsigned k = 0; k < 20; k++)
      ids[PortW].push_back(single_packet(PortW, 6, 5, MaxPkt, 0));
    run_until_done(1000);
    check_stream(ids[PortW], "stream west to east", 1'b1);
    ids[PortW].delete();
    idle(20);

    // Five streams through disjoint outputs at once
    for (int unsigned k = 0; k < 20; k++) begin
      for (int unsigned p = 0; p < WnNumPorts; p++) begin
        ids[p].push_back(single_packet(p, dst_x[p], dst_y[p], MaxPkt, 0));
      end
    end
    run_until_done(1000);
    for (int unsigned p = 0; p < WnNumPorts; p++) begin
      check_stream(ids[p], $sformatf("stream from %s", name[p]), 1'b1);
      ids[p].delete();
    end
    idle(20);

    // Four inputs into one output, checked flit by flit
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 2;
    for (int unsigned k = 0; k < 30; k++) begin
      void'(single_packet(PortW, 6, 5, random_len(), chance(20)));
      void'(single_packet(PortN, (k % 2) ? 0 : 6, 5, random_len(), chance(20)));
      void'(single_packet(PortS, (k % 3) ? 6 : 0, 5, random_len(), chance(20)));
      void'(single_packet(PortL, 6, 5, random_len(), chance(20)));
    end
    drain_pct[PortE] = 70;
    run_until_done(2000);
    drain_pct[PortE] = 100;
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Full-size packet against one-flit packets at a slow ejection port
  // --------------------------------------------------------------------------

  task automatic test_starve(input int unsigned out_port);
    int unsigned big;
    int unsigned dx;
    int unsigned space;
    longint      bound;
    longint      seen;

    // Ejection, or east where the full-size packet may take any unicast VC
    dx                     = (out_port == PortL) ? DutX : DutX + 1;
    space                  = (out_port == PortL) ? EjectDepth : BufDepth;
    drain_period[out_port] = 2;
    for (int unsigned k = 0; k < 400; k++) begin
      if (out_port == PortL) void'(single_packet(PortE, dx, DutY, 1, 1'b0));
      void'(single_packet(PortN, dx, DutY, 1, 1'b0));
      void'(single_packet(PortS, dx, DutY, 1, 1'b0));
      if (out_port != PortL) void'(single_packet(PortL, dx, DutY, 1, 1'b0));
    end
    idle(60);
    big = single_packet(PortW, dx, DutY, MaxPkt, 1'b0);
    wait_started(big, 3000);
    bound = 3 + (2 ** WnAgeBits) + 2 * space + 2 * CreditLoop;
    seen  = db[big].t_head_out - db[big].t_head_in;
    $display("starvation at port %0d: full-size header waited %0d cycles, bound %0d, %0d queued",
             out_port, seen, bound, outstanding);
    $display("claimed VC able to take its claimant in %0d cycles, claimant idle in %0d",
             claim_cycles, claim_idle);
    if (!db[big].started || seen > bound) begin
      tb_error($sformatf(
               "starvation at port %0d: full-size packet admitted after %0d cycles, bound %0d",
               out_port,
               seen,
               bound
               ));
    end
    run_until_done(3000);
    drain_period[out_port] = 0;
    check_quiet();
  endtask

  // Full-size packets against one-flit packets at a slow east output, in
  // rounds of different drain patterns. With two escape pairs a claimant can
  // see the other pair's VC of its parity open in one cycle and taken in the
  // next, while its claimed VC can take it. The claimant monitor of the
  // single router fails any cycle in which the claimant then does not ask.
  task automatic test_claim(input int unsigned rounds);
    longint unsigned cycles_before;
    cycles_before = claim_cycles;
    for (int unsigned r = 0; r < rounds; r++) begin
      if (r % 3 == 2) begin
        drain_period[PortE] = 0;
        drain_pct[PortE]    = 30 + rnd_below(30);
      end else begin
        drain_period[PortE] = 2 + r % 3;
      end
      for (int unsigned k = 0; k < 150; k++) begin
        void'(single_packet(PortL, DutX + 1, DutY, 1, 1'b0));
        void'(single_packet(PortN, DutX + 1, DutY, (k % 7 == 3) ? MaxPkt : 1, 1'b0));
        void'(single_packet(PortS, DutX + 1, DutY, 1, 1'b0));
      end
      idle(40);
      for (int unsigned k = 0; k < 3; k++) begin
        void'(single_packet(PortW, DutX + 1, DutY, MaxPkt, 1'b0));
      end
      run_until_done(5000);
      drain_period[PortE] = 0;
      drain_pct[PortE]    = 100;
      idle(20);
    end
    $display("claim: claimed VC able to take its claimant in %0d cycles, claimant idle in %0d",
             claim_cycles - cycles_before, claim_idle);
    if (claim_cycles == cycles_before) tb_error("claim: no claimant was seen with room on its VC");
    check_quiet();
  endtask

  // A full-size multicast copy whose only branch ejects here, against
  // one-flit unicast packets at a slow ejection port
  task automatic test_mc_starve();
    wn_route_t   route;
    int unsigned big;
    longint      bound;
    longint      seen;
    drain_period[PortL] = 2;
    for (int unsigned k = 0; k < 400; k++) begin
      void'(single_packet(PortE, DutX, DutY, 1, 1'b0));
      void'(single_packet(PortN, DutX, DutY, 1, 1'b0));
      void'(single_packet(PortS, DutX, DutY, 1, 1'b0));
    end
    idle(60);
    route = mc_route_of(WnNumPorts'(1) << PortL);
    big   = new_mc_packet(DutX - 1, DutY, route, MaxPkt, 1'b0);
    inject(PortW, big);
    wait_started(big, 3000);
    bound = 3 + (2 ** WnAgeBits) + 2 * EjectDepth + 2 * CreditLoop;
    seen  = db[big].t_head_out - db[big].t_head_in;
    $display("multicast starvation at ejection: header waited %0d cycles, bound %0d, %0d queued",
             seen, bound, outstanding);
    if (!db[big].started || seen > bound) begin
      tb_error($sformatf(
               "multicast starvation at ejection: admitted after %0d cycles, bound %0d", seen, bound
               ));
    end
    run_until_done(3000);
    drain_period[PortL] = 0;
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Header admitted while its input reads another packet
  // --------------------------------------------------------------------------

  // Three inputs share the output towards (5,4), so the first west packet
  // backs up in the west input buffer and keeps its reads. The west header
  // behind it on another VC is then admitted east and waits with its VC
  // until the input reads it. It must be admitted once and delivered once,
  // which the router's assertions and the receivers check.
  task automatic test_admit_hold();
    int unsigned     first;
    int unsigned     second;
    longint unsigned start_count;

    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 2;
    start_count = admit_unread[PortW];
    for (int unsigned k = 0; k < 12; k++) begin
      void'(single_packet(PortL, 5, 4, MaxPkt, 1'b0));
      void'(single_packet(PortE, 5, 4, MaxPkt, 1'b0));
      first  = single_packet(PortW, 5, 4, MaxPkt, 1'b0);
      second = single_packet(PortW, 6, 5, 1 + k % MaxPkt, k % 3 == 0);
      wait_out(first, 500);
      wait_out(second, 500);
      if (!db[first].delivered || !db[second].delivered) begin
        tb_error($sformatf("admit_hold: round %0d not delivered", k));
      end
      idle(5);
    end
    $display("admit_hold: %0d admissions of a west header that waited for the switch",
             admit_unread[PortW] - start_count);
    if (admit_unread[PortW] == start_count) begin
      tb_error("admit_hold: no header was admitted while its input read another packet");
    end
    run_until_done(2000);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // One-flit packets back to back on one downstream VC
  // --------------------------------------------------------------------------

  // Each header is admitted and wins the switch in one cycle, so its VC is
  // admitted and released on the same edge
  task automatic test_one_flit_train();
    int unsigned ids           [$];
    int unsigned escape_before;
    int unsigned gaps;
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1;
    escape_before = escape_heads;
    for (int unsigned k = 0; k < 40; k++) begin
      ids.push_back(single_packet(PortW, DutX + 1, DutY, 1, 1'b0));
      db[ids[$]].vc_hint = 0;
    end
    run_until_done(500);

    gaps = 0;
    for (int unsigned k = 1; k < ids.size(); k++) begin
      if (db[ids[k]].t_head_in == db[ids[k-1]].t_head_in + 1 &&
          db[ids[k]].t_head_out != db[ids[k-1]].t_head_out + 1) begin
        gaps++;
      end
    end
    $display("one-flit train: %0d packets in %0d output cycles, %0d gaps, %0d on escape VCs",
             ids.size(), db[ids[$]].t_head_out - db[ids[0]].t_head_out + 1, gaps,
             escape_heads - escape_before);
    if (escape_heads != escape_before) begin
      tb_error($sformatf(
               "one-flit train: %0d packets left the adaptive VC", escape_heads - escape_before));
    end
    if (gaps > 0) tb_error($sformatf("one-flit train: %0d gaps on the output VC", gaps));
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Multicast re-reads against a unicast VC of the same input
  // --------------------------------------------------------------------------

  // Reads of the input are seen as the output cycles that carry its flits,
  // because every output is the same number of stages after the read.
  function automatic int unsigned reads_between(input int unsigned id, input longint from,
                                                input longint upto, input bit body_only = 1'b0);
    longint seen[$];
    foreach (flit_out_log[k]) begin
      if (body_only && flit_out_log[k].idx == db[id].len - 1) continue;
      if (flit_out_log[k].id == id && flit_out_log[k].cycle >= from &&
          flit_out_log[k].cycle < upto && !(flit_out_log[k].cycle inside {seen})) begin
        seen.push_back(flit_out_log[k].cycle);
      end
    end
    return seen.size();
  endfunction

  // The multicast copy reads all but its tail for its east branch, then its
  // north, south and local branches get their VCs some cycles apart and
  // re-read from the header. Those re-reads run past MaxPkt without a tail,
  // so the unicast VC waiting behind them relies on the read cap.
  task automatic test_mc_order();
    localparam int unsigned ZeroLoad = 3;
    int unsigned blocked_ports[3] = '{PortN, PortS, PortL};
    wn_route_t   route;
    int unsigned turn;
    int unsigned filler;
    int unsigned mc;
    int unsigned uc;
    longint      ready_at;
    longint      left_at;
    int unsigned worst;
    int unsigned blocked;
    int unsigned untailed;

    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 3;

    // A two-flit packet puts the adaptive VC of the west input behind the
    // multicast VCs, because its tail is read while it holds its VC
    turn             = single_packet(PortW, DutX + 1, DutY, 2, 1'b0);
    db[turn].vc_hint = 0;
    wait_out(turn, 100);

    // North, south and local get no credit back and have no room for the
    // copy: multicast VCs of parity 0 full, ejection buffer full
    route       = '0;
    route.mc_vc = '0;
    foreach (blocked_ports[k]) drain_pct[blocked_ports[k]] = 0;
    for (int unsigned k = 0; k < 2; k++) begin
      route.cand = WnNumPorts'(1) << blocked_ports[k];
      filler     = new_mc_packet(DutX + 1, DutY, route, MaxPkt, 1'b0);
      inject(PortE, filler);
      wait_out(filler, 200);
      if (!db[filler].delivered) tb_error("multicast order: filler not delivered");
    end
    for (int unsigned k = 0; k < EjectDepth / MaxPkt; k++) begin
      filler = single_packet(PortE, DutX, DutY, MaxPkt, 1'b0);
      wait_out(filler, 200);
      if (!db[filler].delivered) tb_error("multicast order: ejection filler not delivered");
    end

    // Unicast packet that holds its east VC, body held back
    uc             = single_packet(PortW, DutX + 1, DutY, MaxPkt, 1'b0);
    db[uc].vc_hint = 0;
    db[uc].hold_at = 1;
    db[uc].hold    = 1'b1;
    wait_started(uc, 100);

    // Multicast copy to every output but west, tail held back
    route.cand     = 5'b11111 & ~(WnNumPorts'(1) << PortW);
    mc             = new_mc_packet(DutX - 1, DutY, route, MaxPkt, 1'b0);
    db[mc].vc_hint = UnicastVcs;
    db[mc].hold_at = MaxPkt - 1;
    db[mc].hold    = 1'b1;
    inject(PortW, mc);
    idle(40);
    if (db[mc].branch_started != (WnNumPorts'(1) << PortE)) begin
      tb_error($sformatf(
               "multicast order: branches %b started, expected east only", db[mc].branch_started));
    end

    // Free the blocked outputs one after another, and release the unicast
    // body once the re-reads have begun
    trace_flits = 1'b1;
    foreach (blocked_ports[k]) begin
      drain_pct[blocked_ports[k]] = 100;
      idle(6);
    end
    wait (db[mc].branch_started[PortN]);
    db[uc].hold = 1'b0;
    wait_out(uc, 300);
    idle(20);
    db[mc].hold = 1'b0;
    run_until_done(1000);
    trace_flits = 1'b0;

    // For each unicast flit, the multicast reads while it waited
    worst       = 0;
    foreach (flit_in_log[k]) begin
      if (flit_in_log[k].id != uc) continue;
      ready_at = flit_in_log[k].cycle + ZeroLoad;
      left_at  = -1;
      foreach (flit_out_log[j]) begin
        if (flit_out_log[j].id == uc && flit_out_log[j].idx == flit_in_log[k].idx) begin
          left_at = flit_out_log[j].cycle;
        end
      end
      if (left_at < 0) begin
        tb_error($sformatf("multicast order: unicast flit %0d not seen", flit_in_log[k].idx));
        continue;
      end
      blocked = reads_between(mc, ready_at, left_at);
      if (blocked > worst) worst = blocked;
    end
    untailed = reads_between(mc, 0, cycle + 1, 1'b1);
    if (verbose) begin
      foreach (flit_out_log[k]) begin
        $display("out %0d id %0d idx %0d", flit_out_log[k].cycle, flit_out_log[k].id,
                 flit_out_log[k].idx);
      end
      foreach (flit_in_log[k]) begin
        $display("in %0d id %0d idx %0d", flit_in_log[k].cycle, flit_in_log[k].id,
                 flit_in_log[k].idx);
      end
    end
    $display(
        "multicast order: %0d traced multicast reads without a tail, at most %0d ahead of one unicast flit, cap %0d",
        untailed, worst, MaxPkt);
    if (untailed <= MaxPkt) begin
      tb_error(
          $sformatf(
          "multicast order: only %0d reads without a tail, so the cap was not reached", untailed));
    end
    if (worst > MaxPkt) begin
      tb_error(
          $sformatf(
          "multicast order: %0d multicast reads ahead of one unicast flit, cap %0d", worst, MaxPkt
          ));
    end
    flit_in_log.delete();
    flit_out_log.delete();
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic, then traffic from the first cycle after it
  // --------------------------------------------------------------------------

  task automatic queue_random(input int unsigned packets);
    int unsigned dst;
    int unsigned dx;
    int unsigned dy;
    if (Single) begin
      for (int unsigned p = 0; p < WnNumPorts; p++) begin
        for (int unsigned k = 0; k < packets; k++) begin
          do begin
            dx = rnd_below(NumX);
            dy = rnd_below(NumY);
          end while (!consistent(
              p, dx, dy
          ));
          void'(single_packet(p, dx, dy, random_len(), chance(20)));
        end
      end
    end else begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        for (int unsigned k = 0; k < packets; k++) begin
          dst = rnd_below(NumNodes);
          void'(net_packet(n, dst, random_len(), chance(20)));
        end
      end
    end
  endtask

  task automatic test_reset(input int unsigned packets);
    for (int unsigned round = 0; round < 3; round++) begin
      queue_random(packets);
      idle(150 + rnd_below(200));
      #2 rst_n = 1'b0;
      drop_all();
      idle(3);
      rst_n = 1'b1;
      queue_random(packets / 4);
      run_until_done(4000);
      check_quiet();
    end
  endtask

  // --------------------------------------------------------------------------
  // Multicast branches held by one output that never frees space
  // --------------------------------------------------------------------------

  function automatic wn_route_t mc_route_of(input logic [WnNumPorts-1:0] branches);
    wn_route_t route;
    route       = '0;
    route.cand  = branches;
    route.mc_vc = WnNumPorts'(rnd()) >> 1;
    return route;
  endfunction

  // A unicast packet from one input to an output other than avoid
  function automatic void unicast_avoiding(input int unsigned avoid);
    int unsigned port;
    int unsigned dx;
    int unsigned dy;
    wn_route_t   route;
    do begin
      port  = rnd_below(WnNumPorts);
      dx    = rnd_below(NumX);
      dy    = rnd_below(NumY);
      route = ref_route(Cfg, DutX, DutY, dx, dy);
    end while (!consistent(
        port, dx, dy
    ) || route.cand[avoid]);
    void'(single_packet(port, dx, dy, random_len(), chance(20)));
  endfunction

  task automatic test_mc_block(input int unsigned blocked, input int unsigned hold);
    logic        [WnNumPorts-1:0] others;
    wn_route_t                    route;
    int unsigned                  fillers;
    int unsigned                  id;
    int unsigned                  stalled [$];
    int unsigned                  rest    [$];
    int unsigned                  bad;

    // Fill the blocked output: every multicast VC of one parity, or the
    // ejection buffer, taken by packets that are never credited back
    drain_pct[blocked] = 0;
    others             = 5'b11111 & ~(WnNumPorts'(1) << blocked) & ~(WnNumPorts'(1) << PortW);
    fillers            = (blocked == PortL) ? EjectDepth / MaxPkt : Cfg.vc_mcast;
    route              = mc_route_of((WnNumPorts'(1) << blocked) | (WnNumPorts'(1) << PortN));
    for (int unsigned k = 0; k < fillers; k++) begin
      id = new_mc_packet(DutX - 1, DutY, route, MaxPkt, 1'b0);
      inject(PortW, id);
      wait_out(id, 500);
      if (!db[id].delivered) tb_error($sformatf("multicast block: filler %0d not delivered", k));
    end

    // Two copies that need the blocked output, and other traffic
    for (int unsigned k = 0; k < 2; k++) begin
      id = new_mc_packet(
          DutX - 1,
          DutY,
          '{
              mc_vc: route.mc_vc,
              cand: others | (WnNumPorts'(1) << blocked),
              esc_port: WnPortLocal,
              esc_vc: 1'b0
          },
          k == 0 ? MaxPkt : 1,
          1'b0
      );
      inject(PortW, id);
      stalled.push_back(id);
    end
    for (int unsigned k = 0; k < 60; k++) begin
      if (k % 3 == 0) begin
        id = new_mc_packet(
            DutX,
            DutY + 1,
            mc_route_of(
                5'b11111 & ~(WnNumPorts'(1) << blocked) & ~(WnNumPorts'(1) << PortN)
            ),
            random_len(),
            chance(
                20)
        );
        inject(PortN, id);
        rest.push_back(id);
      end
      unicast_avoiding(blocked);
    end

    // Everything but the blocked branches completes while they wait
    for (int unsigned t = 0; t < hold; t += 100) idle(100);
    bad = 0;
    foreach (db[n]) begin
      if (db[n].lost || db[n].delivered) continue;
      if (n inside {stalled}) continue;
      bad++;
      if (bad < 5) tb_error($sformatf("multicast block: packet %0d held by the blocked output", n));
    end
    foreach (stalled[k]) begin
      if (db[stalled[k]].branch_started[blocked]) begin
        tb_error($sformatf("multicast block: copy %0d reached the full output", k));
      end
      if (db[stalled[k]].branch_done != others) begin
        tb_error($sformatf(
                 "multicast block: copy %0d finished branches %b, expected %b",
                 k,
                 db[stalled[k]].branch_done,
                 others
                 ));
      end
    end
    $display("multicast block at port %0d: after %0d cycles %0d packets delivered, %0d held",
             blocked, hold, delivered_count, outstanding);

    // The blocked output drains, and every copy completes exactly once
    drain_pct[blocked] = 100;
    run_until_done(4000);
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Random multicast mixed with unicast
  // --------------------------------------------------------------------------

  task automatic test_mc_random(input int unsigned packets);
    logic        [WnNumPorts-1:0] branches;
    int unsigned                  id;
    int unsigned                  dx;
    int unsigned                  dy;
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1 + rnd_below(3);
    for (int unsigned p = 0; p < WnNumPorts; p++) begin
      for (int unsigned k = 0; k < packets; k++) begin
        if (chance(40)) begin
          do branches = WnNumPorts'(rnd()) & ~(WnNumPorts'(1) << p); while (branches == '0);
          id = new_mc_packet(
              next_x(
                  Cfg, DutX, p
              ),
              next_y(
                  Cfg, DutY, p
              ),
              mc_route_of(
                  branches
              ),
              random_len(),
              chance(
                  20)
          );
          inject(p, id);
        end else begin
          do begin
            dx = rnd_below(NumX);
            dy = rnd_below(NumY);
          end while (!consistent(
              p, dx, dy
          ));
          void'(single_packet(p, dx, dy, random_len(), chance(20)));
        end
      end
    end
    run_until_done(4000, 1'b1);
    $display("multicast random: %0d branch headers", mc_branch_heads);
    for (int unsigned i = 0; i < TbMaxBfm; i++) drain_pct[i] = 100;
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Multicast trees in a torus, mixed with unicast
  // --------------------------------------------------------------------------

  // Copies of one destination set from node src, as the source port would
  // send them, each checked against its tree at every ejection
  task automatic send_mc_set(input int unsigned src, input tb_mctree_ref_pkg::tile_set_t set,
                             input int unsigned len = 0);
    tb_mctree_ref_pkg::geom_t   geom;
    tb_mctree_ref_pkg::copy_t   copies[$];
    tb_mctree_ref_pkg::mc_hdr_t hdr;
    int                         links [string];
    int unsigned                id;
    int unsigned                xs;
    int unsigned                ys;
    geom.size_x = NumX;
    geom.size_y = NumY;
    geom.fit    = mc_rows_fit(Cfg);
    geom.off_x  = '0;
    geom.off_y  = '0;
    xs          = src % NumX;
    ys          = src / NumX;
    tb_mctree_ref_pkg::make_copies(geom, set, xs, ys, copies);
    foreach (copies[c]) begin
      hdr.mc.kind = copies[c].north ? WnMcTrunkPlus : WnMcTrunkMinus;
      hdr.mc.band = 4'(copies[c].band);
      hdr.mc.rows = 5'(copies[c].rows);
      hdr.map = copies[c].map;
      hdr.dst_x = copies[c].dst_x;
      hdr.dst_y = copies[c].dst_y;
      id = new_packet(xs, ys, copies[c].dst_x, copies[c].dst_y, (len == 0) ? random_len() : len,
                      chance(20));
      db[id].ptype = mc_ptype();
      db[id].mcast = 1'b1;
      db[id].mc = hdr.mc;
      db[id].mc_map = copies[c].map;
      db[id].mc_route = tb_mctree_ref_pkg::hop_route(geom, xs, ys, hdr);
      foreach (copies[c].row_y[j]) begin
        for (int unsigned x = 0; x < NumX; x++) begin
          if (copies[c].map[j*NumX+x]) db[id].mc_dests[copies[c].row_y[j]*NumX+x] = 1'b1;
        end
      end
      links.delete();
      tb_mctree_ref_pkg::copy_links(geom, set, xs, ys, copies[c], links);
      foreach (links[name]) db[id].mc_links += links[name];
      inject(src, id);
    end
  endtask

  task automatic test_mc_tree(input int unsigned packets);
    tb_mctree_ref_pkg::tile_set_t set;
    int unsigned                  density;
    int unsigned                  count;
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1 + rnd_below(2);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      for (int unsigned k = 0; k < packets; k++) begin
        if (chance(60)) begin
          void'(net_packet(n, rnd_below(NumNodes), random_len(), chance(20)));
          continue;
        end
        density = chance(20) ? 100 : chance(50) ? 50 : 15;
        count   = 0;
        for (int unsigned t = 0; t < WnMaxTiles; t++) begin
          set[t] = (t < NumNodes) && chance(density);
          if (set[t]) count++;
        end
        if (count == 0) set[rnd_below(NumNodes)] = 1'b1;
        send_mc_set(n, set);
      end
    end
    run_until_done(6000, 1'b1);
    $display("multicast trees: %0d link headers of multicast copies", mc_branch_heads);
    for (int unsigned i = 0; i < TbMaxBfm; i++) drain_pct[i] = 100;
    check_quiet();
  endtask

  // A tile that never accepts holds its own branch of a broadcast for
  // 10,000 cycles while every other tile and unrelated unicast traffic
  // complete
  task automatic test_mc_stuck();
    tb_mctree_ref_pkg::tile_set_t                  set;
    int unsigned                                   stuck;
    int unsigned                                   src;
    int unsigned                                   first;
    int unsigned                                   dst;
    int unsigned                                   bad;
    logic                         [WnMaxTiles-1:0] stuck_bit;
    stuck     = node_of(NumX / 2, NumY / 2);
    src       = node_of(0, 0);
    stuck_bit = WnMaxTiles'(1) << stuck;
    for (int unsigned t = 0; t < WnMaxTiles; t++) set[t] = (t < NumNodes);

    // Full-size broadcasts that fill the ejection buffer of the stuck tile
    drain_pct[stuck] = 0;
    for (int unsigned k = 0; k < EjectDepth / MaxPkt; k++) begin
      send_mc_set(src, set, MaxPkt);
      run_until_done(2000);
    end

    // One more broadcast, then unicast traffic that avoids the stuck tile
    first = next_id;
    send_mc_set(src, set, MaxPkt);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      for (int unsigned k = 0; k < 20; k++) begin
        do dst = rnd_below(NumNodes); while (dst == stuck);
        void'(net_packet(n, dst, random_len(), chance(20)));
      end
    end
    idle(10000);

    bad = 0;
    foreach (db[id]) begin
      if (db[id].lost || db[id].delivered) continue;
      if (id >= first && db[id].mcast && (db[id].mc_dests & ~db[id].mc_finished) == stuck_bit)
        continue;
      bad++;
    end
    if (bad != 0) tb_error($sformatf("multicast stuck tile: %0d packets held with it", bad));
    $display("multicast stuck tile %0d: after 10000 cycles %0d packets outstanding", stuck,
             outstanding);

    drain_pct[stuck] = 100;
    run_until_done(4000);
    check_quiet();
  endtask

  // Broadcast from every node in turn at zero load
  task automatic test_mc_broadcast();
    tb_mctree_ref_pkg::tile_set_t set;
    int unsigned                  first;
    longint                       start;
    longint                       last;
    for (int unsigned t = 0; t < WnMaxTiles; t++) set[t] = (t < NumNodes);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      first = next_id;
      send_mc_set(n, set);
      run_until_done(2000);
      start = -1;
      last  = 0;
      for (int unsigned id = first; id < next_id; id++) begin
        if (start < 0 || db[id].t_head_in < start) start = db[id].t_head_in;
        if (db[id].t_tail_out > last) last = db[id].t_tail_out;
      end
      if (n == 0) begin
        $display("broadcast from node 0: %0d copies, last tail %0d cycles after the first header",
                 next_id - first, last - start);
      end
      idle(2 * CreditLoop);
    end
    check_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Reduction traffic
  // --------------------------------------------------------------------------

  // What the reduction tests must have seen: partials ejected on local VC 1
  // beside other packets on VC 0, the two interleaved at the local output,
  // VC 1 filled to its reservation and no further (the receiver checks the
  // bound and the credit invariant the loop), and results replicated
  task automatic check_red(input string name, input bit partials, input bit results);
    $display("%s: local VC 1 headers %0d, VC 0 headers %0d, interleaved flits %0d, VC 1 peak %0d of %0d, result copies %0d",
             name, red_vc1_heads, red_vc0_heads, red_interleaved, red_peak, RedFlits,
             result_heads);
    if (!RedVc) begin
      tb_error($sformatf("%s: the configuration has no reduction", name));
      return;
    end
    if (partials && (red_vc1_heads == 0 || red_vc0_heads == 0)) begin
      tb_error($sformatf("%s: partials or other packets never ejected", name));
    end
    if (partials && Single && red_interleaved == 0) begin
      tb_error($sformatf("%s: local VCs never interleaved", name));
    end
    if (results && result_heads == 0) tb_error($sformatf("%s: no result copy seen", name));
  endtask

  // Partials into the router under test from every side, mixed with other
  // packets to the local port and with traffic that passes through, while
  // the local port drains slowly
  task automatic test_red_partial(input int unsigned packets);
    int unsigned dx;
    int unsigned dy;
    partial_pct = 50;
    for (int unsigned i = 0; i < TbMaxBfm; i++) max_active[i] = 1 + rnd_below(3);
    drain_pct[PortL] = 35;
    for (int unsigned p = 0; p < WnNumPorts; p++) begin
      for (int unsigned k = 0; k < packets; k++) begin
        if (p != PortL && chance(70)) begin
          dx = DutX;
          dy = DutY;
        end else begin
          do begin
            dx = rnd_below(NumX);
            dy = rnd_below(NumY);
          end while (!consistent(
              p, dx, dy
          ) || (p == PortL && dx == DutX && dy == DutY));
        end
        void'(single_packet(p, dx, dy, random_len(), chance(20)));
      end
    end
    run_until_done(4000, 1'b1);
    check_red("reduction partials", 1'b1, 1'b0);
    for (int unsigned i = 0; i < TbMaxBfm; i++) drain_pct[i] = 100;
    check_quiet();
    test_red_hold();
  endtask

  // The engine takes nothing off VC 1: exactly one maximum-size partial
  // enters it, the router holds the others back with VC 1 out of credits,
  // and packets on VC 0 still eject past them
  task automatic test_red_hold();
    int unsigned partials[$];
    int unsigned others  [$];
    int unsigned in_vc1;
    int unsigned id;
    bit          pending;
    reset_knobs();
    red_hold = 1'b1;
    // Partials from the east and west inputs, the other packets from the
    // north and south ones, so that none waits behind a partial in its input
    partial_pct = 100;
    partials.push_back(single_packet(PortE, DutX, DutY, MaxPkt, 1'b0));
    partials.push_back(single_packet(PortW, DutX, DutY, MaxPkt, 1'b0));
    partial_pct = 0;
    for (int unsigned k = 0; k < 6; k++) begin
      others.push_back(single_packet((k % 2 == 0) ? PortN : PortS, DutX, DutY, random_len(),
                                     1'b0));
    end
    for (int unsigned t = 0; t < 20000; t++) begin
      pending = 1'b0;
      foreach (others[k]) if (!db[others[k]].delivered) pending = 1'b1;
      if (!pending) break;
      idle(1);
    end
    idle(4 * CreditLoop + 10);
    in_vc1 = 0;
    foreach (partials[k]) if (db[partials[k]].started) in_vc1++;
    foreach (others[k]) begin
      if (!db[others[k]].delivered) begin
        tb_error($sformatf("reduction hold: packet %0d on VC 0 stuck behind VC 1", others[k]));
      end
    end
    $display("reduction hold: %0d of %0d partials in VC 1, its occupancy %0d, router credits %0d",
             in_vc1, partials.size(), red_occupancy[0], red_credits[0]);
    if (in_vc1 != 1 || red_occupancy[0] != MaxPkt || red_credits[0] != 0) begin
      tb_error("reduction hold: VC 1 does not hold exactly one maximum-size packet");
    end
    red_hold = 1'b0;
    run_until_done(4000);
    if (red_peak != MaxPkt) tb_error($sformatf("reduction: VC 1 peak %0d", red_peak));
    check_quiet();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string       test;
    int unsigned seed;
    int unsigned packets;
    bit          known_test;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 100;
    verbose = $test$plusargs("verbose");
    rng_seed(seed);
    reset_knobs();
    single_mode = Single;

    $display("test %s seed %0d: %0dx%0d flit %0d VCs %0d/%0d/%0d buffer %0d+%0d link %0d%s", test,
             seed, NumX, NumY, Cfg.flit_width, Cfg.vc_adaptive, Cfg.vc_escape, Cfg.vc_mcast,
             NumVcs, Cfg.buf_packets, Cfg.link_stages, Single ? " single router" : "");

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    idle(5);

    known_test = 1'b1;
    if (Single) begin
      case (test)
        "race": begin
          test_race(1'b0, MaxPkt);
          test_race(1'b1, MaxPkt);
          test_race(1'b0, 1);
          test_race(1'b1, 1);
          test_race(1'b0, MaxPkt / 2);
        end
        "priority_body":  test_priority_body();
        "priority_head":  test_priority_head();
        "stream":         test_stream();
        "starve": begin
          test_starve(PortL);
          test_starve(PortE);
        end
        "random":         test_random(packets);
        "reset":          test_reset(packets);
        "mc_block": begin
          test_mc_block(PortE, 10000);
          test_mc_block(PortL, 10000);
          test_mc_block(PortS, 3000);
        end
        "mc_random":      test_mc_random(packets);
        "mc_starve":      test_mc_starve();
        "one_flit_train": test_one_flit_train();
        "admit_hold":     test_admit_hold();
        "claim":          test_claim(12);
        "mc_order":       test_mc_order();
        "red_partial":    test_red_partial(packets);
        "red_mc": begin
          partial_pct = 30;
          result_pct  = 50;
          test_mc_random(packets);
          check_red("reduction multicast", 1'b0, 1'b1);
        end
        default:          known_test = 1'b0;
      endcase
    end else begin
      case (test)
        "random":       test_random(packets);
        "latency":      test_latency();
        "ring_escape":  test_ring_escape(packets);
        "hotspot":      test_hotspot(packets);
        "mc_tree":      test_mc_tree(packets);
        "mc_broadcast": test_mc_broadcast();
        "mc_stuck":     test_mc_stuck();
        "reset":        test_reset(packets);
        "red_random": begin
          partial_pct = 40;
          test_random(packets);
          check_red("reduction random", 1'b1, 1'b0);
        end
        "red_tree": begin
          partial_pct = 30;
          result_pct  = 50;
          test_mc_tree(packets);
          check_red("reduction trees", 1'b1, 1'b1);
        end
        default:        known_test = 1'b0;
      endcase
    end
    if (!known_test) tb_error($sformatf("test %s does not exist for this configuration", test));
    if (outstanding > 0) tb_error($sformatf("%0d packets never delivered", outstanding));

    $display("%0d packets delivered in %0d cycles, %0d credit invariant failures", delivered_count,
             cycle, invariant_errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("0 passed, 1 failed");
      $fatal(1, "test %s failed", test);
    end
  end

  // Hard limit on simulated time
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    wait (cycle > limit);
    tb_error($sformatf("run exceeded %0d cycles", limit));
    $display("0 passed, 1 failed");
    $fatal(1, "cycle limit");
  end

endmodule
