// ============================================================================
// tb_hs_check.sv : valid/ready rules of one AXI channel
// ============================================================================

module tb_hs_check #(
    parameter int unsigned Width = 1,
    parameter int unsigned Tile  = 0,
    parameter string       Where = ""
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic             closed_i,
    input logic             strict_i,
    input logic [Width-1:0] payload_i
);

  // These rules are sampled by hand rather than as concurrent assertions,
  // because concurrent assertions move the simulator onto its slower engine.
  logic             waiting_q;
  logic [Width-1:0] payload_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= valid_i && !ready_i;
      payload_q <= payload_i;
    end
  end

  // Handshake rules
  always @(posedge clk_i) begin
    if (rst_ni && waiting_q && !valid_i) begin
      tb_dpi_pkg::tb_check_fail($sformatf("tile %0d %s: valid dropped before ready", Tile, Where));
    end
    if (rst_ni && waiting_q && valid_i && payload_i != payload_q) begin
      tb_dpi_pkg::tb_check_fail($sformatf("tile %0d %s: payload changed while waiting", Tile, Where
                                ));
    end
  end

  // The port's side of the handshake stays low in reset. From the random
  // power-on state the check starts at the third clock edge unless strict_i
  // is set, so that one test can hold the early edges to the rule on its own.
  // Even then the first edge is skipped: a flop whose reset net starts low in
  // simulation sees no reset event and takes its reset value only at that
  // edge, where silicon would hold it from the start.
  logic [1:0] edges_q;

  initial edges_q = 2'd0;

  always @(posedge clk_i) begin
    if (edges_q != 2'd3) edges_q <= edges_q + 2'd1;
    if (!rst_ni && closed_i && ((strict_i && edges_q >= 2'd1) || edges_q >= 2'd2)) begin
      tb_dpi_pkg::tb_check_fail($sformatf("tile %0d %s: port open during reset", Tile, Where));
    end
  end

endmodule
