// ============================================================================
// wn_link.sv : link pipeline stages for flits and credits
// ============================================================================

module wn_link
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
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  flit_t                      in_flit_i,
    output flit_t                      out_flit_o,
    input  wn_credit_t                 credit_i,
    output wn_credit_t                 credit_o,
    output logic       [WnCntBits-1:0] flits_in_flight_o,
    output logic       [WnCntBits-1:0] credits_in_flight_o
);

  localparam int unsigned Stages = Cfg.link_stages;

  if (Stages == 0) begin : g_wire

    // ------------------------------------------------------------------------
    // Direct connection
    // ------------------------------------------------------------------------

    assign out_flit_o          = in_flit_i;
    assign credit_o            = credit_i;
    assign flits_in_flight_o   = WnCntBits'(in_flit_i.valid);
    assign credits_in_flight_o = WnCntBits'(credit_i.valid);

  end else begin : g_stages

    // ------------------------------------------------------------------------
    // Stage registers
    // ------------------------------------------------------------------------

    logic       [Stages-1:0] flit_valid_q;
    logic       [Stages-1:0] credit_valid_q;
    flit_t                   flit_q         [Stages];
    wn_credit_t              credit_q       [Stages];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flit_valid_q   <= '0;
        credit_valid_q <= '0;
      end else begin
        flit_valid_q[0]   <= in_flit_i.valid;
        credit_valid_q[0] <= credit_i.valid;
        for (int s = 1; s < Stages; s++) begin
          flit_valid_q[s]   <= flit_valid_q[s-1];
          credit_valid_q[s] <= credit_valid_q[s-1];
        end
      end
    end

    // Payload registers load only behind a valid bit and are not reset
    always_ff @(posedge clk_i) begin
      if (in_flit_i.valid) flit_q[0] <= in_flit_i;
      if (credit_i.valid) credit_q[0] <= credit_i;
      for (int s = 1; s < Stages; s++) begin
        if (flit_valid_q[s-1]) flit_q[s] <= flit_q[s-1];
        if (credit_valid_q[s-1]) credit_q[s] <= credit_q[s-1];
      end
    end

    always_comb begin
      out_flit_o       = flit_q[Stages-1];
      out_flit_o.valid = flit_valid_q[Stages-1];
      credit_o         = credit_q[Stages-1];
      credit_o.valid   = credit_valid_q[Stages-1];
    end

    // ------------------------------------------------------------------------
    // In-flight counts
    // ------------------------------------------------------------------------

    always_comb begin
      flits_in_flight_o   = WnCntBits'(in_flit_i.valid);
      credits_in_flight_o = WnCntBits'(credit_i.valid);
      for (int s = 0; s < Stages; s++) begin
        flits_in_flight_o   = flits_in_flight_o + WnCntBits'(flit_valid_q[s]);
        credits_in_flight_o = credits_in_flight_o + WnCntBits'(credit_valid_q[s]);
      end
    end

    // ------------------------------------------------------------------------
    // Stage assertions
    // ------------------------------------------------------------------------

`ifndef SYNTHESIS
    // The delayed input carries its own valid bit, so equality covers it
    a_flit_delay :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_flit_i.valid |-> ##Stages out_flit_o == $past(
        in_flit_i, Stages
    ));
    a_credit_delay :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_i.valid |-> ##Stages credit_o == $past(
        credit_i, Stages
    ));
`endif

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.link_stages <= 2)
    else $fatal(1, "wn_link: link_stages out of range");
  end

  a_flit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flits_in_flight_o <= WnCntBits'(Stages + 1));
  a_credit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credits_in_flight_o <= WnCntBits'(Stages + 1));
`endif

endmodule
