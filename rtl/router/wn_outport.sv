// ============================================================================
// wn_outport.sv : credit and admission state of one output
// ============================================================================

module wn_outport
  import wn_pkg::*;
#(
    parameter int unsigned                   NumVcs      = 5,
    parameter int unsigned                   ResFlits    = 9,
    parameter int unsigned                   SharedFlits = 18,
    parameter logic        [2**WnVcBits-1:0] McMask      = '0,
    parameter int unsigned                   MaxLen      = ResFlits
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      admit_i,
    input  logic       [ WnVcBits-1:0]                admit_vc_i,
    input  logic       [WnLenBits-1:0]                admit_len_i,
    input  logic                                      send_i,
    input  logic                                      release_i,
    input  logic       [ WnVcBits-1:0]                release_vc_i,
    input  wn_credit_t                                credit_i,
    output logic       [   NumVcs-1:0]                can_max_o,
    output logic       [   NumVcs-1:0]                can_one_o,
    output logic       [   NumVcs-1:0][WnCntBits-1:0] free_o,
    output logic       [WnCntBits-1:0]                credits_o
);

  localparam int unsigned TotalFlits = NumVcs * ResFlits + SharedFlits;

  localparam logic [WnCntBits-1:0] Res = WnCntBits'(ResFlits);
  localparam logic [WnCntBits-1:0] Shared = WnCntBits'(SharedFlits);
  localparam logic [WnCntBits-1:0] Total = WnCntBits'(TotalFlits);
  localparam logic [WnCntBits-1:0] MaxFit = WnCntBits'(MaxLen);
  localparam int unsigned Steps = MaxLen + 1;

  // --------------------------------------------------------------------------
  // Returned credit register
  // --------------------------------------------------------------------------

  wn_credit_t credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_i;
    end
  end

  // --------------------------------------------------------------------------
  // Credit count
  // --------------------------------------------------------------------------

  logic [WnCntBits-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= Total;
    end else if (send_i != credit_q.valid) begin
      count_q <= send_i ? count_q - 1'b1 : count_q + 1'b1;
    end
  end

  assign credits_o = count_q + WnCntBits'(credit_q.valid);

  // --------------------------------------------------------------------------
  // Admission decode
  // --------------------------------------------------------------------------

  // charged_q counts flits admitted to a VC and not yet returned. The first
  // ResFlits of it sit in the VC's own reservation and the rest in shared
  // space, which holds because admission fills the reservation first and a
  // returned credit empties shared space first.
  logic [   NumVcs-1:0][WnCntBits-1:0] charged_q;
  logic [   NumVcs-1:0]                busy_q;
  logic [WnCntBits-1:0]                shared_used_q;

  logic [   NumVcs-1:0]                vc_hit;
  logic [   NumVcs-1:0]                admit_hit;
  logic [    Steps-1:0]                len_hot;
  logic [   NumVcs-1:0]                credit_hit;
  logic [   NumVcs-1:0]                release_hit;
  logic                                credit_from_shared;

  always_comb begin
    credit_from_shared = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      vc_hit[v]      = (admit_vc_i == WnVcBits'(v));
      admit_hit[v]   = admit_i && vc_hit[v];
      credit_hit[v]  = credit_q.valid && (credit_q.vc == WnVcBits'(v));
      release_hit[v] = release_i && (release_vc_i == WnVcBits'(v));
      if (credit_hit[v] && !McMask[v]) credit_from_shared = (charged_q[v] > Res);
    end
    for (int k = 0; k < Steps; k++) len_hot[k] = (admit_len_i == WnLenBits'(k));
  end

  // --------------------------------------------------------------------------
  // State after the returned credit
  // --------------------------------------------------------------------------

  logic [   NumVcs-1:0][WnCntBits-1:0] charged_base;
  logic [   NumVcs-1:0][WnCntBits-1:0] res_room;
  logic [   NumVcs-1:0][WnCntBits-1:0] room_base;
  logic [   NumVcs-1:0]                fits_max;
  logic [   NumVcs-1:0]                fits_one;
  logic [WnCntBits-1:0]                shared_base;
  logic [WnCntBits-1:0]                shared_free;

  // Headroom left for a maximum-size or a one-flit packet after k flits go
  // to shared space
  logic [   NumVcs-1:0][    Steps-1:0] max_after;
  logic [   NumVcs-1:0][    Steps-1:0] one_after;

  always_comb begin
    shared_base = shared_used_q - WnCntBits'(credit_from_shared);
    shared_free = Shared - shared_base;
    for (int v = 0; v < NumVcs; v++) begin
      logic [WnCntBits-1:0] need_max;
      logic [WnCntBits-1:0] need_one;

      charged_base[v] = charged_q[v] - WnCntBits'(credit_hit[v]);
      res_room[v]     = (charged_base[v] >= Res) ? '0 : Res - charged_base[v];
      need_max        = (res_room[v] >= MaxFit) ? '0 : MaxFit - res_room[v];
      need_one        = (res_room[v] != '0) ? '0 : WnCntBits'(1);

      if (McMask[v]) begin
        room_base[v] = res_room[v];
        fits_max[v]  = (need_max == '0);
        fits_one[v]  = (need_one == '0);
        max_after[v] = '1;
        one_after[v] = '1;
      end else begin
        room_base[v] = res_room[v] + shared_free;
        fits_max[v]  = (shared_free >= need_max);
        fits_one[v]  = (shared_free >= need_one);
        for (int k = 0; k < Steps; k++) begin
          max_after[v][k] = (shared_free - need_max >= WnCntBits'(k));
          one_after[v][k] = (shared_free - need_one >= WnCntBits'(k));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidate next state
  // --------------------------------------------------------------------------

  // Every outcome is computed from registers for each VC and each possible
  // charge, so that the late admission only selects among them.
  logic [NumVcs-1:0][    Steps-1:0][    Steps-1:0] split_hot;
  logic [NumVcs-1:0][    Steps-1:0][WnCntBits-1:0] charged_plus;
  logic [ Steps-1:0][WnCntBits-1:0]                shared_plus;

  always_comb begin
    for (int k = 0; k < Steps; k++) shared_plus[k] = shared_base + WnCntBits'(k);
    for (int v = 0; v < NumVcs; v++) begin
      for (int k = 0; k < Steps; k++) begin
        logic [WnCntBits-1:0] over;

        over = (WnCntBits'(k) > res_room[v]) ? WnCntBits'(k) - res_room[v] : '0;
        for (int j = 0; j < Steps; j++) begin
          split_hot[v][k][j] = McMask[v] ? (j == 0) : (over == WnCntBits'(j));
        end
        charged_plus[v][k] = charged_base[v] + WnCntBits'(k);
      end
    end
  end

  // Shared space and the admit flags of VC v after a packet of k flits is
  // admitted to VC u, for every u and k
  logic [NumVcs-1:0][ Steps-1:0][WnCntBits-1:0] shared_after;
  logic [NumVcs-1:0][NumVcs-1:0][    Steps-1:0] max_ok;
  logic [NumVcs-1:0][NumVcs-1:0][    Steps-1:0] one_ok;

  always_comb begin
    for (int u = 0; u < NumVcs; u++) begin
      for (int k = 0; k < Steps; k++) begin
        shared_after[u][k] = '0;
        for (int j = 0; j < Steps; j++) begin
          if (split_hot[u][k][j]) shared_after[u][k] = shared_after[u][k] | shared_plus[j];
        end
        for (int v = 0; v < NumVcs; v++) begin
          max_ok[v][u][k] = (u != v) && (McMask[v] || |(split_hot[u][k] & max_after[v]));
          one_ok[v][u][k] = (u != v) && (McMask[v] || |(split_hot[u][k] & one_after[v]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  // The outcome of an admission is selected from the table above by the VC
  // and length, and admit_i, the latest input, picks between it and the
  // idle outcome last. admit_pick is one-hot in the VC and length.
  logic [NumVcs-1:0][Steps-1:0] admit_pick;

  always_comb begin
    for (int u = 0; u < NumVcs; u++) begin
      for (int k = 0; k < Steps; k++) admit_pick[u][k] = vc_hit[u] && len_hot[k];
    end
  end

  logic [   NumVcs-1:0][WnCntBits-1:0] charged_next;
  logic [   NumVcs-1:0]                busy_next;
  logic [   NumVcs-1:0]                max_self;
  logic [   NumVcs-1:0]                one_self;
  logic [   NumVcs-1:0]                can_max_next;
  logic [   NumVcs-1:0]                can_one_next;
  logic [WnCntBits-1:0]                shared_used_next;

  always_comb begin
    logic [WnCntBits-1:0] shared_admit;

    shared_admit = '0;
    for (int u = 0; u < NumVcs; u++) begin
      for (int k = 0; k < Steps; k++) begin
        shared_admit = shared_admit | ({WnCntBits{admit_pick[u][k]}} & shared_after[u][k]);
      end
    end
    shared_used_next = admit_i ? shared_admit : shared_base;

    for (int v = 0; v < NumVcs; v++) begin
      logic [WnCntBits-1:0] charged_admit;
      logic                 max_admit;
      logic                 one_admit;

      charged_admit = '0;
      for (int k = 0; k < Steps; k++) begin
        charged_admit = charged_admit | ({WnCntBits{len_hot[k]}} & charged_plus[v][k]);
      end

      // A VC admitted and released on one edge took a one-flit packet, and
      // its flags then follow from the room left after that one flit.
      max_self[v]     = admit_hit[v] && (room_base[v] > MaxFit);
      one_self[v]     = admit_hit[v] && (room_base[v] > WnCntBits'(1));
      max_admit       = |(admit_pick & max_ok[v]) || max_self[v];
      one_admit       = |(admit_pick & one_ok[v]) || one_self[v];

      charged_next[v] = admit_hit[v] ? charged_admit : charged_base[v];
      busy_next[v]    = (busy_q[v] || admit_hit[v]) && !release_hit[v];
      can_max_next[v] = !busy_next[v] && fits_max[v] && (!admit_i || max_admit);
      can_one_next[v] = !busy_next[v] && fits_one[v] && (!admit_i || one_admit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q     <= '0;
      busy_q        <= '0;
      shared_used_q <= '0;
    end else begin
      charged_q     <= charged_next;
      busy_q        <= busy_next;
      shared_used_q <= shared_used_next;
    end
  end

  // --------------------------------------------------------------------------
  // Registered admit flags
  // --------------------------------------------------------------------------

  logic [NumVcs-1:0] can_max_q;
  logic [NumVcs-1:0] can_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_max_q <= '0;
      can_one_q <= '0;
    end else begin
      can_max_q <= can_max_next;
      can_one_q <= can_one_next;
    end
  end

  assign can_max_o = can_max_q;
  assign can_one_o = can_one_q;

  // --------------------------------------------------------------------------
  // Free space
  // --------------------------------------------------------------------------

  // Free space after the last admission and returned credit, which is the
  // charge held in the registers. It feeds only the registered output
  // preference, so it is decoded here rather than after the admission grant.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [WnCntBits-1:0] res_left;

      res_left  = (charged_q[v] >= Res) ? '0 : Res - charged_q[v];
      free_o[v] = McMask[v] ? res_left : res_left + (Shared - shared_used_q);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NumVcs >= 1 && NumVcs <= 2 ** WnVcBits)
    else $fatal(1, "wn_outport: NumVcs out of range");
    assert (MaxLen >= 1 && MaxLen <= ResFlits)
    else $fatal(1, "wn_outport: MaxLen above the reservation");
    assert (TotalFlits < 2 ** WnCntBits)
    else $fatal(1, "wn_outport: buffer too deep for the counters");
  end

  logic [WnCntBits-1:0] admit_len;
  logic [   NumVcs-1:0] admit_fits;

  assign admit_len = WnCntBits'(admit_len_i);

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      admit_fits[v] = McMask[v] ? (admit_len <= res_room[v]) : (admit_len <= room_base[v]);
    end
  end

  a_admit_vc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_i |-> admit_vc_i < WnVcBits'(NumVcs));
  a_admit_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_i |-> admit_len_i != '0 && admit_len <= MaxFit);
  a_admit_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> |(admit_hit & admit_fits));
  a_admit_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> !(|(admit_hit & busy_q)));
  a_release_vc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_i |-> release_vc_i < WnVcBits'(NumVcs));
  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_i |-> |(release_hit & (busy_q | admit_hit)));
  a_release_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |release_hit |=> !(|($past(
      release_hit
  ) & busy_q)));
  a_release_one_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |(admit_hit & release_hit) |-> admit_len_i == WnLenBits'(1));
  logic [NumVcs-1:0] charged_any;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) charged_any[v] = (charged_q[v] != '0);
  end

  a_credit_charged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_q.valid |-> |(credit_hit & charged_any));
  a_count_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_i |-> count_q != '0);
  a_count_ceiling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_o <= Total);
  a_shared_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_used_q <= Shared);

  // Charged flits cover every flit sent and not yet returned
  logic [WnCntBits+3:0] charged_sum;

  always_comb begin
    charged_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      charged_sum = charged_sum + (WnCntBits + 4)'(charged_q[v]);
    end
  end

  a_charged_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (WnCntBits + 4)'(Total - count_q) <= charged_sum);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
    if (McMask[v]) begin : g_mc
      a_mc_reservation_only :
      assert property (@(posedge clk_i) disable iff (!rst_ni) charged_q[v] <= Res);
    end else begin : g_uc
      a_charge_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) charged_q[v] <= Res + Shared);
    end
  end
`endif

endmodule
