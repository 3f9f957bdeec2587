// ============================================================================
// wn_route.sv : lookahead minimal and escape route for one hop
// ============================================================================

module wn_route
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic      [WnCoordBits-1:0] cur_x_i,
    input  logic      [WnCoordBits-1:0] cur_y_i,
    input  logic      [WnCoordBits-1:0] dst_x_i,
    input  logic      [WnCoordBits-1:0] dst_y_i,
    output wn_route_t                   route_o
);

  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SizeX = SpanBits'(Cfg.num_x);
  localparam logic [SpanBits-1:0] SizeY = SpanBits'(Cfg.num_y);

  // --------------------------------------------------------------------------
  // Per-dimension direction
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic plus;
    logic minus;
    logic wrap_plus;
    logic wrap_minus;
  } dim_route_t;

  // The offset is compared with k/2 as 2*offset against k, so odd sizes need
  // no rounding and no divide.
  function automatic dim_route_t dim_route(input logic [WnCoordBits-1:0] cur,
                                           input logic [WnCoordBits-1:0] dst,
                                           input logic [SpanBits-1:0] size);
    dim_route_t                result;
    logic       [SpanBits-1:0] diff;
    logic       [SpanBits-1:0] offset;
    logic       [SpanBits-1:0] twice;

    diff              = {1'b0, dst} - {1'b0, cur};
    offset            = diff[SpanBits-1] ? diff + size : diff;
    twice             = {offset[SpanBits-2:0], 1'b0};

    result.plus       = (offset != '0) && (twice <= size);
    result.minus      = (offset != '0) && (twice >= size);
    result.wrap_plus  = (cur > dst);
    result.wrap_minus = (cur < dst);
    return result;
  endfunction

  dim_route_t route_x;
  dim_route_t route_y;

  assign route_x = dim_route(cur_x_i, dst_x_i, SizeX);
  assign route_y = dim_route(cur_y_i, dst_y_i, SizeY);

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

  // Coordinates outside the torus are filtered at the interfaces
  always_comb begin
    if ({1'b0, cur_x_i} < SizeX && {1'b0, dst_x_i} < SizeX &&
        {1'b0, cur_y_i} < SizeY && {1'b0, dst_y_i} < SizeY) begin
      a_cand_nonzero : assert final (route_o.cand != '0);
      a_local_alone : assert final (!at_dest || route_o.cand == WnNumPorts'(1));
      a_esc_in_cand : assert final (route_o.cand[route_o.esc_port]);
      a_local_vc0 : assert final (route_o.esc_port != WnPortLocal || !route_o.esc_vc);
    end
  end
`endif

endmodule
