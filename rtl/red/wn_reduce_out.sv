// ============================================================================
// wn_reduce_out.sv : output buffer of the engine
// ============================================================================

// A header is offered only when its whole packet is here, and the consumer
// takes every data flit of a header before it takes the next header.

module wn_reduce_out
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned FlitBytes = Cfg.flit_width / 8,
    localparam int unsigned ImageBits = Cfg.flit_width + FlitBytes
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Room for one whole packet
    output logic                      room_o,
    input  logic                      data_push_i,
    input  logic [     FlitBytes-1:0] data_be_i,
    input  logic [Cfg.flit_width-1:0] data_i,
    input  logic                      hdr_push_i,
    input  logic [     ImageBits-1:0] hdr_i,
    output logic                      out_hdr_valid_o,
    input  logic                      out_hdr_ready_i,
    output logic [     ImageBits-1:0] out_hdr_o,
    output logic                      out_data_valid_o,
    input  logic                      out_data_ready_i,
    output logic [     FlitBytes-1:0] out_data_be_o,
    output logic [Cfg.flit_width-1:0] out_data_o
);

  localparam int unsigned DataFlits = data_flits_max(Cfg);
  localparam int unsigned OutPkts = 2;
  localparam int unsigned DataDepth = OutPkts * DataFlits;
  localparam int unsigned DataCountBits = $clog2(DataDepth + 1);
  localparam int unsigned HdrCountBits = $clog2(OutPkts + 1);

  typedef struct packed {
    logic [FlitBytes-1:0]      be;
    logic [Cfg.flit_width-1:0] data;
  } data_entry_t;

  data_entry_t                     data_in;
  data_entry_t                     data_out;
  logic                            data_room;
  logic                            data_valid;
  logic                            data_pop;
  logic        [DataCountBits-1:0] data_count;
  logic                            hdr_room;
  logic                            hdr_pop;
  logic        [ HdrCountBits-1:0] hdr_count;
  logic        [DataCountBits-1:0] owed_q;
  // Only the length of a header taken is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wn_red_hdr_t                     out_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    WnLenBits-1:0] out_len;

  assign data_in.be   = data_be_i;
  assign data_in.data = data_i;

  // Two packets of data pass the flop limit of the RAM wrapper, so they
  // take a RAM
  localparam int unsigned RamCountBits = $clog2(DataDepth + 2);

  logic [RamCountBits-1:0] data_ram_count;

  wn_cdc_ramfifo #(
      .Width($bits(data_entry_t)),
      .Depth(DataDepth)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (data_push_i),
      .in_ready_o  (data_room),
      .in_data_i   (data_in),
      .drop_i      (1'b0),
      .drop_count_i('0),
      .out_valid_o (data_valid),
      .out_ready_i (data_pop),
      .out_data_o  (data_out),
      .count_o     (data_ram_count)
  );

  assign data_count = DataCountBits'(data_ram_count);

  wn_fifo #(
      .Depth    (OutPkts),
      .data_t   (logic [ImageBits-1:0]),
      .HoldCheck(1'b0)
  ) u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_push_i),
      .in_ready_o (hdr_room),
      .in_data_i  (hdr_i),
      .out_valid_o(out_hdr_valid_o),
      .out_ready_i(out_hdr_ready_i),
      .out_data_o (out_hdr_o),
      .count_o    (hdr_count)
  );

  assign room_o  = hdr_room && (data_count <= DataCountBits'(DataDepth - DataFlits));
  assign hdr_pop = out_hdr_valid_o && out_hdr_ready_i;
  assign out_hdr = wn_red_hdr_t'(out_hdr_o[WnHdrBits-1:0]);
  assign out_len = out_hdr.len;

  // Data flits of the headers taken and not yet sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (hdr_pop ? DataCountBits'(out_len - 1'b1) : '0) - DataCountBits'(data_pop);
    end
  end

  assign out_data_valid_o = data_valid && (owed_q != '0);
  assign out_data_be_o    = data_out.be;
  assign out_data_o       = data_out.data;
  assign data_pop         = out_data_valid_o && out_data_ready_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_out_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!data_push_i || data_room) && (!hdr_push_i || hdr_room) &&
                   hdr_count <= HdrCountBits'(OutPkts) && owed_q <= data_count &&
                   (!hdr_pop || (out_len != '0 && out_len <= WnLenBits'(max_pkt(
      Cfg
  )))));

  a_out_hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_hdr_valid_o && !out_hdr_ready_i |=> out_hdr_valid_o && $stable(
      out_hdr_o
  ));

  a_out_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_data_valid_o && !out_data_ready_i |=> out_data_valid_o && $stable(
      {out_data_be_o, out_data_o}
  ));
`endif

endmodule
