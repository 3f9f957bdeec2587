// ============================================================================
// wn_route.sv : lookahead minimal and escape route for one hop
// ============================================================================

module wn_route
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic        [WnCoordBits-1:0] cur_x_i,
    input  logic        [WnCoordBits-1:0] cur_y_i,
    input  logic        [WnCoordBits-1:0] dst_x_i,
    input  logic        [WnCoordBits-1:0] dst_y_i,
    // The map's valid flag is not read, because the dimensions' flags repeat it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_harvest_t                   harvest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wn_route_t                     route_o
);

  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SizeX = SpanBits'(Cfg.num_x);
  localparam logic [SpanBits-1:0] SizeY = SpanBits'(Cfg.num_y);

  // --------------------------------------------------------------------------
  // Direction masks
  // --------------------------------------------------------------------------

  // Bit d of each mask is the direction towards index d. The masks depend on
  // the straps and the router's coordinate only, which are static, so the
  // header's dst field only selects a bit of them.
  typedef struct packed {
    logic [WnMaxDim-1:0] plus;
    logic [WnMaxDim-1:0] minus;
  } dim_dirs_t;

  // In a ring the offset is compared with k/2 as 2*offset against k, so odd
  // sizes need no rounding and no divide. A line goes plus up to its last
  // index and minus down to its first, wraparound link included.
  function automatic dim_dirs_t dim_dirs(input wn_dim_map_t map, input logic [WnCoordBits-1:0] cur,
                                         input logic [SpanBits-1:0] size);
    dim_dirs_t                dirs;
    logic      [SpanBits-1:0] pos;
    logic      [SpanBits-1:0] plus_last;
    logic      [SpanBits-1:0] minus_first;

    pos         = {1'b0, line_pos(map, cur, int'(size))};
    plus_last   = map.count - pos - 1'b1;
    minus_first = size - pos;

    for (int d = 0; d < WnMaxDim; d++) begin
      logic [SpanBits-1:0] diff;
      logic [SpanBits-1:0] offset;
      logic [SpanBits-1:0] twice;
      diff   = SpanBits'(d) - {1'b0, cur};
      offset = diff[SpanBits-1] ? diff + size : diff;
      twice  = {offset[SpanBits-2:0], 1'b0};
      if (map.line) begin
        dirs.plus[d]  = (offset != '0) && (offset <= plus_last);
        dirs.minus[d] = (offset != '0) && (offset >= minus_first);
      end else begin
        dirs.plus[d]  = (offset != '0) && (twice <= size);
        dirs.minus[d] = (offset != '0) && (twice >= size);
      end
    end
    return dirs;
  endfunction

  dim_dirs_t dirs_x;
  dim_dirs_t dirs_y;

  assign dirs_x = dim_dirs(harvest_i.x, cur_x_i, SizeX);
  assign dirs_y = dim_dirs(harvest_i.y, cur_y_i, SizeY);

  // --------------------------------------------------------------------------
  // Per-dimension direction
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic plus;
    logic minus;
    logic wrap_plus;
    logic wrap_minus;
  } dim_route_t;

  function automatic dim_route_t dim_route(input dim_dirs_t dirs, input logic [WnCoordBits-1:0] cur,
                                           input logic [WnCoordBits-1:0] dst);
    dim_route_t result;
    result.plus       = dirs.plus[dst];
    result.minus      = dirs.minus[dst];
    result.wrap_plus  = (cur > dst);
    result.wrap_minus = (cur < dst);
    return result;
  endfunction

  dim_route_t route_x;
  dim_route_t route_y;

  assign route_x = dim_route(dirs_x, cur_x_i, dst_x_i);
  assign route_y = dim_route(dirs_y, cur_y_i, dst_y_i);

  // --------------------------------------------------------------------------
  // Candidate outputs
  // --------------------------------------------------------------------------

  logic at_dest;

  assign at_dest = (cur_x_i == dst_x_i) && (cur_y_i == dst_y_i);

  always_comb begin
    route_o.cand              = '0;
    route_o.cand[WnPortLocal] = at_dest;
    route_o.cand[WnPortEast]  = route_x.plus;
    route_o.cand[WnPortWest]  = route_x.minus;
    route_o.cand[WnPortNorth] = route_y.plus;
    route_o.cand[WnPortSouth] = route_y.minus;
  end

  // --------------------------------------------------------------------------
  // Escape hop, Y before X
  // --------------------------------------------------------------------------

  always_comb begin
    if (route_y.plus) begin
      route_o.esc_port = WnPortNorth;
      route_o.esc_vc   = route_y.wrap_plus;
    end else if (route_y.minus) begin
      route_o.esc_port = WnPortSouth;
      route_o.esc_vc   = route_y.wrap_minus;
    end else if (route_x.plus) begin
      route_o.esc_port = WnPortEast;
      route_o.esc_vc   = route_x.wrap_plus;
    end else if (route_x.minus) begin
      route_o.esc_port = WnPortWest;
      route_o.esc_vc   = route_x.wrap_minus;
    end else begin
      route_o.esc_port = WnPortLocal;
      route_o.esc_vc   = 1'b0;
    end
  end

  // Multicast VCs come from wn_mc_route
  always_comb route_o.mc_vc = '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_x >= 1 && Cfg.num_x <= WnMaxDim && Cfg.num_y >= 1 && Cfg.num_y <= WnMaxDim)
    else $fatal(1, "wn_route: torus size out of range");
  end

  // Both ends enabled, where a ring enables every index inside the torus
  logic on_x;
  logic on_y;

  assign on_x = harvest_i.x.line ?
      harvest_i.x.valid && harvest_i.x.enabled[cur_x_i] && harvest_i.x.enabled[dst_x_i] :
      {1'b0, cur_x_i} < SizeX && {1'b0, dst_x_i} < SizeX;
  assign on_y = harvest_i.y.line ?
      harvest_i.y.valid && harvest_i.y.enabled[cur_y_i] && harvest_i.y.enabled[dst_y_i] :
      {1'b0, cur_y_i} < SizeY && {1'b0, dst_y_i} < SizeY;

  logic line_one_x;
  logic line_one_y;

  // Checked under an if, because a destination register that was never
  // written, as in a tile held in reset, is unknown in a four-state simulation
  always_comb begin
    line_one_x = 1'b1;
    line_one_y = 1'b1;
    if (harvest_i.x.line && on_x) begin
      line_one_x = (cur_x_i == dst_x_i) ? !route_x.plus && !route_x.minus :
          route_x.plus != route_x.minus;
    end
    if (harvest_i.y.line && on_y) begin
      line_one_y = (cur_y_i == dst_y_i) ? !route_y.plus && !route_y.minus :
          route_y.plus != route_y.minus;
    end
  end

  // Coordinates outside the torus are filtered at the interfaces, and no
  // route leads to or from a disabled index
  always_comb begin
    if (on_x && on_y) begin
      a_cand_nonzero : assert final (route_o.cand != '0);
      a_local_alone : assert final (!at_dest || route_o.cand == WnNumPorts'(1));
      a_esc_in_cand : assert final (route_o.cand[route_o.esc_port]);
      a_local_vc0 : assert final (route_o.esc_port != WnPortLocal || !route_o.esc_vc);
    end

    // A line offers exactly one direction towards any other enabled index
    a_line_one_dir : assert final (line_one_x && line_one_y);
  end
`endif

endmodule
