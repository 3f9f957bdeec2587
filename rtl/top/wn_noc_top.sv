// ============================================================================
// wn_noc_top.sv : whole network with the build's types
// ============================================================================

module wn_noc_top
  import wn_build_pkg::*;
(
    input  logic                       clk_noc_i,
    input  logic                       rst_noc_ni,
    input  logic       [ NumTiles-1:0] clk_tile_i,
    input  logic       [ NumTiles-1:0] rst_tile_ni,
    input  logic       [Cfg.num_x-1:0] disabled_x_i,
    input  logic       [Cfg.num_y-1:0] disabled_y_i,
    input  ini_req_t   [ NumTiles-1:0] ini_req_i,
    output ini_resp_t  [ NumTiles-1:0] ini_resp_o,
    output targ_req_t  [ NumTiles-1:0] targ_req_o,
    input  targ_resp_t [ NumTiles-1:0] targ_resp_i,
    input  apb_req_t   [ NumTiles-1:0] apb_req_i,
    output apb_resp_t  [ NumTiles-1:0] apb_resp_o,
    output logic       [ NumTiles-1:0] irq_o
);

  wn_noc #(
      .Cfg        (Cfg),
      .ini_req_t  (ini_req_t),
      .ini_resp_t (ini_resp_t),
      .targ_req_t (targ_req_t),
      .targ_resp_t(targ_resp_t),
      .apb_req_t  (apb_req_t),
      .apb_resp_t (apb_resp_t)
  ) u_noc (
      .clk_noc_i   (clk_noc_i),
      .rst_noc_ni  (rst_noc_ni),
      .clk_tile_i  (clk_tile_i),
      .rst_tile_ni (rst_tile_ni),
      .disabled_x_i(disabled_x_i),
      .disabled_y_i(disabled_y_i),
      .ini_req_i   (ini_req_i),
      .ini_resp_o  (ini_resp_o),
      .targ_req_o  (targ_req_o),
      .targ_resp_i (targ_resp_i),
      .apb_req_i   (apb_req_i),
      .apb_resp_o  (apb_resp_o),
      .irq_o       (irq_o)
  );

endmodule
