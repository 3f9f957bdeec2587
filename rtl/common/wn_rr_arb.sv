// ============================================================================
// wn_rr_arb.sv : round-robin arbiter with a registered pointer
// ============================================================================

module wn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] gnt_o
);

  // --------------------------------------------------------------------------
  // Priority mask
  // --------------------------------------------------------------------------

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) masked_gnt = N'(1) << i;
      if (req_i[i]) plain_gnt = N'(1) << i;
    end
  end

  assign gnt_o = (|masked_req) ? masked_gnt : plain_gnt;

  // Grant i gives the next turn to i+1 and above
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && |gnt_o) begin
      for (int i = 0; i < N; i++) begin
        mask_q[i] <= 1'b0;
        for (int j = 0; j < i; j++) begin
          if (gnt_o[j]) mask_q[i] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic gnt_single;

  assign gnt_single = $onehot0(gnt_o);

  a_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (gnt_o & ~req_i) == '0 && (!(|req_i) || (|gnt_o)) && gnt_single);
`endif

endmodule
