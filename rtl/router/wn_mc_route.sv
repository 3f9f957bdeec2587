// ============================================================================
// wn_mc_route.sv : lookahead route of a multicast header
// ============================================================================

module wn_mc_route
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic        [WnCoordBits-1:0] cur_x_i,
    input  logic        [WnCoordBits-1:0] cur_y_i,
    input  wn_mc_t                        mc_i,
    // Only row 0 of the map decides the route
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [WnMcMapBits-1:0] map_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [WnCoordBits-1:0] dst_x_i,
    input  logic        [WnCoordBits-1:0] dst_y_i,
    // Branches read the column map alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_harvest_t                   harvest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wn_route_t                     route_o
);

  localparam int unsigned SizeX = Cfg.num_x;
  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SpanX = SpanBits'(Cfg.num_x);
  localparam logic [SpanBits-1:0] HalfX = SpanBits'(Cfg.num_x / 2);

  // --------------------------------------------------------------------------
  // Columns around the router
  // --------------------------------------------------------------------------

  // The masks depend on the straps and the coordinates only, which are
  // static, so they stay off the path from the header. A line branches east
  // to the enabled columns after the router in line order and west to those
  // before it, and leaves out the disabled ones.
  logic [   SizeX-1:0] own_col;
  logic [   SizeX-1:0] east_cols;
  logic [   SizeX-1:0] west_cols;
  logic [   SizeX-1:0] east_side;
  logic [   SizeX-1:0] west_side;
  logic [   SizeX-1:0] line_east;
  logic [   SizeX-1:0] line_west;
  logic [SpanBits-1:0] line_pos_x;
  logic [SpanBits-1:0] east_last;
  logic [SpanBits-1:0] west_first;
  logic                east_wraps;
  logic                west_wraps;

  assign line_pos_x = {1'b0, line_pos(harvest_i.x, cur_x_i, SizeX)};
  assign east_last  = harvest_i.x.count - line_pos_x - 1'b1;
  assign west_first = SpanX - line_pos_x;

  always_comb begin
    for (int x = 0; x < int'(SizeX); x++) begin
      logic [SpanBits-1:0] diff;
      logic [SpanBits-1:0] offset;
      diff         = SpanBits'(x) - {1'b0, cur_x_i};
      offset       = diff[SpanBits-1] ? diff + SpanX : diff;
      own_col[x]   = (offset == '0);
      east_cols[x] = (offset != '0) && (offset <= HalfX);
      west_cols[x] = (offset > HalfX);
      line_east[x] = (offset != '0) && (offset <= east_last);
      line_west[x] = (offset != '0) && (offset >= west_first);
    end
  end

  // Ring or line masks, chosen by the straps
  assign east_side = harvest_i.x.line ? line_east : east_cols;
  assign west_side = harvest_i.x.line ? line_west : west_cols;

  // Half-row ends are (x + X/2) mod X east and (x + X/2 + 1) mod X west in
  // a ring, and the last and first index of a line
  always_comb begin
    if (harvest_i.x.line) begin
      east_wraps = (cur_x_i >
                    line_index(harvest_i.x, WnCoordBits'(harvest_i.x.count - 1'b1), SizeX));
      west_wraps = (cur_x_i < harvest_i.x.start);
    end else begin
      east_wraps = ({1'b0, cur_x_i} + HalfX >= SpanX);
      west_wraps = ({1'b0, cur_x_i} + HalfX + 1'b1 < SpanX);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  logic [SizeX-1:0] row;
  logic             trunk;
  logic             at_row;
  logic             go_east;
  logic             go_west;
  logic             go_north;
  logic             go_south;

  assign row = map_i[SizeX-1:0];
  assign trunk = (mc_i.kind == WnMcTrunkPlus) || (mc_i.kind == WnMcTrunkMinus);
  assign at_row = trunk && (mc_i.band == '0);

  assign go_east = at_row ? |(row & east_side) : (mc_i.kind == WnMcBranchEast) && |(row & ~own_col);
  assign go_west = at_row ? |(row & west_side) : (mc_i.kind == WnMcBranchWest) && |(row & ~own_col);
  assign go_north = (mc_i.kind == WnMcTrunkPlus) && (mc_i.band != '0 || mc_i.rows > 5'd1);
  assign go_south = (mc_i.kind == WnMcTrunkMinus) && (mc_i.band != '0 || mc_i.rows > 5'd1);

  always_comb begin
    route_o.cand               = '0;
    route_o.cand[WnPortLocal]  = (at_row || !trunk) && |(row & own_col);
    route_o.cand[WnPortEast]   = go_east;
    route_o.cand[WnPortWest]   = go_west;
    route_o.cand[WnPortNorth]  = go_north;
    route_o.cand[WnPortSouth]  = go_south;

    route_o.mc_vc              = '0;
    route_o.mc_vc[WnPortEast]  = go_east && (trunk ? east_wraps : cur_x_i > dst_x_i);
    route_o.mc_vc[WnPortWest]  = go_west && (trunk ? west_wraps : cur_x_i < dst_x_i);
    route_o.mc_vc[WnPortNorth] = go_north && (cur_y_i > dst_y_i);
    route_o.mc_vc[WnPortSouth] = go_south && (cur_y_i < dst_y_i);

    route_o.esc_port           = WnPortLocal;
    route_o.esc_vc             = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The three column classes split the row, less the disabled columns of a
  // line
  logic [SizeX-1:0] off_cols;
  logic             cur_on;

  assign off_cols = harvest_i.x.line ? ~harvest_i.x.enabled[SizeX-1:0] : '0;
  assign cur_on   = harvest_i.x.line ? harvest_i.x.valid && harvest_i.x.enabled[cur_x_i] :
      {1'b0, cur_x_i} < SpanX;

  always_comb begin
    if (cur_on) begin
      a_cols_disjoint :
      assert final ((own_col & east_side) == '0 && (own_col & west_side) == '0 &&
                    (east_side & west_side) == '0);
      a_cols_cover : assert final ((own_col | east_side | west_side | off_cols) == '1);
    end

    // Checked per output under an if, because a header register that was
    // never written, as in a tile held in reset, is unknown in a four-state
    // simulation
    for (int port = 1; port < WnNumPorts; port++) begin
      if (route_o.mc_vc[port]) begin
        a_mc_vc_on_cand : assert final (route_o.cand[port]);
      end
    end
  end
`endif

endmodule
