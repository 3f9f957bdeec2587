// ============================================================================
// wn_mc_next.sv : multicast header rewrite for one router output
// ============================================================================

module wn_mc_next
  import wn_pkg::*;
#(
    parameter wn_cfg_t  Cfg  = WnCfgDefault,
    parameter wn_port_e Port = WnPortNorth
) (
    input  logic   [WnCoordBits-1:0] cur_x_i,
    input  logic   [WnCoordBits-1:0] cur_y_i,
    input  wn_mc_t                   mc_i,
    input  logic   [WnMcMapBits-1:0] map_i,
    input  logic   [WnCoordBits-1:0] dst_x_i,
    input  logic   [WnCoordBits-1:0] dst_y_i,
    output wn_mc_t                   mc_o,
    output logic   [WnMcMapBits-1:0] map_o,
    output logic   [WnCoordBits-1:0] dst_x_o,
    output logic   [WnCoordBits-1:0] dst_y_o
);

  localparam int unsigned SizeX = Cfg.num_x;
  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SpanX = SpanBits'(Cfg.num_x);
  localparam logic [SpanBits-1:0] HalfX = SpanBits'(Cfg.num_x / 2);

  // --------------------------------------------------------------------------
  // Columns around the router
  // --------------------------------------------------------------------------

  logic [      SizeX-1:0] own_col;
  logic [      SizeX-1:0] east_cols;
  logic [      SizeX-1:0] west_cols;
  logic [   SpanBits-1:0] east_sum;
  logic [   SpanBits-1:0] west_sum;
  logic [WnCoordBits-1:0] east_end;
  logic [WnCoordBits-1:0] west_end;

  always_comb begin
    for (int x = 0; x < int'(SizeX); x++) begin
      logic [SpanBits-1:0] diff;
      logic [SpanBits-1:0] offset;
      diff         = SpanBits'(x) - {1'b0, cur_x_i};
      offset       = diff[SpanBits-1] ? diff + SpanX : diff;
      own_col[x]   = (offset == '0);
      east_cols[x] = (offset != '0) && (offset <= HalfX);
      west_cols[x] = (offset > HalfX);
    end
  end

  assign east_sum = {1'b0, cur_x_i} + HalfX;
  assign west_sum = {1'b0, cur_x_i} + HalfX + 1'b1;
  assign east_end = WnCoordBits'((east_sum >= SpanX) ? east_sum - SpanX : east_sum);
  assign west_end = WnCoordBits'((west_sum >= SpanX) ? west_sum - SpanX : west_sum);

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
          map_o[SizeX-1:0] = row & ((Port == WnPortEast) ? east_cols : west_cols);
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

  always_comb begin
    if ({1'b0, cur_x_i} < SpanX) begin
      a_ends_in_torus : assert final ({1'b0, east_end} < SpanX && {1'b0, west_end} < SpanX);
    end
  end
`endif

endmodule
