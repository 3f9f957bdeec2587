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
    input  logic       [ WnVcBits-1:0]                send_vc_i,
    input  logic                                      send_tail_i,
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
  // Admission accounting
  // --------------------------------------------------------------------------

  // charged_q counts flits admitted to a VC and not yet returned. The first
  // ResFlits of it sit in the VC's own reservation and the rest in shared
  // space, which holds because admission fills the reservation first and a
  // returned credit empties shared space first.
  logic [   NumVcs-1:0][WnCntBits-1:0] charged_q;
  logic [   NumVcs-1:0]                busy_q;
  logic [WnCntBits-1:0]                shared_used_q;

  logic [   NumVcs-1:0]                admit_hit;
  logic [   NumVcs-1:0]                credit_hit;
  logic [   NumVcs-1:0]                send_hit;
  logic [   NumVcs-1:0]                tail_hit;
  logic                                credit_from_shared;

  always_comb begin
    credit_from_shared = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      admit_hit[v]  = admit_i && (admit_vc_i == WnVcBits'(v));
      credit_hit[v] = credit_q.valid && (credit_q.vc == WnVcBits'(v));
      send_hit[v]   = send_i && (send_vc_i == WnVcBits'(v));
      tail_hit[v]   = send_hit[v] && send_tail_i;
      if (credit_hit[v] && !McMask[v]) credit_from_shared = (charged_q[v] > Res);
    end
  end

  // --------------------------------------------------------------------------
  // State after the returned credit
  // --------------------------------------------------------------------------

  // Everything here comes from registers, so the late admission only has to
  // subtract from it and compare.
  logic [   NumVcs-1:0][WnCntBits-1:0] charged_base;
  logic [   NumVcs-1:0][WnCntBits-1:0] res_room;
  logic [   NumVcs-1:0][WnCntBits-1:0] room_base;
  logic [   NumVcs-1:0][WnCntBits-1:0] spare_max;
  logic [   NumVcs-1:0][WnCntBits-1:0] spare_one;
  logic [   NumVcs-1:0]                fits_max;
  logic [   NumVcs-1:0]                fits_one;
  logic [WnCntBits-1:0]                shared_base;
  logic [WnCntBits-1:0]                shared_free;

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
        spare_max[v] = '1;
        spare_one[v] = '1;
      end else begin
        room_base[v] = res_room[v] + shared_free;
        fits_max[v]  = (shared_free >= need_max);
        fits_one[v]  = (shared_free >= need_one);
        spare_max[v] = shared_free - need_max;
        spare_one[v] = shared_free - need_one;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  logic [WnCntBits-1:0] admit_len;
  logic [WnCntBits-1:0] admit_room;
  logic [WnCntBits-1:0] admit_to_shared;
  logic                 admit_unicast;

  always_comb begin
    admit_len     = WnCntBits'(admit_len_i);
    admit_room    = '0;
    admit_unicast = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      if (admit_hit[v]) begin
        admit_room    = res_room[v];
        admit_unicast = !McMask[v];
      end
    end
    admit_to_shared = (admit_unicast && admit_len > admit_room) ? admit_len - admit_room : '0;
  end

  // A multicast VC never draws on shared space, so only a unicast admission
  // lowers the room of the other VCs.
  logic [   NumVcs-1:0][WnCntBits-1:0] charged_next;
  logic [   NumVcs-1:0][WnCntBits-1:0] room_next;
  logic [   NumVcs-1:0]                busy_next;
  logic [   NumVcs-1:0]                can_max_next;
  logic [   NumVcs-1:0]                can_one_next;
  logic [WnCntBits-1:0]                shared_used_next;

  always_comb begin
    shared_used_next = shared_base + admit_to_shared;
    for (int v = 0; v < NumVcs; v++) begin
      charged_next[v] = charged_base[v] + (admit_hit[v] ? admit_len : '0);
      busy_next[v]    = admit_hit[v] || (busy_q[v] && !tail_hit[v]);
      if (admit_hit[v]) begin
        room_next[v] = room_base[v] - admit_len;
      end else if (McMask[v]) begin
        room_next[v] = room_base[v];
      end else begin
        room_next[v] = room_base[v] - admit_to_shared;
      end
      can_max_next[v] = !busy_next[v] && fits_max[v] &&
          (McMask[v] || spare_max[v] >= admit_to_shared);
      can_one_next[v] = !busy_next[v] && fits_one[v] &&
          (McMask[v] || spare_one[v] >= admit_to_shared);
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
  // Registered admit flags and free space
  // --------------------------------------------------------------------------

  logic [NumVcs-1:0]                can_max_q;
  logic [NumVcs-1:0]                can_one_q;
  logic [NumVcs-1:0][WnCntBits-1:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_max_q <= '0;
      can_one_q <= '0;
      free_q    <= '0;
    end else begin
      can_max_q <= can_max_next;
      can_one_q <= can_one_next;
      free_q    <= room_next;
    end
  end

  assign can_max_o = can_max_q;
  assign can_one_o = can_one_q;
  assign free_o    = free_q;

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

  logic [NumVcs-1:0] admit_fits;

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
  a_send_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_i |-> |(send_hit & busy_q));
  a_tail_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |tail_hit |=> !(|($past(
      tail_hit
  ) & busy_q)));
  a_no_admit_on_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(admit_hit & tail_hit)));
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
