// ============================================================================
// wn_ni_init_geom.sv : size and payload span of the next packet
// ============================================================================

module wn_ni_init_geom
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic      [         11:0] addr_i,
    input  logic      [          2:0] size_i,
    input  wn_burst_e                 burst_i,
    input  logic      [          7:0] len_i,
    input  logic      [          8:0] left_i,
    input  logic                      local_i,
    output logic      [          8:0] beats_o,
    output wn_burst_e                 burst_o,
    output logic      [          8:0] bytes_o,
    output logic      [          7:0] base_o,
    output logic      [WnLenBits-1:0] flits_o,
    output logic      [          5:0] words_o,
    output logic      [          7:0] window_o,
    output logic      [         11:0] next_addr_o
);

  localparam int unsigned FlitBytes = Cfg.flit_width / 8;
  localparam int unsigned FlitLaneBits = $clog2(FlitBytes);
  localparam int unsigned WordBytes = Cfg.axi_data_width / 8;
  localparam int unsigned LaneBits = $clog2(WordBytes);

  // --------------------------------------------------------------------------
  // Beats in the packet
  // --------------------------------------------------------------------------

  logic [ 7:0] offset;
  logic [ 7:0] step;
  logic [ 7:0] aligned;
  logic [11:0] window;
  logic        wrap_whole;
  logic [ 8:0] room;
  logic [ 8:0] span;
  logic [ 7:0] low;
  logic [ 7:0] high;

  assign offset     = addr_i[7:0];
  assign step       = 8'((9'd1 << size_i) - 9'd1);
  assign aligned    = offset & ~step;
  assign window     = 12'(({4'd0, len_i} + 12'd1) << size_i);
  assign wrap_whole = (burst_i == WnBurstWrap) && (window <= 12'd256);
  assign window_o   = 8'(window - 12'd1);

  always_comb begin
    if (local_i || wrap_whole) room = left_i;
    else if (burst_i == WnBurstFixed) room = 9'd256 >> size_i;
    else room = (9'd256 - {1'b0, aligned}) >> size_i;
  end

  assign beats_o = (left_i < room) ? left_i : room;
  assign span    = 9'(beats_o << size_i);

  // --------------------------------------------------------------------------
  // Payload span
  // --------------------------------------------------------------------------

  always_comb begin
    burst_o = WnBurstIncr;
    low     = offset;
    high    = 8'({1'b0, aligned} + span - 9'd1);
    bytes_o = 9'({1'b0, aligned} + span - {1'b0, offset});
    if (burst_i == WnBurstFixed) begin
      burst_o = WnBurstFixed;
      low     = '0;
      high    = 8'(span - 9'd1);
      bytes_o = span;
    end else if (wrap_whole) begin
      burst_o = WnBurstWrap;
      low     = offset & ~window_o;
      high    = low | window_o;
      bytes_o = 9'(window);
    end
  end

  assign base_o  = low & ~8'(FlitBytes - 1);
  assign flits_o = WnLenBits'((high >> FlitLaneBits) - (low >> FlitLaneBits) + 8'd1);

  if (WordBytes <= FlitBytes) begin : g_narrow
    assign words_o = 6'(32'(flits_o) << (FlitLaneBits - LaneBits));
  end else begin : g_wide
    assign words_o = 6'((32'(flits_o) + (WordBytes / FlitBytes) - 1) >> (LaneBits - FlitLaneBits));
  end

  // --------------------------------------------------------------------------
  // Start of the next packet
  // --------------------------------------------------------------------------

  // A burst never crosses 4 KB, so twelve address bits are enough. WRAP
  // windows over 256 bytes are cut at block edges and wrap inside the window.
  always_comb begin
    if (burst_i == WnBurstFixed) begin
      next_addr_o = addr_i;
    end else if (burst_i == WnBurstWrap) begin
      next_addr_o = (addr_i & ~(window - 12'd1)) | ((addr_i + 12'(span)) & (window - 12'd1));
    end else begin
      next_addr_o = (addr_i & ~12'(step)) + 12'(span);
    end
  end

endmodule
