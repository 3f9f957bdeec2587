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
    parameter int unsigned                   MaxLen      = ResFlits,
    parameter int unsigned                   Inputs      = 1,
    // The port's VCs are VcBase to VcBase + NumVcs - 1 of the link. With
    // OtherVcs set, requests, releases and credits may name VCs of the link
    // that another instance keeps, and this one then leaves its state as it is.
    parameter int unsigned                   VcBase      = 0,
    parameter bit                            OtherVcs    = 1'b0
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic       [   Inputs-1:0]                admit_i,
    input  logic       [   Inputs-1:0][ WnVcBits-1:0] admit_vc_i,
    input  logic       [   Inputs-1:0][WnLenBits-1:0] admit_len_i,
    input  logic                                      send_i,
    input  logic       [   Inputs-1:0]                release_i,
    input  logic       [   Inputs-1:0][ WnVcBits-1:0] release_vc_i,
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

  // The credit is kept decoded, so that the charge arithmetic starts from a
  // register rather than from a VC compare
  logic              credit_valid_q;
  logic [NumVcs-1:0] credit_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= 1'b0;
      credit_hit_q   <= '0;
    end else begin
      credit_valid_q <= credit_i.valid && (!OtherVcs ||
          (32'(credit_i.vc) - VcBase < NumVcs));
      for (int v = 0; v < NumVcs; v++) begin
        credit_hit_q[v] <= credit_i.valid && (credit_i.vc == WnVcBits'(VcBase + v));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit count
  // --------------------------------------------------------------------------

  logic [WnCntBits-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= Total;
    end else if (send_i != credit_valid_q) begin
      count_q <= send_i ? count_q - 1'b1 : count_q + 1'b1;
    end
  end

  assign credits_o = count_q + WnCntBits'(credit_valid_q);

  // --------------------------------------------------------------------------
  // State after the returned credit
  // --------------------------------------------------------------------------

  // charged_q counts flits admitted to a VC and not yet returned. The first
  // ResFlits of it sit in the VC's own reservation and the rest in shared
  // space, which holds because admission fills the reservation first and a
  // returned credit empties shared space first.
  logic [   NumVcs-1:0][WnCntBits-1:0] charged_q;
  logic [   NumVcs-1:0]                busy_q;
  logic [WnCntBits-1:0]                shared_used_q;

  logic                                credit_from_shared;

  always_comb begin
    credit_from_shared = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      if (credit_hit_q[v] && !McMask[v] && charged_q[v] > Res) credit_from_shared = 1'b1;
    end
  end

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

  // The room with and without the credit is taken from the registers, and
  // the credit selects between them.
  always_comb begin
    shared_base = credit_from_shared ? shared_used_q - 1'b1 : shared_used_q;
    shared_free = credit_from_shared ? Shared - shared_used_q + 1'b1 : Shared - shared_used_q;
    for (int v = 0; v < NumVcs; v++) begin
      logic [WnCntBits-1:0] room_kept;
      logic [WnCntBits-1:0] room_back;
      logic [WnCntBits-1:0] need_max;
      logic [WnCntBits-1:0] need_one;

      room_kept       = (charged_q[v] >= Res) ? '0 : Res - charged_q[v];
      room_back       = (charged_q[v] > Res) ? '0 : Res + 1'b1 - charged_q[v];
      charged_base[v] = credit_hit_q[v] ? charged_q[v] - 1'b1 : charged_q[v];
      res_room[v]     = credit_hit_q[v] ? room_back : room_kept;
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
  // charge, so that the requests only select among them.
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
  // Outcome of each request
  // --------------------------------------------------------------------------

  // Every requester's VC and length select its outcome from the table above
  // while the requesters are still being arbitrated. The grant then only
  // picks one outcome.
  //
  // A VC admitted and released on one edge took a one-flit packet, and its
  // flags then follow from the room left after that one flit.
  logic [NumVcs-1:0] max_self;
  logic [NumVcs-1:0] one_self;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      max_self[v] = (room_base[v] > MaxFit);
      one_self[v] = (room_base[v] > WnCntBits'(1));
    end
  end

  logic [Inputs-1:0][   NumVcs-1:0] req_hit;
  logic [Inputs-1:0][WnCntBits-1:0] req_charged;
  logic [Inputs-1:0][WnCntBits-1:0] req_shared;
  logic [Inputs-1:0][   NumVcs-1:0] req_max;
  logic [Inputs-1:0][   NumVcs-1:0] req_one;
  logic [Inputs-1:0]                req_other;

  always_comb begin
    for (int r = 0; r < Inputs; r++) begin
      logic [NumVcs-1:0][Steps-1:0] pick;

      // An admitted packet has at least one flit, so no request picks k = 0
      for (int u = 0; u < NumVcs; u++) begin
        req_hit[r][u] = (admit_vc_i[r] == WnVcBits'(VcBase + u));
        pick[u][0]    = 1'b0;
        for (int k = 1; k < Steps; k++) begin
          pick[u][k] = req_hit[r][u] && (admit_len_i[r] == WnLenBits'(k));
        end
      end

      // A request for another instance's VC leaves this state as it is
      req_other[r]   = OtherVcs && req_hit[r] == '0;
      req_charged[r] = '0;
      req_shared[r]  = req_other[r] ? shared_base : '0;
      for (int u = 0; u < NumVcs; u++) begin
        for (int k = 0; k < Steps; k++) begin
          req_charged[r] = req_charged[r] | ({WnCntBits{pick[u][k]}} & charged_plus[u][k]);
          req_shared[r]  = req_shared[r] | ({WnCntBits{pick[u][k]}} & shared_after[u][k]);
        end
      end
      for (int v = 0; v < NumVcs; v++) begin
        req_max[r][v] = |(pick & max_ok[v]) || (req_hit[r][v] && max_self[v]) || req_other[r];
        req_one[r][v] = |(pick & one_ok[v]) || (req_hit[r][v] && one_self[v]) || req_other[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  // admit_i is one-hot over the requesters, so each next-state bit is a
  // single AND-OR of the request outcomes
  logic                 admit_any;
  logic [   NumVcs-1:0] admit_hit;
  logic [WnCntBits-1:0] charged_admit;
  logic [WnCntBits-1:0] shared_admit;
  logic [   NumVcs-1:0] max_admit;
  logic [   NumVcs-1:0] one_admit;

  always_comb begin
    admit_any     = |admit_i;
    admit_hit     = '0;
    charged_admit = '0;
    shared_admit  = '0;
    max_admit     = '0;
    one_admit     = '0;
    for (int r = 0; r < Inputs; r++) begin
      admit_hit     = admit_hit | ({NumVcs{admit_i[r]}} & req_hit[r]);
      charged_admit = charged_admit | ({WnCntBits{admit_i[r]}} & req_charged[r]);
      shared_admit  = shared_admit | ({WnCntBits{admit_i[r]}} & req_shared[r]);
      max_admit     = max_admit | ({NumVcs{admit_i[r]}} & req_max[r]);
      one_admit     = one_admit | ({NumVcs{admit_i[r]}} & req_one[r]);
    end
  end

  // --------------------------------------------------------------------------
  // Release
  // --------------------------------------------------------------------------

  // Each requester's release VC is decoded before the switch grant, and the
  // one-hot release_i then only selects it
  logic [Inputs-1:0][NumVcs-1:0] req_release;
  logic [NumVcs-1:0]             release_hit;

  always_comb begin
    release_hit = '0;
    for (int r = 0; r < Inputs; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        req_release[r][v] = (release_vc_i[r] == WnVcBits'(VcBase + v));
      end
      release_hit = release_hit | ({NumVcs{release_i[r]}} & req_release[r]);
    end
  end

  logic [   NumVcs-1:0][WnCntBits-1:0] charged_next;
  logic [   NumVcs-1:0]                busy_next;
  logic [   NumVcs-1:0]                can_max_next;
  logic [   NumVcs-1:0]                can_one_next;
  logic [WnCntBits-1:0]                shared_used_next;

  always_comb begin
    shared_used_next = admit_any ? shared_admit : shared_base;
    for (int v = 0; v < NumVcs; v++) begin
      charged_next[v] = admit_hit[v] ? charged_admit : charged_base[v];
      busy_next[v]    = (busy_q[v] || admit_hit[v]) && !release_hit[v];
      can_max_next[v] = !busy_next[v] && fits_max[v] && (!admit_any || max_admit[v]);
      can_one_next[v] = !busy_next[v] && fits_one[v] && (!admit_any || one_admit[v]);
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

  logic [ WnVcBits-1:0] admit_vc;
  logic [WnCntBits-1:0] admit_len;
  logic [   NumVcs-1:0] admit_fits;
  logic [ WnVcBits-1:0] release_vc;
  logic [   NumVcs-1:0] release_hit_q;

  always_comb begin
    admit_vc   = '0;
    admit_len  = '0;
    release_vc = '0;
    for (int r = 0; r < Inputs; r++) begin
      if (admit_i[r]) begin
        admit_vc  = admit_vc | admit_vc_i[r];
        admit_len = admit_len | WnCntBits'(admit_len_i[r]);
      end
      if (release_i[r]) release_vc = release_vc | release_vc_i[r];
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      admit_fits[v] = McMask[v] ? (admit_len <= res_room[v]) : (admit_len <= room_base[v]);
    end
  end

  logic admit_single;
  logic release_single;

  assign admit_single   = $onehot0(admit_i);
  assign release_single = $onehot0(release_i);

  // Released VCs of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_hit_q <= '0;
    else release_hit_q <= release_hit;
  end

  // Charged flits cover every flit sent and not yet returned
  logic [   NumVcs-1:0] charged_any;
  logic [   NumVcs-1:0] charge_bound;
  logic [WnCntBits+3:0] charged_sum;

  always_comb begin
    charged_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      charged_any[v]  = charged_q[v] != '0;
      charge_bound[v] = charged_q[v] <= (McMask[v] ? Res : Res + Shared);
      charged_sum     = charged_sum + (WnCntBits + 4)'(charged_q[v]);
    end
  end

  // With OtherVcs, an admission or release of another instance's VC is
  // checked there
  logic admit_here;
  logic release_here;

  assign admit_here   = admit_any && !(OtherVcs && admit_hit == '0);
  assign release_here = (|release_i) && !(OtherVcs && release_hit == '0);

  a_admit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!admit_here || (32'(admit_vc) - VcBase < NumVcs &&
                                   admit_len != '0 &&
                                   admit_len <= MaxFit && |(admit_hit & admit_fits) &&
                                   !(|(admit_hit & busy_q)))) && admit_single);

  // A released VC is busy or admitted now and free on the next cycle
  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!release_here || (32'(release_vc) - VcBase < NumVcs &&
                                      |(release_hit & (busy_q | admit_hit)))) &&
                   (!(|(admit_hit & release_hit)) || admit_len == WnCntBits'(1)) &&
                   !(|(release_hit_q & busy_q)) && release_single);

  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!credit_valid_q || |(credit_hit_q & charged_any)) &&
                   (!send_i || count_q != '0) && credits_o <= Total && shared_used_q <= Shared &&
                   (WnCntBits + 4)'(Total - count_q) <= charged_sum && &charge_bound);
`endif

endmodule
