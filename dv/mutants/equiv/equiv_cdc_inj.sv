// ============================================================================
// equiv_cdc_inj.sv : injection port held in reset at the first step
// ============================================================================

`include "wn_typedef.svh"

module equiv_cdc_inj
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes,
    localparam int unsigned FlitBits   = 3 + WnVcBits + FlitBytes + Cfg.flit_width
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic                           in_head_i,
    input  logic                           in_last_i,
    input  logic        [  EntryBytes-1:0] in_be_i,
    input  logic        [EntryBytes*8-1:0] in_data_i,
    input  logic                           flush_i,
    output logic        [    FlitBits-1:0] flit_o,
    input  wn_credit_t                     credit_i,
    input  wn_qos_cfg_t                    qos_cfg_i,
    output logic        [   WnCntBits-1:0] credits_o
);

  `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)

  flit_t flit;
  logic  first = 1'b1;

  // Both copies start in reset
  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
  end

  assign flit_o = flit;

  wn_cdc_inj #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .in_head_i       (in_head_i),
      .in_last_i       (in_last_i),
      .in_be_i         (in_be_i),
      .in_data_i       (in_data_i),
      .flush_i         (flush_i),
      .flit_o          (flit),
      .credit_i        (credit_i),
      .qos_cfg_i       (qos_cfg_i),
      .credits_o       (credits_o),
      .red_hdr_valid_i (1'b0),
      .red_hdr_ready_o (),
      .red_hdr_i       ('0),
      .red_data_valid_i(1'b0),
      .red_data_ready_o(),
      .red_data_be_i   ('0),
      .red_data_i      ('0)
  );

endmodule
