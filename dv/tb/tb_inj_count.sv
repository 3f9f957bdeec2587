// ============================================================================
// tb_inj_count.sv : flits entering a router's local input
// ============================================================================

module tb_inj_count #(
    parameter int unsigned Tile = 0,
    parameter int unsigned Net  = 0
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [wn_pkg::WnCntBits-1:0] occupancy_i,
    input logic                         credit_i
);

  import "DPI-C" function void tb_inj_flits(
    input int tile,
    input int net,
    input int flits
  );

  // The input buffer counts a flit until its credit leaves the credit
  // register, and that register holds each credit for one cycle, so the
  // flits received in a cycle are the change of occupancy plus credit plus
  // the credit that left.
  int held_q;
  int credit_q;
  int held;
  int flits;

  assign held  = 32'(occupancy_i) + 32'(credit_i);
  assign flits = held - held_q + credit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= 0;
      credit_q <= 0;
    end else begin
      held_q   <= held;
      credit_q <= 32'(credit_i);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && flits != 0) tb_inj_flits(Tile, Net, flits);
  end

endmodule
