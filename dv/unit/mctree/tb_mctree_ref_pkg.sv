// ============================================================================
// tb_mctree_ref_pkg.sv : reference multicast copies, hops and tree links
// ============================================================================

package tb_mctree_ref_pkg;
  import wn_pkg::*;

  // --------------------------------------------------------------------------
  // Torus geometry
  // --------------------------------------------------------------------------

  // off_x and off_y hold the disabled columns and rows of a harvested die
  typedef struct {
    int                size_x;
    int                size_y;
    int                fit;
    bit [WnMaxDim-1:0] off_x;
    bit [WnMaxDim-1:0] off_y;
  } geom_t;

  // Every function of this package stays out of line in Verilator builds,
  // because inlined at each call they made the build with coverage counters
  // half as large again
  function automatic int wrap(input int value, input int size);
    /*verilator no_inline_task*/
    int result = value % size;
    return (result < 0) ? result + size : result;
  endfunction

  // --------------------------------------------------------------------------
  // Harvested lines
  // --------------------------------------------------------------------------

  function automatic bit dim_off(input geom_t g, input bit in_y, input int index);
    /*verilator no_inline_task*/
    return in_y ? g.off_y[index] : g.off_x[index];
  endfunction

  function automatic bit dim_line(input geom_t g, input bit in_y);
    /*verilator no_inline_task*/
    return in_y ? (g.off_y != '0) : (g.off_x != '0);
  endfunction

  // True when index to is reached from index from in one direction without
  // passing a disabled index
  function automatic bit reaches(input geom_t g, input bit in_y, input int from, input int to,
                                 input bit plus);
    /*verilator no_inline_task*/
    int size = in_y ? g.size_y : g.size_x;
    int pos = from;
    for (int step = 0; step < size; step++) begin
      if (pos == to) return 1;
      pos = plus ? wrap(pos + 1, size) : wrap(pos - 1, size);
      if (dim_off(g, in_y, pos)) return 0;
    end
    return pos == to;
  endfunction

  // Ends of a line: the enabled index before the disabled run, and the one
  // after it
  function automatic int line_last(input geom_t g, input bit in_y);
    /*verilator no_inline_task*/
    int size = in_y ? g.size_y : g.size_x;
    for (int i = 0; i < size; i++)
    if (!dim_off(g, in_y, i) && dim_off(g, in_y, wrap(i + 1, size))) return i;
    return 0;
  endfunction

  function automatic int line_first(input geom_t g, input bit in_y);
    /*verilator no_inline_task*/
    int size = in_y ? g.size_y : g.size_x;
    for (int i = 0; i < size; i++)
    if (!dim_off(g, in_y, i) && dim_off(g, in_y, wrap(i - 1, size))) return i;
    return 0;
  endfunction

  function automatic bit tile_on(input geom_t g, input int x, input int y);
    /*verilator no_inline_task*/
    return !g.off_x[x] && !g.off_y[y];
  endfunction

  // Columns east of x in its half-row take offsets 1 to X/2, the west ones
  // the rest. In a line they are the enabled columns reached going east or
  // going west.
  function automatic bit east_of(input geom_t g, input int x, input int col);
    /*verilator no_inline_task*/
    int offset = wrap(col - x, g.size_x);
    if (dim_line(g, 0)) return col != x && reaches(g, 0, x, col, 1'b1);
    return offset >= 1 && offset <= g.size_x / 2;
  endfunction

  function automatic bit west_of(input geom_t g, input int x, input int col);
    /*verilator no_inline_task*/
    if (dim_line(g, 0)) return col != x && reaches(g, 0, x, col, 1'b0);
    return wrap(col - x, g.size_x) > g.size_x / 2;
  endfunction

  function automatic int east_end(input geom_t g, input int x);
    /*verilator no_inline_task*/
    return dim_line(g, 0) ? line_last(g, 0) : wrap(x + g.size_x / 2, g.size_x);
  endfunction

  function automatic int west_end(input geom_t g, input int x);
    /*verilator no_inline_task*/
    return dim_line(g, 0) ? line_first(g, 0) : wrap(x + g.size_x / 2 + 1, g.size_x);
  endfunction

  // True when stepping from cur towards stop in one direction crosses the
  // wraparound link of that direction (plus: k-1 to 0, minus: 0 to k-1)
  function automatic bit crosses(input int cur, input int stop, input int size, input bit plus);
    /*verilator no_inline_task*/
    int pos = cur;
    for (int step = 0; step < size && pos != stop; step++) begin
      if (plus && pos == size - 1) return 1;
      if (!plus && pos == 0) return 1;
      pos = plus ? wrap(pos + 1, size) : wrap(pos - 1, size);
    end
    return 0;
  endfunction

  function automatic int north_end(input geom_t g, input int ys);
    /*verilator no_inline_task*/
    if (dim_line(g, 1)) return line_last(g, 1);
    return wrap(ys + (g.size_y + 1) / 2 - 1, g.size_y);
  endfunction

  function automatic int south_end(input geom_t g, input int ys);
    /*verilator no_inline_task*/
    if (dim_line(g, 1)) return line_first(g, 1);
    return wrap(ys + (g.size_y + 1) / 2, g.size_y);
  endfunction

  // --------------------------------------------------------------------------
  // Copies of one set
  // --------------------------------------------------------------------------

  typedef struct {
    bit                     north;
    int                     band;
    int                     rows;
    logic [WnMcMapBits-1:0] map;
    int                     count;
    int                     dst_x;
    int                     dst_y;
    int                     row_y[$];
  } copy_t;

  typedef bit tile_set_t[WnMaxTiles];

  function automatic bit row_has(input geom_t g, input tile_set_t set, input int y);
    /*verilator no_inline_task*/
    for (int x = 0; x < g.size_x; x++) if (set[y*g.size_x+x]) return 1;
    return 0;
  endfunction

  // Rows of one half in travel order, nearest first, with their hop counts
  function automatic void half_rows(input geom_t g, input int ys, input bit north,
                                    output int rows[$], output int hops[$]);
    /*verilator no_inline_task*/
    int upper = (g.size_y + 1) / 2;
    rows = {};
    hops = {};
    if (dim_line(g, 1)) begin
      for (int r = north ? 0 : 1; r < g.size_y; r++) begin
        int row = wrap(ys + (north ? r : -r), g.size_y);
        if (dim_off(g, 1, row)) break;
        rows.push_back(row);
        hops.push_back(r);
      end
    end else if (north) begin
      for (int r = 0; r < upper; r++) begin
        rows.push_back(wrap(ys + r, g.size_y));
        hops.push_back(r);
      end
    end else begin
      for (int r = g.size_y - 1; r >= upper; r--) begin
        rows.push_back(wrap(ys + r, g.size_y));
        hops.push_back(g.size_y - r);
      end
    end
  endfunction

  function automatic void make_copies(input geom_t g, input tile_set_t set, input int xs,
                                      input int ys, output copy_t copies[$]);
    /*verilator no_inline_task*/
    int north_rows  [$];
    int south_rows  [$];
    int unused      [$];
    bit south_first;
    copies = {};
    foreach (copies[i]) copies[i].row_y = {};

    // Half B goes first unless its trunk is shorter than that of half A
    half_rows(g, ys, 1'b1, north_rows, unused);
    half_rows(g, ys, 1'b0, south_rows, unused);
    south_first = (south_rows.size() >= north_rows.size() - 1);

    for (int pass = 0; pass < 2; pass++) begin
      bit north = (pass == 1) == south_first;
      int rows                               [$];
      int hops                               [$];
      int i = 0;
      half_rows(g, ys, north, rows, hops);
      while (i < rows.size()) begin
        copy_t copy;
        int    window_end;
        int    last;
        if (!row_has(g, set, rows[i])) begin
          i++;
          continue;
        end
        window_end = i + g.fit - 1;
        if (window_end > rows.size() - 1) window_end = rows.size() - 1;
        last = i;
        for (int j = i; j <= window_end; j++) if (row_has(g, set, rows[j])) last = j;
        copy.north = north;
        copy.band  = hops[i];
        copy.rows  = last - i + 1;
        copy.map   = '0;
        copy.count = 0;
        copy.dst_x = xs;
        copy.dst_y = north ? north_end(g, ys) : south_end(g, ys);
        copy.row_y = {};
        for (int j = 0; j < copy.rows; j++) begin
          copy.row_y.push_back(rows[i+j]);
          for (int x = 0; x < g.size_x; x++) begin
            if (set[rows[i+j]*g.size_x+x]) begin
              copy.map[j*g.size_x+x] = 1'b1;
              copy.count++;
            end
          end
        end
        copies.push_back(copy);
        i = window_end + 1;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Links of the tree
  // --------------------------------------------------------------------------

  function automatic string link_name(input int x, input int y, input int port);
    /*verilator no_inline_task*/
    return $sformatf("%0d,%0d>%0d", x, y, port);
  endfunction

  // The trunk of a copy reaches the last row of its band, and each row of the
  // band branches to its farthest destination on either side.
  function automatic void copy_links(input geom_t g, input tile_set_t set, input int xs,
                                     input int ys, input copy_t copy, inout int links[string]);
    /*verilator no_inline_task*/
    int y = ys;
    int far_hops = copy.band + copy.rows - 1;
    for (int h = 0; h < far_hops; h++) begin
      string name = link_name(xs, y, copy.north ? WnPortNorth : WnPortSouth);
      links[name] = links.exists(name) ? links[name] + 1 : 1;
      y           = wrap(y + (copy.north ? 1 : -1), g.size_y);
    end
    foreach (copy.row_y[j]) begin
      int row = copy.row_y[j];
      int east_far = 0;
      int west_far = 0;
      for (int x = 0; x < g.size_x; x++) begin
        if (!set[row*g.size_x+x]) continue;
        if (east_of(g, xs, x) && wrap(x - xs, g.size_x) > east_far)
          east_far = wrap(x - xs, g.size_x);
        if (west_of(g, xs, x) && wrap(xs - x, g.size_x) > west_far)
          west_far = wrap(xs - x, g.size_x);
      end
      for (int h = 0; h < east_far; h++) begin
        string name = link_name(wrap(xs + h, g.size_x), row, WnPortEast);
        links[name] = links.exists(name) ? links[name] + 1 : 1;
      end
      for (int h = 0; h < west_far; h++) begin
        string name = link_name(wrap(xs - h, g.size_x), row, WnPortWest);
        links[name] = links.exists(name) ? links[name] + 1 : 1;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // One hop: route at a router and the header on each output
  // --------------------------------------------------------------------------

  typedef struct {
    wn_mc_t                 mc;
    logic [WnMcMapBits-1:0] map;
    int                     dst_x;
    int                     dst_y;
  } mc_hdr_t;

  function automatic bit row_bit(input geom_t g, input mc_hdr_t h, input int row, input int x);
    /*verilator no_inline_task*/
    return h.map[row*g.size_x+x];
  endfunction

  function automatic wn_route_t hop_route(input geom_t g, input int x, input int y,
                                          input mc_hdr_t h);
    /*verilator no_inline_task*/
    wn_route_t r;
    bit        trunk = (h.mc.kind == WnMcTrunkPlus || h.mc.kind == WnMcTrunkMinus);
    r = '0;
    if (trunk && h.mc.band != 0) begin
      if (h.mc.kind == WnMcTrunkPlus) r.cand[WnPortNorth] = 1;
      else r.cand[WnPortSouth] = 1;
    end else if (trunk) begin
      r.cand[WnPortLocal] = row_bit(g, h, 0, x);
      for (int col = 0; col < g.size_x; col++) begin
        if (row_bit(g, h, 0, col) && east_of(g, x, col)) r.cand[WnPortEast] = 1;
        if (row_bit(g, h, 0, col) && west_of(g, x, col)) r.cand[WnPortWest] = 1;
      end
      if (h.mc.rows > 1) begin
        if (h.mc.kind == WnMcTrunkPlus) r.cand[WnPortNorth] = 1;
        else r.cand[WnPortSouth] = 1;
      end
      if (r.cand[WnPortEast]) r.mc_vc[WnPortEast] = crosses(x, east_end(g, x), g.size_x, 1);
      if (r.cand[WnPortWest]) r.mc_vc[WnPortWest] = crosses(x, west_end(g, x), g.size_x, 0);
    end else begin
      r.cand[WnPortLocal] = row_bit(g, h, 0, x);
      for (int col = 0; col < g.size_x; col++) begin
        if (col != x && row_bit(g, h, 0, col)) begin
          if (h.mc.kind == WnMcBranchEast) r.cand[WnPortEast] = 1;
          else r.cand[WnPortWest] = 1;
        end
      end
      if (r.cand[WnPortEast]) r.mc_vc[WnPortEast] = crosses(x, h.dst_x, g.size_x, 1);
      if (r.cand[WnPortWest]) r.mc_vc[WnPortWest] = crosses(x, h.dst_x, g.size_x, 0);
    end
    if (r.cand[WnPortNorth]) r.mc_vc[WnPortNorth] = crosses(y, h.dst_y, g.size_y, 1);
    if (r.cand[WnPortSouth]) r.mc_vc[WnPortSouth] = crosses(y, h.dst_y, g.size_y, 0);
    return r;
  endfunction

  // Header as it leaves output port of the router at (x, y)
  function automatic mc_hdr_t hop_header(input geom_t g, input int x, input int y, input int port,
                                         input mc_hdr_t h);
    /*verilator no_inline_task*/
    mc_hdr_t next = h;
    bit      trunk = (h.mc.kind == WnMcTrunkPlus || h.mc.kind == WnMcTrunkMinus);
    if (port == WnPortNorth || port == WnPortSouth) begin
      if (h.mc.band != 0) begin
        next.mc.band = h.mc.band - 1;
      end else begin
        next.mc.rows = h.mc.rows - 1;
        next.map     = '0;
        for (int row = 1; row < WnMaxDim; row++) begin
          for (int col = 0; col < g.size_x; col++) begin
            if (row * g.size_x + col < WnMcMapBits && row_bit(g, h, row, col))
              next.map[(row-1)*g.size_x+col] = 1'b1;
          end
        end
      end
    end else if (port == WnPortEast || port == WnPortWest) begin
      next.map = '0;
      if (trunk) begin
        next.mc.kind = (port == WnPortEast) ? WnMcBranchEast : WnMcBranchWest;
        next.mc.band = 0;
        next.mc.rows = 1;
        next.dst_x   = (port == WnPortEast) ? east_end(g, x) : west_end(g, x);
        next.dst_y   = y;
        for (int col = 0; col < g.size_x; col++) begin
          if (row_bit(
                  g, h, 0, col
              ) && ((port == WnPortEast) ? east_of(
                  g, x, col
              ) : west_of(
                  g, x, col
              )))
            next.map[col] = 1'b1;
        end
      end else begin
        for (int col = 0; col < g.size_x; col++)
        if (col != x) next.map[col] = row_bit(g, h, 0, col);
      end
    end
    return next;
  endfunction

endpackage
