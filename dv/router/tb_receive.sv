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
    parameter int unsigned SharedVcs   = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  flit_t                      flit_i,
    output wn_credit_t                 credit_o,
    output logic       [WnCntBits-1:0] occupancy_o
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
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVcs; v++) count[v] = 0;
      total = 0;
      credit_o    <= '0;
      occupancy_o <= '0;
    end else begin
      credit_o <= '0;
      drained = 1'b0;

      if (drain_period[Index] > 0) drain = (cycle % drain_period[Index]) == 0;
      else drain = chance(drain_pct[Index]);
      if (drain && total > 0) begin
        full.delete();
        for (int unsigned v = 0; v < NumVcs; v++) if (count[v] > 0) full.push_back(v);
        vc = full[rnd_below(full.size())];
        count[vc]--;
        total--;
        credit_o <= '{valid: 1'b1, vc: WnVcBits'(vc)};
        drained = 1'b1;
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

      // Registered, so that other blocks read it without an ordering race
      occupancy_o <= WnCntBits'(total + drained);
    end
  end

endmodule
