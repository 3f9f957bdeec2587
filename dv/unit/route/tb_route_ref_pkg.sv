// ============================================================================
// tb_route_ref_pkg.sv : reference route by walking the torus
// ============================================================================

package tb_route_ref_pkg;
  import wn_pkg::*;

  function automatic int step_plus(input int pos, input int size);
    return (pos == size - 1) ? 0 : pos + 1;
  endfunction

  function automatic int step_minus(input int pos, input int size);
    return (pos == 0) ? size - 1 : pos - 1;
  endfunction

  function automatic int walk_plus(input int from, input int to, input int size);
    int pos = from;
    int steps = 0;
    while (pos != to) begin
      pos = step_plus(pos, size);
      steps++;
    end
    return steps;
  endfunction

  function automatic int walk_minus(input int from, input int to, input int size);
    int pos = from;
    int steps = 0;
    while (pos != to) begin
      pos = step_minus(pos, size);
      steps++;
    end
    return steps;
  endfunction

  // True when the walk in the given direction uses that direction's wrap link
  function automatic bit walk_wraps(input int from, input int to, input int size, input bit plus);
    int pos = from;
    bit wraps = 0;
    while (pos != to) begin
      if (plus) begin
        if (pos == size - 1) wraps = 1;
        pos = step_plus(pos, size);
      end else begin
        if (pos == 0) wraps = 1;
        pos = step_minus(pos, size);
      end
    end
    return wraps;
  endfunction

  function automatic int min_hops(input int from, input int to, input int size);
    int up = walk_plus(from, to, size);
    int down = walk_minus(from, to, size);
    return (up < down) ? up : down;
  endfunction

  function automatic wn_route_t ref_route(input int cx, input int cy, input int dx, input int dy,
                                          input int size_x, input int size_y);
    wn_route_t r;
    int        east = walk_plus(cx, dx, size_x);
    int        west = walk_minus(cx, dx, size_x);
    int        north = walk_plus(cy, dy, size_y);
    int        south = walk_minus(cy, dy, size_y);
    r.mc_vc             = '0;
    r.cand              = '0;
    r.cand[WnPortLocal] = (cx == dx) && (cy == dy);
    r.cand[WnPortEast]  = (east > 0) && (east <= west);
    r.cand[WnPortWest]  = (west > 0) && (west <= east);
    r.cand[WnPortNorth] = (north > 0) && (north <= south);
    r.cand[WnPortSouth] = (south > 0) && (south <= north);
    if (cy != dy) begin
      r.esc_port = (north <= south) ? WnPortNorth : WnPortSouth;
      r.esc_vc   = walk_wraps(cy, dy, size_y, north <= south);
    end else if (cx != dx) begin
      r.esc_port = (east <= west) ? WnPortEast : WnPortWest;
      r.esc_vc   = walk_wraps(cx, dx, size_x, east <= west);
    end else begin
      r.esc_port = WnPortLocal;
      r.esc_vc   = 1'b0;
    end
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Harvested dimensions
  // --------------------------------------------------------------------------

  // Steps from one index to another in one direction, or -1 when the way
  // passes a disabled index
  function automatic int cut_walk(input int from, input int to, input int size,
                                  input logic [WnMaxDim-1:0] off, input bit plus);
    int pos = from;
    int steps = 0;
    while (pos != to) begin
      pos = plus ? step_plus(pos, size) : step_minus(pos, size);
      steps++;
      if (off[pos]) return -1;
    end
    return steps;
  endfunction

  // Hops between two enabled indices, along the only way left in a line
  function automatic int cut_hops(input int from, input int to, input int size,
                                  input logic [WnMaxDim-1:0] off);
    int up = cut_walk(from, to, size, off, 1'b1);
    int down = cut_walk(from, to, size, off, 1'b0);
    if (off == '0) return min_hops(from, to, size);
    return (up >= 0) ? up : down;
  endfunction

  // A dimension with a disabled index goes the one way that passes none. A
  // ring dimension keeps the route of ref_route.
  function automatic wn_route_t ref_route_cut(
      input int cx, input int cy, input int dx, input int dy, input int size_x, input int size_y,
      input logic [WnMaxDim-1:0] off_x, input logic [WnMaxDim-1:0] off_y);
    wn_route_t r;
    r = ref_route(cx, cy, dx, dy, size_x, size_y);
    if (off_x != '0) begin
      r.cand[WnPortEast] = (cx != dx) && (cut_walk(cx, dx, size_x, off_x, 1'b1) > 0);
      r.cand[WnPortWest] = (cx != dx) && (cut_walk(cx, dx, size_x, off_x, 1'b0) > 0);
    end
    if (off_y != '0) begin
      r.cand[WnPortNorth] = (cy != dy) && (cut_walk(cy, dy, size_y, off_y, 1'b1) > 0);
      r.cand[WnPortSouth] = (cy != dy) && (cut_walk(cy, dy, size_y, off_y, 1'b0) > 0);
    end
    if (cy != dy) begin
      r.esc_port = r.cand[WnPortNorth] ? WnPortNorth : WnPortSouth;
      r.esc_vc   = walk_wraps(cy, dy, size_y, r.cand[WnPortNorth]);
    end else if (cx != dx) begin
      r.esc_port = r.cand[WnPortEast] ? WnPortEast : WnPortWest;
      r.esc_vc   = walk_wraps(cx, dx, size_x, r.cand[WnPortEast]);
    end
    return r;
  endfunction

endpackage
