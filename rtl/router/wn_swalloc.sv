// ============================================================================
// wn_swalloc.sv : speculative separable switch allocator
// ============================================================================

module wn_swalloc
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned NumVcs   = num_vcs(Cfg),
    localparam int unsigned Ports    = WnNumPorts,
    localparam int unsigned RankBits = clog2_min1(Ports),
    localparam int unsigned MaxPkt   = max_pkt(Cfg)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [Ports-1:0][  NumVcs-1:0]            ns_req_i,
    input  logic [Ports-1:0][  NumVcs-1:0][Ports-1:0] ns_ports_i,
    input  logic [Ports-1:0][  NumVcs-1:0]            ns_tail_i,
    input  logic [Ports-1:0]                          spec_valid_i,
    input  logic [Ports-1:0][  NumVcs-1:0]            spec_vc_i,
    input  logic [Ports-1:0][   Ports-1:0]            spec_port_i,
    input  logic [Ports-1:0]                          spec_high_i,
    input  logic [Ports-1:0][RankBits-1:0]            rank_i,
    input  logic [Ports-1:0][   Ports-1:0]            order_i,
    input  logic [Ports-1:0][   Ports-1:0]            va_top_i,
    output logic [Ports-1:0][  NumVcs-1:0]            offer_o,
    output logic [Ports-1:0]                          rd_valid_o,
    output logic [Ports-1:0][  NumVcs-1:0]            rd_sel_o,
    output logic [Ports-1:0]                          rd_spec_o,
    output logic [Ports-1:0][   Ports-1:0]            xfer_o
);

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------

  logic [Ports-1:0][NumVcs-1:0] ns_pick;
  logic [Ports-1:0][NumVcs-1:0] ns_moved;
  logic [Ports-1:0][NumVcs-1:0] ns_first;
  logic [Ports-1:0]             has_ns;
  logic [Ports-1:0][ Ports-1:0] chosen_ports;
  logic [Ports-1:0][NumVcs-1:0] chosen_vc;

  // The arbiter state is the per-input VC order. A VC that lost every output
  // in the last cycle yields to the next ready VC of the order, so one
  // blocked output does not stall the whole input.
  for (genvar i = 0; i < Ports; i++) begin : g_input
    wn_matrix_arb #(
        .N       (NumVcs),
        .PrioBits(1)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (ns_req_i[i]),
        .prio_i  (ns_first[i]),
        .served_i(ns_moved[i]),
        .gnt_o   (ns_pick[i])
    );
  end

  // Requests that already hold their VCs go ahead of a speculative header
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      has_ns[i]       = |ns_req_i[i];
      chosen_ports[i] = '0;
      chosen_vc[i]    = '0;
      if (has_ns[i]) begin
        chosen_vc[i] = ns_pick[i];
        for (int v = 0; v < NumVcs; v++) begin
          if (ns_pick[i][v]) chosen_ports[i] = ns_ports_i[i][v];
        end
      end else if (spec_valid_i[i]) begin
        chosen_vc[i]    = spec_vc_i[i];
        chosen_ports[i] = spec_port_i[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------

  // Requests that hold their VCs go first and are ordered by the rotating
  // input rank, so each is on top within Ports cycles. Speculative headers
  // follow, high first, in the order of the VC allocator, so a header that
  // wins its VC tends to win the switch too.
  logic [Ports-1:0][Ports-1:0] ahead;
  logic [Ports-1:0][Ports-1:0] out_gnt;

  always_comb begin
    for (int j = 0; j < Ports; j++) begin
      for (int i = 0; i < Ports; i++) begin
        if (has_ns[j] != has_ns[i]) begin
          ahead[j][i] = has_ns[j];
        end else if (has_ns[j]) begin
          ahead[j][i] = (rank_i[j] > rank_i[i]);
        end else begin
          ahead[j][i] = (spec_high_i[j] && !spec_high_i[i]) ||
              ((spec_high_i[j] == spec_high_i[i]) && order_i[j][i]);
        end
      end
    end
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) begin
        out_gnt[o][i] = chosen_ports[i][o];
        for (int j = 0; j < Ports; j++) begin
          if (j != i && chosen_ports[j][o] && ahead[j][i]) out_gnt[o][i] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------

  // A flit leaves on every output that granted it, so a multicast branch
  // that lost retries alone. A speculative header leaves only where its VC
  // was admitted in the same cycle. Every output it asks for fits, so
  // leading that output in VC allocation already means admission there.
  // The top request is used because it settles before the admission grant.
  logic [Ports-1:0][Ports-1:0] won;
  logic [Ports-1:0]            success;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int o = 0; o < Ports; o++) begin
        won[i][o] = out_gnt[o][i] && (has_ns[i] || (spec_valid_i[i] && va_top_i[o][i]));
      end
      success[i] = |won[i];
    end
  end

  assign offer_o = chosen_vc;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) xfer_o[o][i] = won[i][o];
    end
    for (int i = 0; i < Ports; i++) begin
      rd_valid_o[i] = success[i];
      rd_sel_o[i]   = success[i] ? chosen_vc[i] : '0;
      rd_spec_o[i]  = success[i] && !has_ns[i];
    end
  end

  // --------------------------------------------------------------------------
  // Per-input VC order
  // --------------------------------------------------------------------------

  // A VC moves to the back of the order when it reads a tail or makes its
  // MaxPkt-th read since it last moved. Only reads of VCs that hold their
  // downstream VCs count, because a speculative read happens only when no
  // such VC can read.
  logic [Ports-1:0][NumVcs-1:0][WnLenBits-1:0] reads_q;
  logic [Ports-1:0][NumVcs-1:0]                lost_q;
  logic [Ports-1:0][NumVcs-1:0]                ns_read;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        ns_read[i][v] = success[i] && has_ns[i] && ns_pick[i][v];
        ns_moved[i][v] = ns_read[i][v] &&
            (ns_tail_i[i][v] || reads_q[i][v] == WnLenBits'(MaxPkt - 1));
        ns_first[i][v] = !lost_q[i][v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      lost_q  <= '0;
    end else begin
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          lost_q[i][v] <= has_ns[i] && ns_pick[i][v] && !success[i];
          if (ns_moved[i][v]) begin
            reads_q[i][v] <= '0;
          end else if (ns_read[i][v]) begin
            reads_q[i][v] <= reads_q[i][v] + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Rules of every output, input and VC, one bit each
  logic [Ports-1:0]             xfer_onehot;
  logic [Ports-1:0]             read_chosen;
  logic [Ports-1:0]             spec_ports;
  logic [Ports-1:0][NumVcs-1:0] reads_capped;

  always_comb begin
    for (int o = 0; o < Ports; o++) xfer_onehot[o] = $onehot0(xfer_o[o]);
    for (int i = 0; i < Ports; i++) begin
      read_chosen[i] = !rd_valid_o[i] ||
          ($onehot(rd_sel_o[i]) && (won[i] & ~chosen_ports[i]) == '0);
      spec_ports[i] = !spec_valid_i[i] || spec_port_i[i] != '0;
      for (int v = 0; v < NumVcs; v++) reads_capped[i][v] = reads_q[i][v] < WnLenBits'(MaxPkt);
    end
  end

  a_xfer_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &xfer_onehot);
  a_read_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &read_chosen);
  a_spec_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &spec_ports);
  a_reads_capped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &reads_capped);
`endif

endmodule
