// ============================================================================
// equiv_mc_split.sv : multicast split with its source inside the torus
// ============================================================================

module equiv_mc_split
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic      [ WnMaxTiles-1:0] set_i,
    input  logic      [WnCoordBits-1:0] src_x_i,
    input  logic      [WnCoordBits-1:0] src_y_i,
    output logic                        busy_o,
    output logic                        copy_valid_o,
    input  logic                        copy_ready_i,
    output wn_mc_t                      copy_mc_o,
    output logic      [WnMcMapBits-1:0] copy_map_o,
    output logic    [WnRespCntBits-1:0] copy_count_o,
    output logic      [WnCoordBits-1:0] copy_dst_x_o,
    output logic      [WnCoordBits-1:0] copy_dst_y_o,
    output wn_route_t                   copy_route_o,
    output logic                        copy_last_o,
    output logic    [WnRespCntBits-1:0] total_o
);

  logic first = 1'b1;

  // Both copies start in reset, and the source is a tile of the torus
  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
    assume (32'(src_x_i) < Cfg.num_x && 32'(src_y_i) < Cfg.num_y);
  end

  wn_mc_split #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .set_i       (set_i),
      .src_x_i     (src_x_i),
      .src_y_i     (src_y_i),
      .harvest_i   (harvest_map(Cfg, '0, '0)),
      .busy_o      (busy_o),
      .copy_valid_o(copy_valid_o),
      .copy_ready_i(copy_ready_i),
      .copy_mc_o   (copy_mc_o),
      .copy_map_o  (copy_map_o),
      .copy_count_o(copy_count_o),
      .copy_dst_x_o(copy_dst_x_o),
      .copy_dst_y_o(copy_dst_y_o),
      .copy_route_o(copy_route_o),
      .copy_last_o (copy_last_o),
      .total_o     (total_o)
  );

endmodule
