// ============================================================================
// wn_vcalloc.sv : separable VC allocator with whole-packet admission
// ============================================================================

module wn_vcalloc
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg      = WnCfgDefault,
    localparam int unsigned NumVcs   = num_vcs(Cfg),
    localparam int unsigned Ports    = WnNumPorts,
    localparam int unsigned PortBits = clog2_min1(Ports)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic         [Ports-1:0][   NumVcs-1:0]                hdr_req_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][    Ports-1:0] branch_i,
    input  wn_hdr_info_t [Ports-1:0][   NumVcs-1:0]                info_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                high_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][WnAgeBits-1:0] age_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                can_max_i,
    input  logic         [Ports-1:0][   NumVcs-1:0]                can_one_i,
    input  logic         [Ports-1:0][   NumVcs-1:0][WnCntBits-1:0] free_i,
    output logic         [Ports-1:0][   NumVcs-1:0]                cand_o,
    output logic         [Ports-1:0]                               spec_valid_o,
    output logic         [Ports-1:0][    Ports-1:0]                spec_port_o,
    output logic         [Ports-1:0][    Ports-1:0]                gnt_o,
    output logic         [Ports-1:0][    Ports-1:0]                top_o,
    output logic         [Ports-1:0]                               admit_o,
    output logic         [Ports-1:0][ WnVcBits-1:0]                admit_vc_o,
    output logic         [Ports-1:0][    Ports-1:0][ WnVcBits-1:0] req_vc_o,
    output logic         [Ports-1:0][WnLenBits-1:0]                req_len_o,
    output logic         [Ports-1:0]                               req_high_o,
    output logic         [Ports-1:0][    Ports-1:0]                order_o
);

  localparam int unsigned PrioBits = 1 + WnAgeBits;
  localparam int unsigned VcIdxBits = clog2_min1(NumVcs);
  localparam logic [WnAgeBits-1:0] AgeLimit = WnAgeBits'(Cfg.age_threshold);

  typedef logic [WnVcBits-1:0] vc_t;
  typedef logic [PrioBits-1:0] prio_t;

  // --------------------------------------------------------------------------
  // Registered output preference
  // --------------------------------------------------------------------------

  // prefer_q[a][b] orders the outputs by the free space of their adaptive VCs
  // one cycle late, with a rotating tie-break, so that stage 1 sees a single
  // AND-OR instead of a count compare. It is a strict order from reset on,
  // so exactly one output that fits is preferred.
  logic [   Ports-1:0][WnCntBits-1:0] adaptive_free;
  logic [   Ports-1:0][    Ports-1:0] prefer_q;
  logic [PortBits-1:0]                tie_ptr_q;

  function automatic logic [PortBits-1:0] tie_rank(input logic [PortBits-1:0] port,
                                                   input logic [PortBits-1:0] ptr);
    logic [PortBits:0] rank;
    rank = {1'b0, port} + (PortBits + 1)'(Ports) - (PortBits + 1)'(ptr);
    if (rank >= (PortBits + 1)'(Ports)) rank = rank - (PortBits + 1)'(Ports);
    return rank[PortBits-1:0];
  endfunction

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      adaptive_free[o] = free_i[o][0];
      if (o != int'(WnPortLocal)) begin
        for (int a = 1; a < Cfg.vc_adaptive; a++) begin
          if (free_i[o][a] > adaptive_free[o]) adaptive_free[o] = free_i[o][a];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < Ports; a++) begin
        for (int b = 0; b < Ports; b++) prefer_q[a][b] <= (a < b);
      end
      tie_ptr_q <= '0;
    end else begin
      for (int a = 0; a < Ports; a++) begin
        for (int b = 0; b < Ports; b++) begin
          prefer_q[a][b] <= (adaptive_free[a] > adaptive_free[b]) ||
              ((adaptive_free[a] == adaptive_free[b]) &&
               (tie_rank(PortBits'(a), tie_ptr_q) < tie_rank(PortBits'(b), tie_ptr_q)));
        end
      end
      tie_ptr_q <= (tie_ptr_q == PortBits'(Ports - 1)) ? '0 : tie_ptr_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Claims
  // --------------------------------------------------------------------------

  // One claim per output at a time. A claimed VC admits only its claimant.
  typedef struct packed {
    logic                 valid;
    vc_t                  vc;
    logic [PortBits-1:0]  in;
    logic [VcIdxBits-1:0] owner;
  } claim_t;

  claim_t [Ports-1:0] claim_q;

  function automatic logic pick_flag(input logic [NumVcs-1:0] flags, input vc_t w);
    logic flag;
    flag = 1'b0;
    for (int k = 0; k < NumVcs; k++) begin
      if (w == vc_t'(k)) flag = flags[k];
    end
    return flag;
  endfunction

  // VC w of output o is claimed by a header other than (i, v)
  function automatic logic blocked(input claim_t claim, input logic [PortBits-1:0] i,
                                   input logic [VcIdxBits-1:0] v, input vc_t w);
    return claim.valid && (claim.vc == w) && !((claim.in == i) && (claim.owner == v));
  endfunction

  // --------------------------------------------------------------------------
  // Target of every waiting header
  // --------------------------------------------------------------------------

  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] want;
  logic [Ports-1:0][NumVcs-1:0]            asks;
  logic [Ports-1:0][NumVcs-1:0][Ports-1:0] fit;
  vc_t  [Ports-1:0][NumVcs-1:0][Ports-1:0] target_vc;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        wn_route_t                         route;
        logic                              one_flit;
        logic                              old;
        logic      [Ports-1:0]             adaptive_ok;
        vc_t       [Ports-1:0]             adaptive_vc;
        logic      [Ports-1:0]             pick;
        logic                              esc_fit;
        logic                              esc_claim;
        vc_t                               esc_vc;
        vc_t                               w;
        logic      [Ports-1:0][NumVcs-1:0] takes;

        route           = info_i[i][v].route;
        one_flit        = (info_i[i][v].len == WnLenBits'(1));
        old             = (age_i[i][v] >= AgeLimit);
        want[i][v]      = '0;
        asks[i][v]      = 1'b0;
        fit[i][v]       = '0;
        target_vc[i][v] = '0;
        adaptive_ok     = '0;
        adaptive_vc     = '0;
        pick            = '0;
        esc_fit         = 1'b0;
        esc_claim       = 1'b0;
        esc_vc          = '0;
        w               = '0;
        for (int o = 0; o < Ports; o++) takes[o] = one_flit ? can_one_i[o] : can_max_i[o];

        if (info_i[i][v].mcast) begin
          // Each branch without a VC on its own. A multicast VC holds one
          // packet in a fixed region, so it must be wholly free.
          for (int o = 0; o < Ports; o++) begin
            if (branch_i[i][v][o] && Cfg.vc_mcast != 0) begin
              if (o == int'(WnPortLocal)) begin
                fit[i][v][o] = takes[o][0] && !blocked(claim_q[o], PortBits'(i), VcIdxBits'(v), '0);
              end else begin
                for (int p = int'(Cfg.vc_mcast) - 1; p >= 0; p--) begin
                  w = vc_t'(vc_mcast_id(Cfg, p, 0)) + vc_t'(route.mc_vc[o]);
                  if (pick_flag(
                          can_max_i[o], w
                      ) && !blocked(
                          claim_q[o], PortBits'(i), VcIdxBits'(v), w
                      )) begin
                    fit[i][v][o]       = 1'b1;
                    target_vc[i][v][o] = w;
                  end
                end
              end
            end
          end
          // Only the local branch claims, because unicast packets share
          // its VC 0 and a stream of one-flit packets could starve it
          want[i][v] = fit[i][v];
          if (branch_i[i][v][WnPortLocal] && old && !claim_q[WnPortLocal].valid) begin
            want[i][v][WnPortLocal] = 1'b1;
          end
          asks[i][v] = |want[i][v];
        end else begin
          // Adaptive VCs on every candidate output
          for (int o = 0; o < Ports; o++) begin
            if (route.cand[o]) begin
              if (o == int'(WnPortLocal)) begin
                adaptive_ok[o] = takes[o][0] &&
                    !blocked(claim_q[o], PortBits'(i), VcIdxBits'(v), '0);
              end else begin
                for (int a = int'(Cfg.vc_adaptive) - 1; a >= 0; a--) begin
                  if (takes[o][a] && !blocked(
                          claim_q[o], PortBits'(i), VcIdxBits'(v), vc_t'(a)
                      )) begin
                    adaptive_ok[o] = 1'b1;
                    adaptive_vc[o] = vc_t'(a);
                  end
                end
              end
            end
          end

          for (int o = 0; o < Ports; o++) begin
            pick[o] = adaptive_ok[o];
            for (int b = 0; b < Ports; b++) begin
              if (b != o && adaptive_ok[b] && !prefer_q[o][b]) pick[o] = 1'b0;
            end
          end

          // Escape VC of the dateline pair on the dimension-order output
          for (int o = 0; o < Ports; o++) begin
            if (route.esc_port == wn_port_e'(o)) begin
              if (o == int'(WnPortLocal)) begin
                esc_fit = takes[o][0] && !blocked(claim_q[o], PortBits'(i), VcIdxBits'(v), '0);
              end else begin
                esc_vc = vc_t'(vc_escape_id(Cfg, 0, 0)) + vc_t'(route.esc_vc);
                for (int p = int'(Cfg.vc_escape) - 1; p >= 0; p--) begin
                  w = vc_t'(vc_escape_id(Cfg, p, 0)) + vc_t'(route.esc_vc);
                  if (pick_flag(
                          takes[o], w
                      ) && !blocked(
                          claim_q[o], PortBits'(i), VcIdxBits'(v), w
                      )) begin
                    esc_fit = 1'b1;
                    esc_vc  = w;
                  end
                end
              end
            end
          end

          // The preference picks exactly one of the outputs that fit, so
          // the request is known without waiting for the pick
          for (int o = 0; o < Ports; o++) begin
            if (route.esc_port == wn_port_e'(o)) esc_claim = old && !claim_q[o].valid;
          end
          asks[i][v] = (|adaptive_ok) || esc_fit || esc_claim;

          if (|adaptive_ok) begin
            want[i][v] = pick;
            fit[i][v]  = pick;
            for (int o = 0; o < Ports; o++) target_vc[i][v][o] = adaptive_vc[o];
          end else begin
            for (int o = 0; o < Ports; o++) begin
              if (route.esc_port == wn_port_e'(o)) begin
                want[i][v][o]      = esc_fit || (old && !claim_q[o].valid);
                fit[i][v][o]       = esc_fit;
                target_vc[i][v][o] = esc_vc;
              end
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input stage: one header per input
  // --------------------------------------------------------------------------

  logic  [Ports-1:0][   NumVcs-1:0] eligible;
  logic  [Ports-1:0][   NumVcs-1:0] whole_fit;
  prio_t [Ports-1:0][   NumVcs-1:0] header_prio;
  logic  [Ports-1:0][   NumVcs-1:0] cand;
  logic  [Ports-1:0][   NumVcs-1:0] input_served;
  logic  [Ports-1:0][    Ports-1:0] cand_want;
  logic  [Ports-1:0][    Ports-1:0] cand_fit;
  vc_t   [Ports-1:0][    Ports-1:0] cand_vc;
  logic  [Ports-1:0][WnLenBits-1:0] cand_len;
  logic  [Ports-1:0]                cand_high;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        eligible[i][v]    = hdr_req_i[i][v] && asks[i][v];
        whole_fit[i][v]   = (fit[i][v] == want[i][v]);
        header_prio[i][v] = {high_i[i][v], age_i[i][v]};
      end
    end
  end

  for (genvar i = 0; i < Ports; i++) begin : g_input
    wn_matrix_arb #(
        .N       (NumVcs),
        .PrioBits(PrioBits)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (eligible[i]),
        .prio_i  (header_prio[i]),
        .served_i(input_served[i]),
        .gnt_o   (cand[i])
    );
  end

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      cand_want[i] = '0;
      cand_fit[i]  = '0;
      cand_vc[i]   = '0;
      cand_len[i]  = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (cand[i][v]) begin
          cand_want[i] = cand_want[i] | want[i][v];
          cand_fit[i]  = cand_fit[i] | fit[i][v];
          cand_vc[i]   = cand_vc[i] | target_vc[i][v];
          cand_len[i]  = cand_len[i] | info_i[i][v].len;
        end
      end

      // The high bit leads the input's priority, so the candidate is high
      // exactly when an eligible header is. Taking it from the requests
      // keeps the input arbiter off the output order.
      cand_high[i] = |(eligible[i] & high_i[i]);
    end
  end

  assign req_len_o  = cand_len;
  assign req_high_o = cand_high;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) req_vc_o[o][i] = cand_vc[i][o];
    end
  end

  // --------------------------------------------------------------------------
  // Output stage: one admission or claim per output
  // --------------------------------------------------------------------------

  // Across inputs the high bit counts first, then one least-recently-served
  // order shared by all outputs. Every output grants on its own, and a
  // candidate that wins nothing moves up past each input that won.
  logic [Ports-1:0][Ports-1:0] order;
  logic [Ports-1:0][Ports-1:0] ahead;
  logic [Ports-1:0][Ports-1:0] out_gnt;
  logic [Ports-1:0][Ports-1:0] won;
  logic [Ports-1:0]            granted;

  for (genvar i = 0; i < Ports; i++) begin : g_order_row
    for (genvar j = 0; j < Ports; j++) begin : g_order_col
      if (i < j) begin : g_flop
        logic first_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            first_q <= 1'b1;
          end else if (granted[i] && !granted[j]) begin
            first_q <= 1'b0;
          end else if (granted[j] && !granted[i]) begin
            first_q <= 1'b1;
          end
        end

        assign order[i][j] = first_q;
      end else if (i > j) begin : g_mirror
        assign order[i][j] = !g_order_row[j].g_order_col[i].g_flop.first_q;
      end else begin : g_diag
        assign order[i][j] = 1'b0;
      end
    end
  end

  assign order_o = order;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int j = 0; j < Ports; j++) begin
        ahead[j][i] = (cand_high[j] && !cand_high[i]) ||
            ((cand_high[j] == cand_high[i]) && order[j][i]);
      end
    end
    for (int o = 0; o < Ports; o++) begin
      for (int i = 0; i < Ports; i++) begin
        out_gnt[o][i] = cand_want[i][o];
        for (int j = 0; j < Ports; j++) begin
          if (j != i && cand_want[j][o] && ahead[j][i]) out_gnt[o][i] = 1'b0;
        end
        won[i][o] = out_gnt[o][i];
      end
    end
    for (int i = 0; i < Ports; i++) begin
      granted[i] = |(won[i] & cand_want[i]);
    end
  end

  logic [Ports-1:0]                claim_set;
  vc_t  [Ports-1:0]                claim_set_vc;
  logic [Ports-1:0][ PortBits-1:0] claim_set_in;
  logic [Ports-1:0][VcIdxBits-1:0] claim_set_owner;
  logic [Ports-1:0]                admitted_in;

  assign top_o = out_gnt;

  always_comb begin
    admitted_in = '0;
    for (int o = 0; o < Ports; o++) begin
      gnt_o[o]           = '0;
      admit_o[o]         = 1'b0;
      admit_vc_o[o]      = '0;
      claim_set[o]       = 1'b0;
      claim_set_vc[o]    = '0;
      claim_set_in[o]    = '0;
      claim_set_owner[o] = '0;
      for (int i = 0; i < Ports; i++) begin
        // The VC follows the top request whether or not it is admitted. It
        // is read only with admit_o, and leaving the fit term off it
        // shortens the path to the outputs.
        if (out_gnt[o][i]) admit_vc_o[o] = admit_vc_o[o] | cand_vc[i][o];
        if (out_gnt[o][i]) begin
          if (cand_fit[i][o]) begin
            gnt_o[o][i]    = 1'b1;
            admit_o[o]     = 1'b1;
            admitted_in[i] = 1'b1;
          end else begin
            claim_set[o]    = 1'b1;
            claim_set_vc[o] = cand_vc[i][o];
            claim_set_in[o] = PortBits'(i);
            for (int v = 0; v < NumVcs; v++) begin
              if (cand[i][v]) claim_set_owner[o] = VcIdxBits'(v);
            end
          end
        end
      end
    end
  end

  // A served header moves behind the other headers of its input
  always_comb begin
    for (int i = 0; i < Ports; i++) input_served[i] = granted[i] ? cand[i] : '0;
  end

  assign cand_o = cand;

  // A multicast header asks the switch for every branch that fits
  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      spec_valid_o[i] = |(cand[i] & whole_fit[i]);
      spec_port_o[i]  = cand_want[i];
    end
  end

  // --------------------------------------------------------------------------
  // Claim registers
  // --------------------------------------------------------------------------

  // A claim ends when its owner is admitted on any output, or for a
  // multicast owner on the claimed output
  logic [Ports-1:0] claim_done;

  always_comb begin
    for (int o = 0; o < Ports; o++) begin
      claim_done[o] = 1'b0;
      for (int i = 0; i < Ports; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (claim_q[o].valid && claim_q[o].in == PortBits'(i) &&
              claim_q[o].owner == VcIdxBits'(v) && cand[i][v] &&
              (info_i[i][v].mcast ? gnt_o[o][i] : admitted_in[i])) begin
            claim_done[o] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      for (int o = 0; o < Ports; o++) begin
        if (claim_set[o]) begin
          claim_q[o] <= '{
              valid: 1'b1,
              vc: claim_set_vc[o],
              in: claim_set_in[o],
              owner: claim_set_owner[o]
          };
        end else if (claim_done[o]) begin
          claim_q[o].valid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar o = 0; o < Ports; o++) begin : g_check
    a_one_admit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o[o]));
    a_one_top :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(top_o[o]));
    a_admit_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) admit_o[o] == (|gnt_o[o]));
    a_claim_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claim_set[o] |-> !claim_q[o].valid);
    a_admit_not_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     admit_o[o] && claim_q[o].valid && admit_vc_o[o] == claim_q[o].vc
                     |-> claim_done[o]);
    a_local_vc0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     admit_o[o] && o == int'(WnPortLocal) |-> admit_vc_o[o] == '0);
  end

  logic [Ports-1:0] cand_mcast;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      cand_mcast[i] = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        if (cand[i][v]) cand_mcast[i] = info_i[i][v].mcast;
      end
    end
  end

  for (genvar i = 0; i < Ports; i++) begin : g_in_check
    a_cand_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand[i]));
    a_unicast_one_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     spec_valid_o[i] && !cand_mcast[i] |-> $onehot(
        spec_port_o[i]
    ));
    a_spec_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     spec_valid_o[i] |-> spec_port_o[i] != '0);
    for (genvar v = 0; v < NumVcs; v++) begin : g_asks
      a_asks_any_want :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       hdr_req_i[i][v] |-> asks[i][v] == (|want[i][v]));
    end
    a_cand_high :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cand_high[i] == |(cand[i] & high_i[i]));
  end

  for (genvar i = 0; i < Ports; i++) begin : g_branch_check
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_branch_of_route :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (branch_i[i][v] & ~info_i[i][v].route.cand) == '0);
      a_branch_mcast :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       branch_i[i][v] != '0 |-> info_i[i][v].mcast);
    end
  end

  if (Cfg.vc_mcast == 0) begin : g_no_mcast
    for (genvar i = 0; i < Ports; i++) begin : g_in
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        a_no_mcast :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         hdr_req_i[i][v] |-> !info_i[i][v].mcast);
      end
    end
  end
`endif

endmodule
