// ============================================================================
// tb_receive.sv : downstream buffer model returning credits
// ============================================================================

module tb_receive
  import wn_pkg::*;
  import tb_router_pkg::*;
#(
    parameter wn_cfg_t     Cfg         = WnCfgDefault,
    parameter type         flit_t      = logic,
    parameter int unsigned Index       = 0,
    parameter int unsigned NumVcs      = 1,
    parameter int unsigned Depth       = 1,
    parameter int unsigned ResFlits    = 1,
    parameter int unsigned SharedFlits = 0,
    parameter int unsigned SharedVcs   = 0,
    // Nonzero: VC 1 is the reduction engine's input of RedFlits flits, kept
    // and counted apart from the buffer of Depth flits that VC 0 uses
    parameter int unsigned RedFlits    = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  flit_t                      flit_i,
    output wn_credit_t                 credit_o,
    output logic       [WnCntBits-1:0] occupancy_o,
    output logic       [WnCntBits-1:0] red_occupancy_o
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  int unsigned count [NumVcs];
  int unsigned total;


  // VCs below SharedVcs draw on the shared space beyond their reservation,
  // the others hold their reservation only
  function automatic void check_space();
    int unsigned over;
    over = 0;
    if (RedFlits != 0) begin
      if (count[NumVcs-1] > RedFlits) begin
        tb_error($sformatf("receiver %0d: reduction VC holds %0d flits of %0d", Index, count[NumVcs-1],
                           RedFlits));
      end
      if (count[NumVcs-1] > red_peak) red_peak = count[NumVcs-1];
      if (count[0] > Depth) begin
        tb_error($sformatf("receiver %0d: %0d flits in a buffer of %0d", Index, count[0], Depth));
      end
      return;
    end
    if (total > Depth) begin
      tb_error($sformatf("receiver %0d: %0d flits in a buffer of %0d", Index, total, Depth));
    end
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (count[v] > ResFlits) begin
        if (v >= SharedVcs) begin
          tb_error($sformatf(
                   "receiver %0d: VC %0d holds %0d flits beyond its reservation", Index, v, count[v]
                   ));
        end
        over += count[v] - ResFlits;
      end
    end
    if (over > SharedFlits) begin
      tb_error($sformatf("receiver %0d: shared space overrun, %0d of %0d", Index, over, SharedFlits
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drain, then accept
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned vc;
    int unsigned full    [$];
    bit          drain;
    bit          drained;
    bit          red_drained;
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVcs; v++) count[v] = 0;
      total = 0;
      credit_o        <= '0;
      occupancy_o     <= '0;
      red_occupancy_o <= '0;
    end else begin
      credit_o <= '0;
      drained = 1'b0;
      red_drained = 1'b0;

      if (drain_period[Index] > 0) drain = (cycle % drain_period[Index]) == 0;
      else drain = chance(drain_pct[Index]);
      full.delete();
      if (drain && total > 0) begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          if (count[v] > 0 && !(RedFlits != 0 && v == 1 && red_hold)) full.push_back(v);
        end
      end
      if (drain && full.size() > 0) begin
        vc = full[rnd_below(full.size())];
        count[vc]--;
        total--;
        credit_o <= '{valid: 1'b1, vc: WnVcBits'(vc)};
        if (RedFlits != 0 && vc == 1) red_drained = 1'b1;
        else drained = 1'b1;
      end

      if (flit_i.valid) begin
        vc = (NumVcs == 1) ? 0 : flit_i.vc;
        if (vc >= NumVcs) begin
          tb_error($sformatf("receiver %0d: flit on VC %0d out of range", Index, vc));
        end else begin
          count[vc]++;
          total++;
          check_space();
        end
      end

      // Registered, so that other blocks read it without an ordering race.
      // With a reduction VC, occupancy_o counts VC 0 alone.
      if (RedFlits != 0) begin
        occupancy_o     <= WnCntBits'(count[0] + drained);
        red_occupancy_o <= WnCntBits'(count[NumVcs-1] + red_drained);
      end else begin
        occupancy_o     <= WnCntBits'(total + drained);
        red_occupancy_o <= '0;
      end
    end
  end

endmodule
