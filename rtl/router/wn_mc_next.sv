// ============================================================================
// wn_mc_next.sv : multicast header rewrite for one router output
// ============================================================================

module wn_mc_next
  import wn_pkg::*;
#(
    parameter wn_cfg_t  Cfg  = WnCfgDefault,
    parameter wn_port_e Port = WnPortNorth
) (
    input  logic        [WnCoordBits-1:0] cur_x_i,
    input  logic        [WnCoordBits-1:0] cur_y_i,
    input  wn_mc_t                        mc_i,
    input  logic        [WnMcMapBits-1:0] map_i,
    input  logic        [WnCoordBits-1:0] dst_x_i,
    input  logic        [WnCoordBits-1:0] dst_y_i,
    // Branches read the column map alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wn_harvest_t                   harvest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wn_mc_t                        mc_o,
    output logic        [WnMcMapBits-1:0] map_o,
    output logic        [WnCoordBits-1:0] dst_x_o,
    output logic        [WnCoordBits-1:0] dst_y_o
);

  localparam int unsigned SizeX = Cfg.num_x;
  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SpanX = SpanBits'(Cfg.num_x);
  localparam logic [SpanBits-1:0] HalfX = SpanBits'(Cfg.num_x / 2);

  // --------------------------------------------------------------------------
  // Columns around the router
  // --------------------------------------------------------------------------

  // A line splits its enabled columns by line order around the router, and
  // its branches end at the last and first index of the line
  logic [      SizeX-1:0] own_col;
  logic [      SizeX-1:0] east_cols;
  logic [      SizeX-1:0] west_cols;
  logic [      SizeX-1:0] east_side;
  logic [      SizeX-1:0] west_side;
  logic [      SizeX-1:0] line_east;
  logic [      SizeX-1:0] line_west;
  logic [   SpanBits-1:0] line_pos_x;
  logic [   SpanBits-1:0] east_last;
  logic [   SpanBits-1:0] west_first;
  logic [   SpanBits-1:0] east_sum;
  logic [   SpanBits-1:0] west_sum;
  logic [WnCoordBits-1:0] east_end;
  logic [WnCoordBits-1:0] west_end;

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

  assign east_sum = {1'b0, cur_x_i} + HalfX;
  assign west_sum = {1'b0, cur_x_i} + HalfX + 1'b1;

  always_comb begin
    if (harvest_i.x.line) begin
      east_end = line_index(harvest_i.x, WnCoordBits'(harvest_i.x.count - 1'b1), SizeX);
      west_end = harvest_i.x.start;
    end else begin
      east_end = WnCoordBits'((east_sum >= SpanX) ? east_sum - SpanX : east_sum);
      west_end = WnCoordBits'((west_sum >= SpanX) ? west_sum - SpanX : west_sum);
    end
  end

  // Ring or line masks, chosen by the straps
  assign east_side = harvest_i.x.line ? line_east : east_cols;
  assign west_side = harvest_i.x.line ? line_west : west_cols;

  // --------------------------------------------------------------------------
  // Rewrite
  // --------------------------------------------------------------------------

  logic [SizeX-1:0] row;
  logic             trunk;

  assign row   = map_i[SizeX-1:0];
  assign trunk = (mc_i.kind == WnMcTrunkPlus) || (mc_i.kind == WnMcTrunkMinus);

  always_comb begin
    mc_o    = mc_i;
    map_o   = map_i;
    dst_x_o = dst_x_i;
    dst_y_o = dst_y_i;

    unique case (Port)
      WnPortNorth, WnPortSouth: begin
        if (mc_i.band != '0) begin
          mc_o.band = mc_i.band - 1'b1;
        end else begin
          mc_o.rows = mc_i.rows - 1'b1;
          map_o     = map_i >> SizeX;
        end
      end

      WnPortEast, WnPortWest: begin
        map_o = '0;
        if (trunk) begin
          mc_o.kind        = (Port == WnPortEast) ? WnMcBranchEast : WnMcBranchWest;
          mc_o.band        = '0;
          mc_o.rows        = 5'd1;
          map_o[SizeX-1:0] = row & ((Port == WnPortEast) ? east_side : west_side);
          dst_x_o          = (Port == WnPortEast) ? east_end : west_end;
          dst_y_o          = cur_y_i;
        end else begin
          map_o[SizeX-1:0] = row & ~own_col;
        end
      end

      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_x >= 1 && Cfg.num_x <= WnMaxDim)
    else $fatal(1, "wn_mc_next: torus size out of range");
  end

  // A column map that is invalid, with no enabled column or two disabled
  // runs, has no line to end in, and no multicast copy is sent on it
  always_comb begin
    if (harvest_i.x.valid && {1'b0, cur_x_i} < SpanX) begin
      a_ends_in_torus : assert final ({1'b0, east_end} < SpanX && {1'b0, west_end} < SpanX);
    end
  end
`endif

endmodule
