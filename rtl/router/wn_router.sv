// ============================================================================
// wn_router.sv : five-port virtual cut-through torus router
// ============================================================================

module wn_router
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault,
    parameter type flit_t = struct packed {
      logic                        valid;
      logic                        head;
      logic                        tail;
      logic [WnVcBits-1:0]         vc;
      logic [Cfg.flit_width/8-1:0] be;
      logic [Cfg.flit_width-1:0]   data;
    }
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [WnCoordBits-1:0]                my_x_i,
    input  logic        [WnCoordBits-1:0]                my_y_i,
    input  wn_harvest_t                                  harvest_i,
    input  flit_t       [ WnNumPorts-1:0]                in_flit_i,
    output wn_credit_t  [ WnNumPorts-1:0]                in_credit_o,
    output flit_t       [ WnNumPorts-1:0]                out_flit_o,
    input  wn_credit_t  [ WnNumPorts-1:0]                out_credit_i,
    output logic        [ WnNumPorts-1:0][WnCntBits-1:0] out_credits_o,
    output logic        [ WnNumPorts-1:0][WnCntBits-1:0] in_occupancy_o
);

  localparam int unsigned Ports = WnNumPorts;
  localparam int unsigned NumVcs = num_vcs(Cfg);
  localparam int unsigned MaxPkt = max_pkt(Cfg);
  localparam int unsigned RankBits = clog2_min1(Ports);
  localparam logic [WnAgeBits-1:0] AgeMax = '1;
  localparam logic [2**WnVcBits-1:0] McMask = vc_mcast_mask(Cfg);
  // With reduction the local output has VC 1 for partials beside VC 0
  localparam bit RedVc = Cfg.red_slots != 0;

  typedef logic [WnVcBits-1:0] vc_t;

  // --------------------------------------------------------------------------
  // Input buffers
  // --------------------------------------------------------------------------

  logic         [Ports-1:0][NumVcs-1:0]            vc_ready;
  logic         [Ports-1:0][NumVcs-1:0]            vc_head;
  logic         [Ports-1:0][NumVcs-1:0]            vc_tail;
  wn_hdr_info_t [Ports-1:0][NumVcs-1:0]            vc_info;
  logic         [Ports-1:0][NumVcs-1:0]            vc_arrival;
  logic         [Ports-1:0][NumVcs-1:0]            vc_stored_head;
  wn_hdr_info_t [Ports-1:0][NumVcs-1:0]            vc_stored_info;
  wn_hdr_info_t [Ports-1:0]                        in_info;
  logic         [Ports-1:0][NumVcs-1:0]            vc_stored_part;
  logic         [Ports-1:0]                        in_part;
  logic         [Ports-1:0][NumVcs-1:0][Ports-1:0] vc_branch;
  logic         [Ports-1:0][NumVcs-1:0][Ports-1:0] vc_pick;
  logic         [Ports-1:0][NumVcs-1:0]            offer;
  logic         [Ports-1:0]                        rd_valid;
  logic         [Ports-1:0][NumVcs-1:0]            rd_sel;
  vc_t          [Ports-1:0]                        rd_vc;
  logic         [Ports-1:0][ Ports-1:0]            rd_branch;
  flit_t        [Ports-1:0]                        s2_flit;

  // Per-VC packet state, declared here because the buffers read held_q
  logic         [Ports-1:0][NumVcs-1:0][Ports-1:0] held_q;

  for (genvar i = 0; i < Ports; i++) begin : g_in
    wn_inbuf #(
        .Cfg   (Cfg),
        .flit_t(flit_t),
        .NumVcs(NumVcs),
        .Depth (buf_depth(Cfg))
    ) u_inbuf (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .in_flit_i       (in_flit_i[i]),
        .credit_o        (in_credit_o[i]),
        .vc_ready_o      (vc_ready[i]),
        .vc_head_o       (vc_head[i]),
        .vc_tail_o       (vc_tail[i]),
        .vc_info_o       (vc_info[i]),
        .vc_arrival_o    (vc_arrival[i]),
        .vc_stored_head_o(vc_stored_head[i]),
        .vc_stored_info_o(vc_stored_info[i]),
        .in_info_o       (in_info[i]),
        .vc_stored_part_o(vc_stored_part[i]),
        .in_part_o       (in_part[i]),
        .vc_branch_o     (vc_branch[i]),
        .vc_pick_o       (vc_pick[i]),
        .vc_held_i       (held_q[i]),
        .offer_i         (offer[i]),
        .rd_valid_i      (rd_valid[i]),
        .rd_vc_i         (rd_vc[i]),
        .rd_branch_i     (rd_branch[i]),
        .s2_flit_o       (s2_flit[i]),
        .occupancy_o     (in_occupancy_o[i])
    );
  end

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      rd_vc[i] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (rd_sel[i][v]) rd_vc[i] = vc_t'(v);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output ports
  // --------------------------------------------------------------------------

  logic [    Ports-1:0]                               admit;
  vc_t  [    Ports-1:0]                               admit_vc;
  vc_t  [    Ports-1:0][    Ports-1:0]                req_vc;
  logic [    Ports-1:0][WnLenBits-1:0]                req_len;
  logic [    Ports-1:0][    Ports-1:0]                va_gnt;
  logic [    Ports-1:0]                               send;
  logic [    Ports-1:0][    Ports-1:0]                tail_won;
  vc_t  [    Ports-1:0][    Ports-1:0]                offer_out_vc;
  logic [    Ports-1:0][   NumVcs-1:0]                can_max;
  logic [    Ports-1:0][   NumVcs-1:0]                can_one;
  logic [    Ports-1:0][   NumVcs-1:0][WnCntBits-1:0] free;
  vc_t  [    Ports-1:0]                               s2_vc_q;

  // The local output feeds the ejection buffer on VC 0, one VC with no
  // reservation split. With reduction, VC 1 into the reduction engine holds
  // one maximum-size packet and is kept by a port of its own. Each port
  // leaves alone the requests, releases and credits of the other's VC, and
  // out_credits_o[WnPortLocal] stays the count of VC 0.
  logic                                               eject_can_max;
  logic                                               eject_can_one;
  logic [WnCntBits-1:0]                               eject_free;
  logic                                               red_can_max;
  logic                                               red_can_one;
  logic [WnCntBits-1:0]                               red_free;
  logic                                               eject_send;

  wn_outport #(
      .NumVcs     (1),
      .ResFlits   (eject_depth(Cfg)),
      .SharedFlits(0),
      .McMask     ('0),
      .MaxLen     (MaxPkt),
      .Inputs     (Ports),
      .VcBase     (0),
      .OtherVcs   (RedVc)
  ) u_eject_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .admit_i     (va_gnt[WnPortLocal]),
      .admit_vc_i  (req_vc[WnPortLocal]),
      .admit_len_i (req_len),
      .send_i      (eject_send),
      .release_i   (tail_won[WnPortLocal]),
      .release_vc_i(offer_out_vc[WnPortLocal]),
      .credit_i    (out_credit_i[WnPortLocal]),
      .can_max_o   (eject_can_max),
      .can_one_o   (eject_can_one),
      .free_o      (eject_free),
      .credits_o   (out_credits_o[WnPortLocal])
  );

  if (RedVc) begin : g_red_port
    // Flits sent on VC 1, from the stage-2 registers
    logic red_send;

    assign red_send   = send[WnPortLocal] && s2_vc_q[WnPortLocal] == vc_t'(1);
    assign eject_send = send[WnPortLocal] && s2_vc_q[WnPortLocal] == '0;

    wn_outport #(
        .NumVcs     (1),
        .ResFlits   (MaxPkt),
        .SharedFlits(0),
        .McMask     ('0),
        .MaxLen     (MaxPkt),
        .Inputs     (Ports),
        .VcBase     (1),
        .OtherVcs   (1'b1)
    ) u_red_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .admit_i     (va_gnt[WnPortLocal]),
        .admit_vc_i  (req_vc[WnPortLocal]),
        .admit_len_i (req_len),
        .send_i      (red_send),
        .release_i   (tail_won[WnPortLocal]),
        .release_vc_i(offer_out_vc[WnPortLocal]),
        .credit_i    (out_credit_i[WnPortLocal]),
        .can_max_o   (red_can_max),
        .can_one_o   (red_can_one),
        .free_o      (red_free),
        /* verilator lint_off PINCONNECTEMPTY */
        .credits_o   ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end else begin : g_no_red_port
    assign eject_send  = send[WnPortLocal];
    assign red_can_max = 1'b0;
    assign red_can_one = 1'b0;
    assign red_free    = '0;
  end

  always_comb begin
    can_max[WnPortLocal]    = '0;
    can_one[WnPortLocal]    = '0;
    free[WnPortLocal]       = '0;
    can_max[WnPortLocal][0] = eject_can_max;
    can_one[WnPortLocal][0] = eject_can_one;
    free[WnPortLocal][0]    = eject_free;
    if (RedVc) begin
      can_max[WnPortLocal][1] = red_can_max;
      can_one[WnPortLocal][1] = red_can_one;
      free[WnPortLocal][1]    = red_free;
    end
  end

  for (genvar o = 1; o < Ports; o++) begin : g_out
    wn_outport #(
        .NumVcs     (NumVcs),
        .ResFlits   (MaxPkt),
        .SharedFlits(shared_flits(Cfg)),
        .McMask     (vc_mcast_mask(Cfg)),
        .MaxLen     (MaxPkt),
        .Inputs     (Ports)
    ) u_outport (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .admit_i     (va_gnt[o]),
        .admit_vc_i  (req_vc[o]),
        .admit_len_i (req_len),
        .send_i      (send[o]),
        .release_i   (tail_won[o]),
        .release_vc_i(offer_out_vc[o]),
        .credit_i    (out_credit_i[o]),
        .can_max_o   (can_max[o]),
        .can_one_o   (can_one[o]),
        .free_o      (free[o]),
        .credits_o   (out_credits_o[o])
    );
  end

  // --------------------------------------------------------------------------
  // Per-VC packet state
  // --------------------------------------------------------------------------

  // held_q marks the outputs whose downstream VC this input VC holds, one
  // per multicast branch, and left_q counts the flits of a unicast packet
  // still to be read after the front one, so that stage 1 knows the tail
  // without the flit. The branch cursors are kept in the input buffer.
  vc_t  [Ports-1:0][NumVcs-1:0][    Ports-1:0] out_vc_q;
  logic [Ports-1:0][NumVcs-1:0][WnLenBits-1:0] left_q;
  logic [Ports-1:0][NumVcs-1:0][WnAgeBits-1:0] age_q;

  logic [Ports-1:0][NumVcs-1:0]                is_tail;
  logic [Ports-1:0][NumVcs-1:0]                hdr_req;
  logic [Ports-1:0][NumVcs-1:0]                ns_req;
  logic [Ports-1:0][NumVcs-1:0][    Ports-1:0] ns_ports;
  logic [Ports-1:0][NumVcs-1:0][    Ports-1:0] va_branch;

  // A multicast branch without a VC asks for one, and the branches that hold
  // theirs read at the lowest ready cursor (vc_pick)
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (McMask[v]) begin
          va_branch[i][v] = vc_branch[i][v] & ~held_q[i][v];
          is_tail[i][v]   = vc_tail[i][v];
          hdr_req[i][v]   = va_branch[i][v] != '0;
          ns_req[i][v]    = vc_pick[i][v] != '0;
          ns_ports[i][v]  = vc_pick[i][v];
        end else begin
          va_branch[i][v] = '0;
          is_tail[i][v] = vc_head[i][v] ? (vc_info[i][v].len == WnLenBits'(1)) :
              (left_q[i][v] == WnLenBits'(1));
          hdr_req[i][v] = vc_ready[i][v] && vc_head[i][v] && (held_q[i][v] == '0);
          ns_req[i][v] = vc_ready[i][v] && (held_q[i][v] != '0);
          ns_ports[i][v] = held_q[i][v];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rotating input rank
  // --------------------------------------------------------------------------

  // The switch allocator orders requests that hold their VCs by this rank,
  // so every input comes first once in every Ports cycles.
  logic [Ports-1:0][RankBits-1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ports; i++) rank_q[i] <= RankBits'(i);
    end else begin
      for (int i = 0; i < Ports; i++) rank_q[i] <= rank_q[(i+Ports-1)%Ports];
    end
  end

  // --------------------------------------------------------------------------
  // VC allocation
  // --------------------------------------------------------------------------

  logic [Ports-1:0][NumVcs-1:0] va_cand;
  logic [Ports-1:0]             spec_high;
  logic [Ports-1:0]             spec_valid;
  logic [Ports-1:0][ Ports-1:0] spec_port;
  logic [Ports-1:0][ Ports-1:0] va_top;
  logic [Ports-1:0][ Ports-1:0] va_order;

  wn_vcalloc #(
      .Cfg(Cfg)
  ) u_vcalloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hdr_req_i    (hdr_req),
      .branch_i     (va_branch),
      .stored_info_i(vc_stored_info),
      .arrival_i    (vc_arrival),
      .stored_head_i(vc_stored_head),
      .in_info_i    (in_info),
      .stored_part_i(vc_stored_part),
      .in_part_i    (in_part),
      .held_i       (held_q),
      .age_i        (age_q),
      .can_max_i    (can_max),
      .can_one_i    (can_one),
      .free_i       (free),
      .read_i       (rd_sel),
      .cand_o       (va_cand),
      .spec_valid_o (spec_valid),
      .spec_port_o  (spec_port),
      .gnt_o        (va_gnt),
      .top_o        (va_top),
      .admit_o      (admit),
      .admit_vc_o   (admit_vc),
      .req_vc_o     (req_vc),
      .req_len_o    (req_len),
      .req_high_o   (spec_high),
      .order_o      (va_order)
  );

  // --------------------------------------------------------------------------
  // Switch allocation
  // --------------------------------------------------------------------------

  logic [Ports-1:0]            rd_spec;
  logic [Ports-1:0][Ports-1:0] xfer;

  wn_swalloc #(
      .Cfg(Cfg)
  ) u_swalloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ns_req_i    (ns_req),
      .ns_ports_i  (ns_ports),
      .ns_tail_i   (is_tail),
      .spec_valid_i(spec_valid),
      .spec_vc_i   (va_cand),
      .spec_port_i (spec_port),
      .spec_high_i (spec_high),
      .rank_i      (rank_q),
      .order_i     (va_order),
      .va_top_i    (va_top),
      .offer_o     (offer),
      .rd_valid_o  (rd_valid),
      .rd_sel_o    (rd_sel),
      .rd_spec_o   (rd_spec),
      .xfer_o      (xfer)
  );

  // --------------------------------------------------------------------------
  // Packet state update
  // --------------------------------------------------------------------------

  // Every output that sent the tail gives up its VC. A multicast header ages
  // while a branch waits and restarts when any branch is granted.
  logic [Ports-1:0] va_won;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      va_won[i] = 1'b0;
      for (int o = 0; o < Ports; o++) begin
        rd_branch[i][o] = xfer[o][i];
        if (va_gnt[o][i]) va_won[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      left_q <= '0;
      age_q  <= '0;
    end else begin
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          for (int o = 0; o < Ports; o++) begin
            if (va_gnt[o][i] && va_cand[i][v]) held_q[i][v][o] <= 1'b1;
            if (rd_sel[i][v] && is_tail[i][v] && xfer[o][i]) held_q[i][v][o] <= 1'b0;
          end

          if (rd_sel[i][v]) begin
            left_q[i][v] <= vc_head[i][v] ? vc_info[i][v].len - 1'b1 : left_q[i][v] - 1'b1;
          end

          if (McMask[v] ? (!hdr_req[i][v] || (va_won[i] && va_cand[i][v])) :
                          (!(vc_ready[i][v] && vc_head[i][v]) || rd_sel[i][v])) begin
            age_q[i][v] <= '0;
          end else if (age_q[i][v] != AgeMax) begin
            age_q[i][v] <= age_q[i][v] + 1'b1;
          end
        end
      end
    end
  end

  // Downstream VC numbers are data under held_q and need no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Ports; i++) begin
      for (int o = 0; o < Ports; o++) begin
        if (va_gnt[o][i]) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (va_cand[i][v]) out_vc_q[i][v][o] <= admit_vc[o];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage-2 control registers
  // --------------------------------------------------------------------------

  // s2_vc_q is declared with the output ports, which read it
  logic [Ports-1:0]            s2_valid_q;
  logic [Ports-1:0][Ports-1:0] s2_sel_q;
  vc_t  [Ports-1:0]            s2_vc_next;

  // Each input's downstream VC is taken from its offer before the switch
  // grant, which then only selects it. A transfer reads the offered VC, and
  // a header that leaves without a VC was admitted as the top request.
  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) begin
        offer_out_vc[o][i] = req_vc[o][i];
        if (ns_req[i] != '0) begin
          offer_out_vc[o][i] = '0;
          for (int v = 0; v < NumVcs; v++) begin
            if (offer[i][v]) offer_out_vc[o][i] = out_vc_q[i][v][o];
          end
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      s2_vc_next[o] = '0;
      for (int i = 0; i < Ports; i++) begin
        if (xfer[o][i]) s2_vc_next[o] = s2_vc_next[o] | offer_out_vc[o][i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Downstream VC release
  // --------------------------------------------------------------------------

  // Every output that grants a tail frees its VC on the same edge, each
  // branch of a multicast tail on its own output. The release VC of every
  // input is its offer's downstream VC, which the output port decodes
  // before the grant.
  logic [Ports-1:0] tail_offer;

  always_comb begin
    for (int i = 0; i < Ports; i++) tail_offer[i] = |(offer[i] & is_tail[i]);
    for (int o = 0; o < Ports; o++) tail_won[o] = xfer[o] & tail_offer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
      s2_sel_q   <= '0;
      s2_vc_q    <= '0;
    end else begin
      for (int o = 0; o < Ports; o++) begin
        s2_valid_q[o] <= |xfer[o];
        s2_sel_q[o]   <= xfer[o];
        s2_vc_q[o]    <= s2_vc_next[o];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Crossbar and output registers
  // --------------------------------------------------------------------------

  flit_t [Ports-1:0] xbar_flit;
  flit_t [Ports-1:0] out_flit_q;
  logic  [Ports-1:0] out_valid_q;

  wn_xbar #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_xbar (
      .in_flit_i (s2_flit),
      .sel_i     (s2_sel_q),
      .out_vc_i  (s2_vc_q),
      .my_x_i    (my_x_i),
      .my_y_i    (my_y_i),
      .harvest_i (harvest_i),
      .out_flit_o(xbar_flit)
  );

  assign send = s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < Ports; o++) begin
      if (s2_valid_q[o]) out_flit_q[o] <= xbar_flit[o];
    end
  end

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      out_flit_o[o]       = out_flit_q[o];
      out_flit_o[o].valid = out_valid_q[o];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (cfg_valid(Cfg))
    else $fatal(1, "wn_router: configuration out of range");
  end

  // Rules of every output, input and VC, one bit each
  logic [Ports-1:0]                        xbar_onehot;
  logic [Ports-1:0]                        s2_flit_valid;
  logic [Ports-1:0]                        one_admit;
  logic [Ports-1:0]                        out_vc_range;
  logic [Ports-1:0]                        one_read;
  logic [Ports-1:0]                        read_ready;
  logic [Ports-1:0][ Ports-1:0]            spec_top_admits;
  logic [Ports-1:0][ Ports-1:0]            spec_out_vc;
  logic [Ports-1:0][NumVcs-1:0]            read_holds_vc;
  logic [Ports-1:0][NumVcs-1:0]            spec_without_vc;
  logic [Ports-1:0][NumVcs-1:0]            admit_unicast_once;
  logic [Ports-1:0][NumVcs-1:0]            unicast_single;
  logic [Ports-1:0][NumVcs-1:0]            branch_held;
  logic [Ports-1:0][NumVcs-1:0]            branch_granted;
  logic [Ports-1:0][NumVcs-1:0]            pick_held;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] admit_unheld;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] admit_live;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      xbar_onehot[o]   = $onehot0(s2_sel_q[o]);
      s2_flit_valid[o] = !s2_valid_q[o] || xbar_flit[o].valid;
      one_admit[o]     = !admit[o] || $onehot(va_gnt[o]);
      out_vc_range[o]  = !out_flit_o[o].valid || out_flit_o[o].vc < vc_t'(NumVcs);
    end

    for (int i = 0; i < Ports; i++) begin
      one_read[i]   = $onehot0(rd_sel[i]);
      read_ready[i] = !rd_valid[i] || |(rd_sel[i] & vc_ready[i]);
      for (int o = 0; o < Ports; o++) begin
        spec_top_admits[i][o] = !spec_valid[i] || va_top[o][i] == va_gnt[o][i];
        spec_out_vc[i][o]     = !(xfer[o][i] && rd_spec[i]) || offer_out_vc[o][i] == admit_vc[o];
      end

      for (int v = 0; v < NumVcs; v++) begin
        read_holds_vc[i][v] = !(rd_sel[i][v] && !rd_spec[i]) ||
            (rd_branch[i] & ~held_q[i][v]) == '0;
        spec_without_vc[i][v] = !(rd_sel[i][v] && rd_spec[i]) ||
            (rd_branch[i] & held_q[i][v]) == '0;
        admit_unicast_once[i][v] = McMask[v] || !(va_won[i] && va_cand[i][v]) || held_q[i][v] == '0;
        unicast_single[i][v] = vc_info[i][v].mcast || !vc_ready[i][v] || $onehot0(held_q[i][v]);
        branch_held[i][v] = !McMask[v] || (held_q[i][v] & ~vc_branch[i][v]) == '0;
        branch_granted[i][v] = !McMask[v] || !(va_won[i] && va_cand[i][v]) || vc_info[i][v].mcast;
        pick_held[i][v] = !McMask[v] || (vc_pick[i][v] & ~held_q[i][v]) == '0;
        for (int o = 0; o < Ports; o++) begin
          admit_unheld[i][v][o] = !(va_gnt[o][i] && va_cand[i][v]) || !held_q[i][v][o];
          admit_live[i][v][o] = !McMask[v] || !(va_gnt[o][i] && va_cand[i][v]) ||
              vc_branch[i][v][o];
        end
      end
    end
  end

  // Read of the cycle before, for the stage-2 flit
  logic [Ports-1:0] rd_valid_q;
  logic [Ports-1:0] rd_tail_q;
  logic [Ports-1:0] rd_head_q;
  logic [Ports-1:0] s2_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_tail_q  <= '0;
      rd_head_q  <= '0;
    end else begin
      for (int i = 0; i < Ports; i++) begin
        rd_valid_q[i] <= rd_valid[i];
        rd_tail_q[i]  <= |(rd_sel[i] & is_tail[i]);
        rd_head_q[i]  <= |(rd_sel[i] & vc_head[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      s2_read[i] = !rd_valid_q[i] || (s2_flit[i].valid && s2_flit[i].tail == rd_tail_q[i] &&
                                      s2_flit[i].head == rd_head_q[i]);
    end
  end

  // A downstream VC is busy exactly while an input VC holds it, that is from
  // the admission of a packet until its tail wins the switch
  logic [Ports-1:1][NumVcs-1:0] vc_owned;
  logic                         eject_owned;
  logic                         red_owned;
  logic [Ports-1:0]             busy_owned;
  logic                         red_busy_owned;

  always_comb begin
    vc_owned    = '0;
    eject_owned = 1'b0;
    red_owned   = 1'b0;
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (held_q[i][v][WnPortLocal] && out_vc_q[i][v][WnPortLocal] == '0) eject_owned = 1'b1;
        if (held_q[i][v][WnPortLocal] && out_vc_q[i][v][WnPortLocal] != '0) red_owned = 1'b1;
        for (int o = 1; o < Ports; o++) begin
          for (int w = 0; w < NumVcs; w++) begin
            if (held_q[i][v][o] && out_vc_q[i][v][o] == vc_t'(w)) vc_owned[o][w] = 1'b1;
          end
        end
      end
    end
  end

  assign busy_owned[WnPortLocal] = u_eject_port.busy_q[0] == eject_owned;

  if (RedVc) begin : g_red_check
    assign red_busy_owned = g_red_port.u_red_port.busy_q[0] == red_owned;
  end else begin : g_no_red_check
    assign red_busy_owned = !red_owned;
  end

  for (genvar o = 1; o < Ports; o++) begin : g_busy_check
    assign busy_owned[o] = g_out[o].u_outport.busy_q == vc_owned[o];
  end

  // Output rules, then reads, then the downstream VCs that input VCs hold
  a_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{xbar_onehot, s2_flit_valid, one_admit, out_vc_range});
  a_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{one_read, read_ready, spec_top_admits, spec_out_vc, s2_read});
  a_vc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &{read_holds_vc, spec_without_vc, admit_unicast_once, unicast_single,
                     branch_held, branch_granted, pick_held, admit_unheld, admit_live});
  a_busy_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &{busy_owned, red_busy_owned});

  // Harvested die
  localparam int unsigned NumX = Cfg.num_x;
  localparam int unsigned NumY = Cfg.num_y;
  localparam int unsigned MapRows = mc_rows_fit(Cfg);
  localparam int unsigned MaxHops = 2 * WnMaxDim;

  typedef logic [WnCoordBits-1:0] coord_t;

  // Row reached from row y after some hops in one direction, without a divide
  function automatic coord_t row_after(input coord_t y, input int unsigned hops, input bit north);
    coord_t row;
    row = y;
    for (int unsigned hop = 0; hop < MaxHops; hop++) begin
      if (hop < hops) begin
        if (north) row = (32'(row) == NumY - 1) ? '0 : row + 1'b1;
        else row = (row == '0) ? coord_t'(NumY - 1) : row - 1'b1;
      end
    end
    return row;
  endfunction

  // Both checks run only where a run of indices is disabled. On a ring
  // every neighbour and every row and column inside the torus is enabled.
  logic             harvested;
  logic [Ports-1:1] neighbour_on;
  logic [Ports-1:1] neighbour_quiet;
  logic [Ports-1:0] arrival_on;

  assign harvested = harvest_i.valid && (harvest_i.x.line || harvest_i.y.line) &&
                     32'(my_x_i) < NumX && 32'(my_y_i) < NumY;

  always_comb begin
    coord_t east_x;
    coord_t west_x;
    coord_t north_y;
    coord_t south_y;
    east_x                    = (32'(my_x_i) == NumX - 1) ? '0 : my_x_i + 1'b1;
    west_x                    = (my_x_i == '0) ? coord_t'(NumX - 1) : my_x_i - 1'b1;
    north_y                   = (32'(my_y_i) == NumY - 1) ? '0 : my_y_i + 1'b1;
    south_y                   = (my_y_i == '0) ? coord_t'(NumY - 1) : my_y_i - 1'b1;
    neighbour_on[WnPortEast]  = harvest_i.x.enabled[east_x] && harvest_i.y.enabled[my_y_i];
    neighbour_on[WnPortWest]  = harvest_i.x.enabled[west_x] && harvest_i.y.enabled[my_y_i];
    neighbour_on[WnPortNorth] = harvest_i.x.enabled[my_x_i] && harvest_i.y.enabled[north_y];
    neighbour_on[WnPortSouth] = harvest_i.x.enabled[my_x_i] && harvest_i.y.enabled[south_y];
  end

  // An output towards a disabled neighbour is never a candidate of an
  // arriving or waiting header, never admits and never sends. Both checks
  // read a few fields of the arriving header.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int o = 1; o < Ports; o++) begin
      logic wanted;
      wanted = va_gnt[o] != '0 || xfer[o] != '0 || out_flit_o[o].valid;
      for (int i = 0; i < Ports; i++) begin
        wn_hdr_t hdr;
        hdr = hdr_of(in_flit_i[i].data[WnHdrBits-1:0]);
        if (in_flit_i[i].valid && in_flit_i[i].head && hdr.route.cand[o]) wanted = 1'b1;
        for (int v = 0; v < NumVcs; v++) begin
          if (vc_branch[i][v][o]) wanted = 1'b1;
          if (!McMask[v] && vc_ready[i][v] && vc_head[i][v] && vc_info[i][v].route.cand[o])
            wanted = 1'b1;
        end
      end
      neighbour_quiet[o] = !harvested || neighbour_on[o] || !wanted;
    end
  end

  // An arriving unicast header goes to an enabled tile, and every set bit of
  // an arriving multicast map lies in an enabled row and column. Row j of a
  // trunk map is band + j hops away in its direction, and a branch map holds
  // the router's own row alone.
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      logic    [Cfg.flit_width+Cfg.flit_width/8-1:0] bits;
      wn_hdr_t                                       hdr;
      logic                                          trunk;
      logic                                          row_on;
      coord_t                                        row;
      bits          = {in_flit_i[i].be, in_flit_i[i].data};
      hdr           = hdr_of(bits[WnHdrBits-1:0]);
      trunk         = (hdr.mc.kind == WnMcTrunkPlus) || (hdr.mc.kind == WnMcTrunkMinus);
      row           = my_y_i;
      row_on        = 1'b0;
      arrival_on[i] = 1'b1;
      if (harvested && in_flit_i[i].valid && in_flit_i[i].head) begin
        if (!ptype_mcast(hdr.ptype)) begin
          arrival_on[i] = harvest_i.x.enabled[hdr.dst_x] && harvest_i.y.enabled[hdr.dst_y];
        end else begin
          for (int j = 0; j < int'(MapRows); j++) begin
            row =
                row_after(my_y_i, trunk ? int'(hdr.mc.band) + j : 0, hdr.mc.kind == WnMcTrunkPlus);
            row_on = (trunk || j == 0) && harvest_i.y.enabled[row];
            for (int x = 0; x < int'(NumX); x++) begin
              if (bits[WnHdrBits+j*NumX+x] && !(row_on && harvest_i.x.enabled[WnCoordBits'(x)]))
                arrival_on[i] = 1'b0;
            end
          end
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  a_harvest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &{neighbour_quiet, arrival_on});
`endif

endmodule
