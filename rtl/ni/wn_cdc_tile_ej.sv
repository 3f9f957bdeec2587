// ============================================================================
// wn_cdc_tile_ej.sv : tile half of an ejection crossing
// ============================================================================

module wn_cdc_tile_ej
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic                           in_head_i,
    input  logic                           in_last_i,
    input  logic        [  EntryBytes-1:0] in_be_i,
    input  logic        [EntryBytes*8-1:0] in_data_i,
    output logic                           hdr_valid_o,
    input  logic                           hdr_ready_i,
    output wn_pkt_hdr_t                    hdr_o,
    output logic                           data_valid_o,
    input  logic                           data_ready_i,
    output logic        [ WordBytes*8-1:0] data_o,
    output logic        [   WordBytes-1:0] be_o,
    output logic                           last_o
);

  localparam int unsigned ImageBits = Cfg.flit_width + FlitBytes;
  localparam int unsigned PktHdrBits = $bits(wn_pkt_hdr_t);

  // --------------------------------------------------------------------------
  // Header channel
  // --------------------------------------------------------------------------

  // Flit bits above the header and multicast map carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ImageBits-1:0] image;
  /* verilator lint_on UNUSEDSIGNAL */

  assign image       = {in_be_i[FlitBytes-1:0], in_data_i[Cfg.flit_width-1:0]};
  assign hdr_valid_o = in_valid_i && in_head_i;
  assign hdr_o       = wn_pkt_hdr_t'(PktHdrBits'(image));

  // --------------------------------------------------------------------------
  // Data channel
  // --------------------------------------------------------------------------

  logic unpack_ready;

  wn_cdc_unpack #(
      .InBytes (EntryBytes),
      .OutBytes(WordBytes)
  ) u_unpack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && !in_head_i),
      .in_ready_o (unpack_ready),
      .in_last_i  (in_last_i),
      .in_be_i    (in_be_i),
      .in_data_i  (in_data_i),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_last_o (last_o),
      .out_be_o   (be_o),
      .out_data_o (data_o)
  );

  assign in_ready_o = in_head_i ? hdr_ready_i : unpack_ready;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(
      hdr_o
  ));
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ));
`endif

endmodule
