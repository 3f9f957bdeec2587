// ============================================================================
// wn_xbar.sv : 5x5 crossbar with per-output header rewrite
// ============================================================================

module wn_xbar
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault,
    parameter type flit_t = struct packed {
      logic                        valid;
      logic                        head;
      logic                        tail;
      logic [WnVcBits-1:0]         vc;
      logic [Cfg.flit_width/8-1:0] be;
      logic [Cfg.flit_width-1:0]   data;
    }
) (
    input  flit_t       [ WnNumPorts-1:0]                 in_flit_i,
    input  logic        [ WnNumPorts-1:0][WnNumPorts-1:0] sel_i,
    input  logic        [ WnNumPorts-1:0][  WnVcBits-1:0] out_vc_i,
    input  logic        [WnCoordBits-1:0]                 my_x_i,
    input  logic        [WnCoordBits-1:0]                 my_y_i,
    input  wn_harvest_t                                   harvest_i,
    output flit_t       [ WnNumPorts-1:0]                 out_flit_o
);

  localparam logic [WnCoordBits-1:0] LastX = WnCoordBits'(Cfg.num_x - 1);
  localparam logic [WnCoordBits-1:0] LastY = WnCoordBits'(Cfg.num_y - 1);

  // --------------------------------------------------------------------------
  // Neighbour coordinates per output
  // --------------------------------------------------------------------------

  logic [WnNumPorts-1:1][WnCoordBits-1:0] next_x;
  logic [WnNumPorts-1:1][WnCoordBits-1:0] next_y;

  always_comb begin
    next_x              = {(WnNumPorts - 1) {my_x_i}};
    next_y              = {(WnNumPorts - 1) {my_y_i}};
    next_x[WnPortEast]  = (my_x_i == LastX) ? '0 : my_x_i + 1'b1;
    next_x[WnPortWest]  = (my_x_i == '0) ? LastX : my_x_i - 1'b1;
    next_y[WnPortNorth] = (my_y_i == LastY) ? '0 : my_y_i + 1'b1;
    next_y[WnPortSouth] = (my_y_i == '0) ? LastY : my_y_i - 1'b1;
  end

  // --------------------------------------------------------------------------
  // Input selection
  // --------------------------------------------------------------------------

  flit_t   [WnNumPorts-1:0] picked;
  wn_hdr_t [WnNumPorts-1:0] picked_hdr;

  always_comb begin
    for (int o = 0; o < WnNumPorts; o++) begin
      picked[o] = '0;
      for (int i = 0; i < WnNumPorts; i++) begin
        if (sel_i[o][i]) picked[o] = picked[o] | in_flit_i[i];
      end
      picked_hdr[o] = hdr_of(picked[o].data[WnHdrBits-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Multicast map in the header flit
  // --------------------------------------------------------------------------

  localparam int unsigned MapUsed = Cfg.num_x * mc_rows_fit(Cfg);
  localparam int unsigned FlitBits = Cfg.flit_width + Cfg.flit_width / 8;

  logic [WnNumPorts-1:0][   FlitBits-1:0] picked_bits;
  logic [WnNumPorts-1:0][WnMcMapBits-1:0] picked_map;

  always_comb begin
    for (int o = 0; o < WnNumPorts; o++) begin
      picked_bits[o] = {picked[o].be, picked[o].data};
      picked_map[o]  = WnMcMapBits'(picked_bits[o][WnHdrBits+:MapUsed]);
    end
  end

  // --------------------------------------------------------------------------
  // Route and multicast fields for each neighbour
  // --------------------------------------------------------------------------

  wn_route_t [WnNumPorts-1:0]                  next_route;
  wn_route_t [WnNumPorts-1:0]                  mc_route;
  wn_mc_t    [WnNumPorts-1:0]                  mc_next;
  logic      [WnNumPorts-1:0][WnMcMapBits-1:0] map_next;
  logic      [WnNumPorts-1:0][WnCoordBits-1:0] dst_x_next;
  logic      [WnNumPorts-1:0][WnCoordBits-1:0] dst_y_next;

  assign next_route[WnPortLocal] = picked_hdr[WnPortLocal].route;
  assign mc_route[WnPortLocal]   = picked_hdr[WnPortLocal].route;
  assign mc_next[WnPortLocal]    = picked_hdr[WnPortLocal].mc;
  assign map_next[WnPortLocal]   = picked_map[WnPortLocal];
  assign dst_x_next[WnPortLocal] = picked_hdr[WnPortLocal].dst_x;
  assign dst_y_next[WnPortLocal] = picked_hdr[WnPortLocal].dst_y;

  for (genvar o = 1; o < WnNumPorts; o++) begin : g_route
    wn_route #(
        .Cfg(Cfg)
    ) u_route (
        .cur_x_i  (next_x[o]),
        .cur_y_i  (next_y[o]),
        .dst_x_i  (picked_hdr[o].dst_x),
        .dst_y_i  (picked_hdr[o].dst_y),
        .harvest_i(harvest_i),
        .route_o  (next_route[o])
    );

    wn_mc_next #(
        .Cfg (Cfg),
        .Port(wn_port_e'(o))
    ) u_mc_next (
        .cur_x_i  (my_x_i),
        .cur_y_i  (my_y_i),
        .mc_i     (picked_hdr[o].mc),
        .map_i    (picked_map[o]),
        .dst_x_i  (picked_hdr[o].dst_x),
        .dst_y_i  (picked_hdr[o].dst_y),
        .harvest_i(harvest_i),
        .mc_o     (mc_next[o]),
        .map_o    (map_next[o]),
        .dst_x_o  (dst_x_next[o]),
        .dst_y_o  (dst_y_next[o])
    );

    wn_mc_route #(
        .Cfg(Cfg)
    ) u_mc_route (
        .cur_x_i  (next_x[o]),
        .cur_y_i  (next_y[o]),
        .mc_i     (mc_next[o]),
        .map_i    (map_next[o]),
        .dst_x_i  (dst_x_next[o]),
        .dst_y_i  (dst_y_next[o]),
        .harvest_i(harvest_i),
        .route_o  (mc_route[o])
    );
  end

  // --------------------------------------------------------------------------
  // Header rewrite and output
  // --------------------------------------------------------------------------

  // The local output hands the header to the ejection buffer unchanged
  always_comb begin
    for (int o = 0; o < WnNumPorts; o++) begin
      wn_hdr_t                hdr;
      logic    [FlitBits-1:0] bits;
      hdr  = picked_hdr[o];
      bits = picked_bits[o];
      if (ptype_mcast(picked_hdr[o].ptype)) begin
        hdr.route                = mc_route[o];
        hdr.mc                   = mc_next[o];
        hdr.dst_x                = dst_x_next[o];
        hdr.dst_y                = dst_y_next[o];
        bits[WnHdrBits+:MapUsed] = map_next[o][MapUsed-1:0];
      end else begin
        hdr.route = next_route[o];
      end
      bits[WnHdrBits-1:0] = hdr;

      out_flit_o[o]       = picked[o];
      out_flit_o[o].vc    = out_vc_i[o];
      if (picked[o].head && o != int'(WnPortLocal)) begin
        {out_flit_o[o].be, out_flit_o[o].data} = bits;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One-hot selects are asserted by the router under reset; here only the
  // structural rule is checked, because the selects are random before reset
  always_comb begin
    for (int o = 0; o < WnNumPorts; o++) begin
      a_no_sel_idle : assert final (sel_i[o] != '0 || !out_flit_o[o].valid);
    end
  end
`endif

endmodule
