// ============================================================================
// wn_mc_split.sv : multicast set split into trunk copies
// ============================================================================

module wn_mc_split
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic        [   WnMaxTiles-1:0] set_i,
    input  logic        [  WnCoordBits-1:0] src_x_i,
    input  logic        [  WnCoordBits-1:0] src_y_i,
    input  wn_harvest_t                     harvest_i,
    output logic                            busy_o,
    output logic                            copy_valid_o,
    input  logic                            copy_ready_i,
    output wn_mc_t                          copy_mc_o,
    output logic        [  WnMcMapBits-1:0] copy_map_o,
    output logic        [WnRespCntBits-1:0] copy_count_o,
    output logic        [  WnCoordBits-1:0] copy_dst_x_o,
    output logic        [  WnCoordBits-1:0] copy_dst_y_o,
    output wn_route_t                       copy_route_o,
    output logic                            copy_last_o,
    output logic        [WnRespCntBits-1:0] total_o
);

  localparam int unsigned SizeX = Cfg.num_x;
  localparam int unsigned SizeY = Cfg.num_y;
  localparam int unsigned Tiles = SizeX * SizeY;
  localparam int unsigned RowsNorth = (SizeY + 1) / 2;
  localparam int unsigned RowsSouth = SizeY / 2;
  localparam int unsigned Slots = (SizeY - 1 > RowsNorth) ? SizeY - 1 : RowsNorth;
  localparam int unsigned Fit = mc_rows_fit(Cfg);
  localparam int unsigned MapRows = (Fit < Slots) ? Fit : Slots;
  localparam int unsigned SlotBits = clog2_min1(Slots);
  localparam int unsigned RowCntBits = $clog2(WnMaxDim + 1);
  localparam int unsigned SpanBits = WnCoordBits + 1;
  localparam logic [SpanBits-1:0] SpanY = SpanBits'(SizeY);
  localparam logic [WnMaxTiles-1:0] TileMask = {WnMaxTiles{1'b1}} >> (WnMaxTiles - Tiles);
  localparam int unsigned TileBits = $clog2(WnMaxTiles);

  // Sides of the loaded set
  localparam int South = 0;
  localparam int North = 1;

  typedef logic [SizeX-1:0] row_t;
  typedef logic [RowCntBits-1:0] row_cnt_t;

  // Balanced adder tree over the low size bits, size a power of two
  function automatic logic [WnRespCntBits-1:0] count_ones(logic [WnMaxTiles-1:0] bits, int size);
    logic [WnRespCntBits-1:0] sum[2*WnMaxTiles];
    sum[0] = '0;
    for (int n = 0; n < size; n++) sum[size+n] = WnRespCntBits'(bits[n]);
    for (int n = size - 1; n >= 1; n--) sum[n] = sum[2*n] + sum[2*n+1];
    return sum[1];
  endfunction

  // --------------------------------------------------------------------------
  // Halves
  // --------------------------------------------------------------------------

  // In a line of rows the north half runs from the source row to the last
  // enabled row and the south half from the row below the source back to the
  // first. A ring keeps its fixed halves. The straps and the source are
  // static, so these values are off the set path.
  logic [WnCoordBits-1:0] src_pos;
  logic [   SpanBits-1:0] north_rows;
  logic [   SpanBits-1:0] south_rows;
  logic                   south_first;
  logic [WnCoordBits-1:0] north_end;
  logic [WnCoordBits-1:0] south_end;

  always_comb begin
    logic [SpanBits-1:0] ring_north_end;
    logic [SpanBits-1:0] ring_south_end;
    ring_north_end = {1'b0, src_y_i} + SpanBits'(RowsNorth - 1);
    ring_south_end = {1'b0, src_y_i} + SpanBits'(RowsNorth);
    if (ring_north_end >= SpanY) ring_north_end = ring_north_end - SpanY;
    if (ring_south_end >= SpanY) ring_south_end = ring_south_end - SpanY;

    src_pos = line_pos(harvest_i.y, src_y_i, SizeY);
    if (harvest_i.y.line) begin
      north_rows = harvest_i.y.count - {1'b0, src_pos};
      south_rows = {1'b0, src_pos};
      north_end  = line_index(harvest_i.y, WnCoordBits'(harvest_i.y.count - 1'b1), SizeY);
      south_end  = harvest_i.y.start;
    end else begin
      north_rows = SpanBits'(RowsNorth);
      south_rows = SpanBits'(RowsSouth);
      north_end  = WnCoordBits'(ring_north_end);
      south_end  = WnCoordBits'(ring_south_end);
    end

    // Half B goes first unless its trunk is shorter in hops than that of A
    south_first = (south_rows + 1'b1 >= north_rows);
  end

  // --------------------------------------------------------------------------
  // Set in travel order
  // --------------------------------------------------------------------------

  // Slot t of the north half is row ys + t, slot t of the south half is row
  // ys - 1 - t, both modulo Y; slots past a half stay empty.
  row_t     [1:0][Slots-1:0] load_rows;
  row_cnt_t [1:0][Slots-1:0] load_counts;
  logic     [1:0][Slots-1:0] load_pend;

  always_comb begin
    for (int t = 0; t < int'(Slots); t++) begin
      logic [SpanBits-1:0] north_row;
      logic [SpanBits-1:0] south_row;
      north_row = {1'b0, src_y_i} + SpanBits'(t);
      if (north_row >= SpanY) north_row = north_row - SpanY;
      south_row = {1'b0, src_y_i} - SpanBits'(t + 1);
      if (south_row[SpanBits-1]) south_row = south_row + SpanY;

      load_rows[North][t] = '0;
      load_rows[South][t] = '0;
      for (int y = 0; y < int'(SizeY); y++) begin
        if (SpanBits'(t) < north_rows && north_row == SpanBits'(y))
          load_rows[North][t] = set_i[TileBits'(y*SizeX)+:SizeX];
        if (SpanBits'(t) < south_rows && south_row == SpanBits'(y))
          load_rows[South][t] = set_i[TileBits'(y*SizeX)+:SizeX];
      end

      for (int side = 0; side < 2; side++) begin
        load_counts[side][t] = RowCntBits'(count_ones(WnMaxTiles'(load_rows[side][t]), WnMaxDim));
        load_pend[side][t]   = |load_rows[side][t];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Loaded set
  // --------------------------------------------------------------------------

  row_t     [              1:0][      Slots-1:0] rows_q;
  row_cnt_t [              1:0][      Slots-1:0] counts_q;
  logic     [              1:0][      Slots-1:0] pend_q;
  logic     [  WnCoordBits-1:0]                  src_x_q;
  logic     [  WnCoordBits-1:0]                  src_y_q;
  logic     [              1:0][WnCoordBits-1:0] end_y_q;
  logic                                          south_first_q;
  logic     [WnRespCntBits-1:0]                  total_q;
  logic                                          start;
  logic                                          advance;
  logic     [              1:0][      Slots-1:0] pend_next;

  assign start = start_i && !busy_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (start) begin
      pend_q <= load_pend;
    end else if (advance) begin
      pend_q <= pend_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rows_q         <= load_rows;
      counts_q       <= load_counts;
      src_x_q        <= src_x_i;
      src_y_q        <= src_y_i;
      end_y_q[North] <= north_end;
      end_y_q[South] <= south_end;
      south_first_q  <= south_first;
      total_q        <= count_ones(WnMaxTiles'(set_i[Tiles-1:0]), WnMaxTiles);
    end
  end

  // --------------------------------------------------------------------------
  // Next band
  // --------------------------------------------------------------------------

  // The window covers Fit slots from the first pending one. Its mask is the
  // prefix OR of the pending slots less the same shifted by Fit, so finding
  // the band takes no adder.
  logic                          side;
  logic      [        Slots-1:0] pend;
  logic                          seen_any;
  logic      [        Slots-1:0] reached;
  logic      [        Slots-1:0] window;
  logic      [        Slots-1:0] taken;
  logic      [     SlotBits-1:0] first;
  logic      [     SlotBits-1:0] last;
  logic                          have_band;
  row_t      [      MapRows-1:0] band_rows;
  logic      [WnRespCntBits-1:0] band_count;
  wn_mc_t                        band_mc;
  logic      [  WnMcMapBits-1:0] band_map;
  logic                          band_last;
  wn_route_t                     band_route;

  assign side      = south_first_q ? (pend_q[South] == '0) : (pend_q[North] != '0);
  assign pend      = pend_q[side];
  assign have_band = (pend_q != '0);

  always_comb begin
    seen_any = 1'b0;
    for (int t = 0; t < int'(Slots); t++) begin
      seen_any   = seen_any || pend[t];
      reached[t] = seen_any;
    end
    window = reached;
    for (int t = 0; t < int'(Slots); t++) begin
      for (int k = 0; k < int'(Slots); k++) begin
        if (k + int'(Fit) == t && reached[k]) window[t] = 1'b0;
      end
    end
    taken = pend & window;

    first = '0;
    last  = '0;
    for (int t = int'(Slots) - 1; t >= 0; t--) if (pend[t]) first = SlotBits'(t);
    for (int t = 0; t < int'(Slots); t++) if (taken[t]) last = SlotBits'(t);

    band_count = '0;
    for (int t = 0; t < int'(Slots); t++) begin
      if (window[t]) band_count = band_count + WnRespCntBits'(counts_q[side][t]);
    end
  end

  always_comb begin
    band_rows = '0;
    for (int j = 0; j < int'(MapRows); j++) begin
      for (int t = j; t < int'(Slots); t++) begin
        if (int'(first) + j == t) band_rows[j] = rows_q[side][t];
      end
    end
    band_map                    = '0;
    band_map[MapRows*SizeX-1:0] = band_rows[MapRows-1:0];

    band_mc.kind                = side ? WnMcTrunkPlus : WnMcTrunkMinus;
    band_mc.band                = 4'(first) + 4'(!side);
    band_mc.rows                = 5'(last) - 5'(first) + 5'd1;

    pend_next                   = pend_q;
    pend_next[side]             = pend & ~window;
    band_last                   = (pend_next == '0);
  end

  wn_mc_route #(
      .Cfg(Cfg)
  ) u_route (
      .cur_x_i  (src_x_q),
      .cur_y_i  (src_y_q),
      .harvest_i(harvest_i),
      .mc_i     (band_mc),
      .map_i    (band_map),
      .dst_x_i  (src_x_q),
      .dst_y_i  (end_y_q[side]),
      .route_o  (band_route)
  );

  // --------------------------------------------------------------------------
  // Copy register
  // --------------------------------------------------------------------------

  logic copy_valid_q;

  assign advance = have_band && (!copy_valid_q || copy_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else if (advance) begin
      copy_valid_q <= 1'b1;
    end else if (copy_ready_i) begin
      copy_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      copy_mc_o    <= band_mc;
      copy_map_o   <= band_map;
      copy_count_o <= band_count;
      copy_dst_x_o <= src_x_q;
      copy_dst_y_o <= end_y_q[side];
      copy_route_o <= band_route;
      copy_last_o  <= band_last;
    end
  end

  assign copy_valid_o = copy_valid_q;
  assign busy_o       = have_band || copy_valid_q;
  assign total_o      = total_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (cfg_valid(Cfg) && Fit >= 1)
    else $fatal(1, "wn_mc_split: configuration out of range");
  end

  logic last_sent_q;

  // Last copy taken in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_sent_q <= 1'b0;
    else last_sent_q <= copy_valid_o && copy_ready_i && copy_last_o;
  end

  a_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!copy_valid_o || (copy_count_o != '0 && copy_map_o != '0)) &&
                   (!last_sent_q || !busy_o) &&
                   (!have_band || (band_mc.rows >= 5'd1 && band_mc.rows <= 5'(MapRows))) &&
                   (!start || (set_i & ~TileMask) == '0));

  // Tiles in disabled rows or columns, bit y * X + x
  logic [WnMaxTiles-1:0] disabled_tiles;

  always_comb begin
    disabled_tiles = '0;
    for (int y = 0; y < int'(SizeY); y++) begin
      for (int x = 0; x < int'(SizeX); x++) begin
        disabled_tiles[TileBits'(y*SizeX+x)] = !harvest_i.x.enabled[x] || !harvest_i.y.enabled[y];
      end
    end
  end

  // Destinations of the copies taken so far
  logic [WnRespCntBits-1:0] sent_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sent_count_q <= '0;
    else if (copy_valid_o && copy_ready_i)
      sent_count_q <= copy_last_o ? '0 : sent_count_q + copy_count_o;
  end

  // Destinations of the loaded halves and of the whole set
  logic [WnRespCntBits-1:0] load_total;
  logic [WnRespCntBits-1:0] set_total;

  always_comb begin
    load_total = '0;
    for (int half = 0; half < 2; half++) begin
      for (int t = 0; t < int'(Slots); t++) begin
        load_total = load_total + WnRespCntBits'(load_counts[half][t]);
      end
    end
  end

  assign set_total = count_ones(set_i, WnMaxTiles);

  // The set holds enabled tiles only, the halves take each of its rows once,
  // and the copies together count the whole set
  a_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!start || (harvest_i.valid && (set_i & disabled_tiles) == '0 &&
                               load_total == set_total)) &&
                   (!(copy_valid_o && copy_ready_i && copy_last_o) ||
                    sent_count_q + copy_count_o == total_o));

  a_copy_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   copy_valid_o && !copy_ready_i |=> copy_valid_o && $stable(
      {copy_mc_o, copy_map_o, copy_count_o, copy_dst_y_o, copy_route_o, copy_last_o}
  ));
`endif

endmodule
