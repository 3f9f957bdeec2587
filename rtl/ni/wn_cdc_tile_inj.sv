// ============================================================================
// wn_cdc_tile_inj.sv : tile half of an injection crossing
// ============================================================================

module wn_cdc_tile_inj
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg        = WnCfgDefault,
    parameter  bit          DropToEnd  = 1'b1,
    localparam int unsigned WordBytes  = Cfg.axi_data_width / 8,
    localparam int unsigned FlitBytes  = Cfg.flit_width / 8,
    localparam int unsigned EntryBytes = (WordBytes > FlitBytes) ? WordBytes : FlitBytes
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           open_i,
    input  logic                           hdr_valid_i,
    output logic                           hdr_ready_o,
    input  wn_pkt_hdr_t                    hdr_i,
    input  logic                           data_valid_i,
    output logic                           data_ready_o,
    input  logic        [ WordBytes*8-1:0] data_i,
    input  logic        [   WordBytes-1:0] be_i,
    input  logic                           last_i,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output logic                           out_head_o,
    output logic                           out_last_o,
    output logic        [  EntryBytes-1:0] out_be_o,
    output logic        [EntryBytes*8-1:0] out_data_o
);

  localparam int unsigned ImageBits = Cfg.flit_width + FlitBytes;
  localparam int unsigned PktHdrBits = $bits(wn_pkt_hdr_t);

  // --------------------------------------------------------------------------
  // Data words to entries
  // --------------------------------------------------------------------------

  logic                    packed_valid;
  logic                    packed_ready;
  logic                    packed_last;
  logic [  EntryBytes-1:0] packed_be;
  logic [EntryBytes*8-1:0] packed_data;
  logic                    data_ready_raw;
  logic                    in_data_q;
  logic                    abandon;
  // Headers bypass the packer and its head output stays low
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    packed_head;
  /* verilator lint_on UNUSEDSIGNAL */

  wn_cdc_pack #(
      .InBytes (WordBytes),
      .OutBytes(EntryBytes)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    ((!in_data_q || !DropToEnd) && !open_i),
      .in_valid_i (data_valid_i),
      .in_ready_o (data_ready_raw),
      .in_head_i  (1'b0),
      .in_last_i  (last_i),
      .in_be_i    (be_i),
      .in_data_i  (data_i),
      .out_valid_o(packed_valid),
      .out_ready_i(packed_ready),
      .out_head_o (packed_head),
      .out_last_o (packed_last),
      .out_be_o   (packed_be),
      .out_data_o (packed_data)
  );

  assign data_ready_o = data_ready_raw;

  // --------------------------------------------------------------------------
  // Header first, then its data
  // --------------------------------------------------------------------------

  // While the network is in reset every packet is accepted and dropped, and a
  // packet that has started to drop is dropped to its end, so the crossing
  // never sees part of a packet. Pieces packed ahead of a header that has not
  // been taken are cleared then, because the port never offers that header
  // again and they would otherwise be joined to the next packet.
  //
  // The initiator port stops offering words as the network goes down, also
  // in mid-packet, so without DropToEnd the packet is forgotten at once.
  // Waiting for its last word would drop the next packet's words instead.
  logic                 drop_q;
  logic                 dropping;
  logic [ImageBits-1:0] image;
  logic                 header_only;

  assign image       = ImageBits'(PktHdrBits'(hdr_i));
  assign header_only = (hdr_i.hdr.len <= WnLenBits'(1));
  assign dropping    = drop_q || !open_i;
  assign abandon     = !DropToEnd && !open_i;

  always_comb begin
    if (in_data_q) begin
      out_valid_o = packed_valid && !dropping;
      out_head_o  = 1'b0;
      out_last_o  = packed_last;
      out_be_o    = packed_be;
      out_data_o  = packed_data;
    end else begin
      out_valid_o = hdr_valid_i && open_i;
      out_head_o  = 1'b1;
      out_last_o  = header_only;
      out_be_o    = EntryBytes'(image[ImageBits-1:Cfg.flit_width]);
      out_data_o  = (EntryBytes * 8)'(image[Cfg.flit_width-1:0]);
    end
  end

  assign hdr_ready_o  = !in_data_q && (out_ready_i || !open_i);
  assign packed_ready = in_data_q && (out_ready_i || dropping);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q <= 1'b0;
      drop_q    <= 1'b0;
    end else if (abandon) begin
      in_data_q <= 1'b0;
      drop_q    <= 1'b0;
    end else if (in_data_q) begin
      if (packed_valid && packed_ready && packed_last) begin
        in_data_q <= 1'b0;
        drop_q    <= 1'b0;
      end else if (!open_i) begin
        drop_q <= 1'b1;
      end
    end else if (hdr_valid_i && hdr_ready_o && !header_only) begin
      in_data_q <= 1'b1;
      drop_q    <= !open_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !open_i)
                   hdr_valid_i && !hdr_ready_o |=> hdr_valid_i && $stable(
      hdr_i
  ));
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !open_i)
                   data_valid_i && !data_ready_o |=> data_valid_i && $stable(
      data_i
  ));
  a_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_valid_i |-> hdr_i.hdr.len != '0 && hdr_i.hdr.len <= WnLenBits'(max_pkt(
      Cfg
  )));
`endif

endmodule
