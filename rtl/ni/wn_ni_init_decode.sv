// ============================================================================
// wn_ni_init_decode.sv : initiator address decode
// ============================================================================

module wn_ni_init_decode
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg       = WnCfgDefault,
    localparam int unsigned AddrBits  = Cfg.axi_addr_width,
    localparam int unsigned LocalBits = Cfg.local_addr_width
) (
    input  logic         [   AddrBits-1:0] addr_i,
    input  wn_mc_entry_t [WnMcEntries-1:0] mc_table_i,
    output logic                           mcast_o,
    output logic         [ WnMaxTiles-1:0] set_o,
    output logic                           empty_o,
    output logic                           error_o,
    output logic         [WnCoordBits-1:0] x_o,
    output logic         [WnCoordBits-1:0] y_o,
    output logic         [  LocalBits-1:0] local_o
);

  localparam int unsigned TileTop = LocalBits + 2 * WnCoordBits;

  // --------------------------------------------------------------------------
  // Multicast windows
  // --------------------------------------------------------------------------

  logic [           63:0] addr_wide;
  logic [WnMcEntries-1:0] window_hit;

  assign addr_wide = 64'(addr_i);

  always_comb begin
    for (int n = 0; n < WnMcEntries; n++) begin
      window_hit[n] = mc_table_i[n].enable &&
          ((addr_wide & mc_table_i[n].mask) == (mc_table_i[n].base & mc_table_i[n].mask));
    end
  end

  assign mcast_o = |window_hit;

  // The lowest window that matches gives the set, selected one-hot. Whether
  // a set is empty is known per entry ahead of the address compare, which
  // keeps the wide set multiplexer off the path from the AXI port.
  logic [WnMcEntries-1:0] window_first;
  logic [WnMcEntries-1:0] window_filled;

  assign window_first = window_hit & ~(window_hit - WnMcEntries'(1));

  always_comb begin
    for (int n = 0; n < WnMcEntries; n++) window_filled[n] = |mc_table_i[n].map;
  end

  assign empty_o = mcast_o && ((window_first & window_filled) == '0);

  always_comb begin
    set_o = '0;
    for (int n = 0; n < WnMcEntries; n++) begin
      set_o = set_o | (mc_table_i[n].map & {WnMaxTiles{window_first[n]}});
    end
  end

  // --------------------------------------------------------------------------
  // Network region
  // --------------------------------------------------------------------------

  logic region_hit;

  if (AddrBits > TileTop) begin : g_region
    assign region_hit = (addr_i[AddrBits-1:TileTop] == Cfg.net_base[AddrBits-1:TileTop]);
  end else begin : g_no_region
    assign region_hit = 1'b1;
  end

  assign x_o     = addr_i[LocalBits+:WnCoordBits];
  assign y_o     = addr_i[LocalBits+WnCoordBits+:WnCoordBits];
  assign local_o = addr_i[LocalBits-1:0];

  assign error_o = !mcast_o && !(region_hit && (32'(x_o) < Cfg.num_x) && (32'(y_o) < Cfg.num_y));

endmodule
