// ============================================================================
// wn_sync.sv : multi-flop synchronizer wrapper
// ============================================================================

module wn_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  // A technology synchronizer cell replaces this chain in a real flow
  logic [Width-1:0] chain_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stages; i++) chain_q[i] <= ResetValue;
    end else begin
      chain_q[0] <= d_i;
      for (int i = 1; i < Stages; i++) chain_q[i] <= chain_q[i-1];
    end
  end

  assign q_o = chain_q[Stages-1];

endmodule
