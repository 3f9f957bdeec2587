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
    input  logic           [   AddrBits-1:0] addr_i,
    input  wn_harvest_t                      harvest_i,
    input  wn_mc_entry_t   [WnMcEntries-1:0] mc_table_i,
    // Only the enable and the window take part in the decode
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_red_window_t [WnRedGroups-1:0] red_window_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             red_o,
    output logic           [WnRedGroups-1:0] red_first_o,
    output logic                             mcast_o,
    output logic           [ WnMaxTiles-1:0] set_o,
    output logic                             empty_o,
    output logic                             error_o,
    output logic           [WnCoordBits-1:0] x_o,
    output logic           [WnCoordBits-1:0] y_o,
    output logic           [  LocalBits-1:0] local_o
);

  localparam int unsigned TileTop = LocalBits + 2 * WnCoordBits;
  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam bit HasMcast = (Cfg.vc_mcast != 0);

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
  // keeps the wide set multiplexer off the path from the AXI port. A request
  // network without multicast VCs cannot carry the write, so there every set
  // counts as empty.
  logic [WnMcEntries-1:0] window_first;
  logic [WnMcEntries-1:0] window_filled;

  assign window_first = window_hit & ~(window_hit - WnMcEntries'(1));

  always_comb begin
    for (int n = 0; n < WnMcEntries; n++) window_filled[n] = |mc_table_i[n].map;
  end

  assign empty_o = mcast_o && (!HasMcast || ((window_first & window_filled) == '0));

  always_comb begin
    set_o = '0;
    for (int n = 0; n < WnMcEntries; n++) begin
      set_o = set_o | (mc_table_i[n].map & {WnMaxTiles{window_first[n]}});
    end
  end

  // --------------------------------------------------------------------------
  // Reduction windows
  // --------------------------------------------------------------------------

  // Compared in parallel with the multicast windows, and tried before them.
  // The lowest group that matches is selected one-hot.
  logic [WnRedGroups-1:0] red_hit;

  always_comb begin
    for (int g = 0; g < WnRedGroups; g++) begin
      red_hit[g] = red_window_i[g].enable &&
          ((addr_wide & red_window_i[g].mask) == (red_window_i[g].base & red_window_i[g].mask));
    end
  end

  assign red_o       = |red_hit;
  assign red_first_o = red_hit & ~(red_hit - WnRedGroups'(1));

  // --------------------------------------------------------------------------
  // Network region
  // --------------------------------------------------------------------------

  logic                   region_hit;
  logic [WnCoordBits-1:0] logical_x;
  logic [WnCoordBits-1:0] logical_y;
  logic                   on_grid;

  if (AddrBits > TileTop) begin : g_region
    assign region_hit = (addr_i[AddrBits-1:TileTop] == Cfg.net_base[AddrBits-1:TileTop]);
  end else begin : g_no_region
    assign region_hit = 1'b1;
  end

  assign logical_x = addr_i[LocalBits+:WnCoordBits];
  assign logical_y = addr_i[LocalBits+WnCoordBits+:WnCoordBits];
  assign local_o = addr_i[LocalBits-1:0];
  assign on_grid    = ({1'b0, logical_x} < harvest_i.x.count) &&
      ({1'b0, logical_y} < harvest_i.y.count);

  // Logical index l is physical (start + l) mod size. An index outside the
  // grid passes unchanged, as in a ring, because it only ever reaches a
  // local answer.
  function automatic logic [WnCoordBits-1:0] physical(
      input logic [WnCoordBits-1:0] index, input logic [WnCoordBits-1:0] start,
      input logic [SpanBits-1:0] count, input logic [SpanBits-1:0] size);
    logic [SpanBits-1:0] sum;
    if ({1'b0, index} >= count) return index;
    sum = {1'b0, start} + {1'b0, index};
    if (sum >= size) sum = sum - size;
    return sum[WnCoordBits-1:0];
  endfunction

  assign x_o     = physical(logical_x, harvest_i.x.start, harvest_i.x.count, SpanBits'(Cfg.num_x));
  assign y_o     = physical(logical_y, harvest_i.y.start, harvest_i.y.count, SpanBits'(Cfg.num_y));

  // An invalid map refuses every address, windows included
  assign error_o = !harvest_i.valid || (!mcast_o && !red_o && !(region_hit && on_grid));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    if (harvest_i.valid && !error_o && !mcast_o && !red_o) begin
      a_tile_enabled :
      assert final (harvest_i.x.enabled[x_o] && harvest_i.y.enabled[y_o] &&
                    32'(x_o) < Cfg.num_x && 32'(y_o) < Cfg.num_y);
    end
    if (!harvest_i.valid) begin
      a_map_invalid : assert final (error_o);
    end
  end
`endif

endmodule
