// ============================================================================
// tb_mctree.sv : multicast copies walked through a virtual network
// ============================================================================

`include "wn_typedef.svh"

module tb_mctree;
  import wn_pkg::*;
  import tb_mctree_ref_pkg::*;

  // The flit width changes no branch of these modules, so the build with
  // coverage counters takes six shapes at one width to cut its compile. They
  // reach every point of the modules that all 13 shapes reach.
`ifdef TB_MCTREE_NARROW
  localparam int NumCfgs = 6;
  localparam int unsigned SizeX[NumCfgs] = '{1, 1, 7, 2, 3, 16};
  localparam int unsigned SizeY[NumCfgs] = '{1, 7, 1, 2, 5, 16};
  localparam int unsigned Width[NumCfgs] = '{6{128}};
`else
  localparam int NumCfgs = 31;
  localparam int unsigned SizeX[NumCfgs] = '{
      1,
      1,
      7,
      2,
      3,
      3,
      5,
      8,
      16,
      1,
      1,
      7,
      2,
      3,
      3,
      5,
      8,
      16,
      1,
      1,
      7,
      2,
      3,
      3,
      5,
      8,
      16,
      16,
      16,
      4,
      2
  };
  localparam int unsigned SizeY[NumCfgs] = '{
      1,
      7,
      1,
      2,
      5,
      3,
      3,
      8,
      16,
      1,
      7,
      1,
      2,
      5,
      3,
      3,
      8,
      16,
      1,
      7,
      1,
      2,
      5,
      3,
      3,
      8,
      16,
      1,
      3,
      16,
      15
  };
  localparam int unsigned Width[NumCfgs] = '{
      128,
      128,
      128,
      128,
      128,
      128,
      128,
      128,
      128,
      256,
      256,
      256,
      256,
      256,
      256,
      256,
      256,
      256,
      512,
      512,
      512,
      512,
      512,
      512,
      512,
      512,
      512,
      128,
      128,
      128,
      128
  };
`endif
  localparam int unsigned Seed = 32'd7919;
  localparam int WatchdogCycles = 90_000;
  localparam int RandomSets = 150;
  localparam int LineSources = 12;
  localparam int LineSets = 40;

  int passed = 0;
  int failed = 0;
  int finished = 0;

  function automatic wn_cfg_t make_cfg(input int index);
    wn_cfg_t cfg;
    cfg            = WnCfgDefault;
    cfg.num_x      = SizeX[index];
    cfg.num_y      = SizeY[index];
    cfg.flit_width = Width[index];
    return cfg;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL: %s", what);
    end
  endtask

  // --------------------------------------------------------------------------
  // One split and one crossbar per configuration
  // --------------------------------------------------------------------------

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam int FlitWidth = Width[c];
    localparam int Tiles = SizeX[c] * SizeY[c];
    localparam int MapSpace = (mc_bits(Cfg) < WnMcMapBits) ? mc_bits(Cfg) : WnMcMapBits;

    `WN_TYPEDEF_FLIT(flit_t, FlitWidth)

    geom_t                                           geom;
    string                                           name;

    logic                                            clk = 1'b0;
    logic                                            rst_n;
    logic                                            start;
    logic        [   WnMaxTiles-1:0]                 set;
    logic        [  WnCoordBits-1:0]                 src_x;
    logic        [  WnCoordBits-1:0]                 src_y;
    wn_harvest_t                                     harvest;
    logic                                            busy;
    logic                                            copy_valid;
    logic                                            copy_ready;
    wn_mc_t                                          copy_mc;
    logic        [  WnMcMapBits-1:0]                 copy_map;
    logic        [WnRespCntBits-1:0]                 copy_count;
    logic        [  WnCoordBits-1:0]                 copy_dst_x;
    logic        [  WnCoordBits-1:0]                 copy_dst_y;
    wn_route_t                                       copy_route;
    logic                                            copy_last;
    logic        [WnRespCntBits-1:0]                 total;

    flit_t       [   WnNumPorts-1:0]                 in_flit;
    logic        [   WnNumPorts-1:0][WnNumPorts-1:0] sel;
    logic        [   WnNumPorts-1:0][  WnVcBits-1:0] out_vc;
    logic        [  WnCoordBits-1:0]                 my_x;
    logic        [  WnCoordBits-1:0]                 my_y;
    flit_t       [   WnNumPorts-1:0]                 out_flit;

    always #5 clk = !clk;

    wn_mc_split #(
        .Cfg(Cfg)
    ) u_split (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .start_i     (start),
        .set_i       (set),
        .src_x_i     (src_x),
        .src_y_i     (src_y),
        .harvest_i   (harvest),
        .busy_o      (busy),
        .copy_valid_o(copy_valid),
        .copy_ready_i(copy_ready),
        .copy_mc_o   (copy_mc),
        .copy_map_o  (copy_map),
        .copy_count_o(copy_count),
        .copy_dst_x_o(copy_dst_x),
        .copy_dst_y_o(copy_dst_y),
        .copy_route_o(copy_route),
        .copy_last_o (copy_last),
        .total_o     (total)
    );

    wn_xbar #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_xbar (
        .in_flit_i (in_flit),
        .sel_i     (sel),
        .out_vc_i  (out_vc),
        .my_x_i    (my_x),
        .my_y_i    (my_y),
        .harvest_i (harvest),
        .out_flit_o(out_flit)
    );

    // ------------------------------------------------------------------------
    // Copies from the split
    // ------------------------------------------------------------------------

    typedef struct {
      wn_mc_t                 mc;
      logic [WnMcMapBits-1:0] map;
      int                     count;
      int                     dst_x;
      int                     dst_y;
      wn_route_t              route;
      bit                     last;
    } got_copy_t;

    task automatic split_set(input tile_set_t tiles, input int xs, input int ys,
                             input int ready_pct, output got_copy_t copies[$],
                             output int total_seen);
      bit any = 0;
      bit done = 0;
      int cycles = 0;
      copies     = {};
      total_seen = -1;
      @(negedge clk);
      while (busy) @(negedge clk);
      for (int t = 0; t < WnMaxTiles; t++) begin
        set[t] = (t < Tiles) ? tiles[t] : 1'b0;
        any |= set[t];
      end
      src_x = WnCoordBits'(xs);
      src_y = WnCoordBits'(ys);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      set   = '0;
      check(busy == any, $sformatf(
            "%s: busy %0b after start, set %s", name, busy, any ? "not empty" : "empty"));
      while (!done && cycles < 4 * WnMaxDim + 400) begin
        copy_ready = ($urandom_range(99) < ready_pct);
        #1;
        if (copy_valid && !busy) check(0, $sformatf("%s: copy offered while not busy", name));
        if (copy_valid && copy_ready) begin
          got_copy_t got;
          got.mc    = copy_mc;
          got.map   = copy_map;
          got.count = int'(copy_count);
          got.dst_x = int'(copy_dst_x);
          got.dst_y = int'(copy_dst_y);
          got.route = copy_route;
          got.last  = copy_last;
          copies.push_back(got);
          if (total_seen < 0) total_seen = int'(total);
          if (copy_last) done = 1;
        end
        if (!copy_valid && !busy) done = 1;
        @(negedge clk);
        cycles++;
      end
      copy_ready = 1'b0;
      check(done, $sformatf("%s: split still busy after %0d cycles", name, cycles));
      check(!busy && !copy_valid, $sformatf(
            "%s: busy %0b valid %0b after the last copy", name, busy, copy_valid));
    endtask

    // ------------------------------------------------------------------------
    // Virtual network walk
    // ------------------------------------------------------------------------

    typedef struct {
      int    x;
      int    y;
      int    came;
      flit_t flit;
      int    last_vc[WnNumPorts];
    } hop_t;

    function automatic mc_hdr_t hdr_fields(input flit_t flit);
      mc_hdr_t                             h;
      wn_hdr_t                             hdr;
      logic    [FlitWidth+FlitWidth/8-1:0] bits;
      bits  = {flit.be, flit.data};
      hdr   = wn_hdr_t'(bits[WnHdrBits-1:0]);
      h.mc  = hdr.mc;
      h.map = '0;
      for (int b = 0; b < MapSpace; b++) h.map[b] = bits[WnHdrBits+b];
      h.dst_x = int'(hdr.dst_x);
      h.dst_y = int'(hdr.dst_y);
      return h;
    endfunction

    function automatic flit_t copy_flit(input got_copy_t copy, input int xs, input int ys);
      flit_t                               flit;
      wn_hdr_t                             hdr;
      logic    [FlitWidth+FlitWidth/8-1:0] bits;
      hdr            = '0;
      hdr.ptype      = WnPktMcastWrite;
      hdr.dst_x      = WnCoordBits'(copy.dst_x);
      hdr.dst_y      = WnCoordBits'(copy.dst_y);
      hdr.src_x      = WnCoordBits'(xs);
      hdr.src_y      = WnCoordBits'(ys);
      hdr.len        = 5'(max_pkt(Cfg));
      hdr.resp_count = WnRespCntBits'(copy.count);
      hdr.mc         = copy.mc;
      hdr.route      = copy.route;
      bits           = '0;
      for (int b = 0; b < MapSpace; b++) bits[WnHdrBits+b] = copy.map[b];
      bits[WnHdrBits-1:0]  = hdr;
      flit.valid           = 1'b1;
      flit.head            = 1'b1;
      flit.tail            = 1'b0;
      flit.vc              = '0;
      {flit.be, flit.data} = bits;
      return flit;
    endfunction

    function automatic bit dateline(input int x, input int y, input int port);
      case (port)
        WnPortEast:  return x == int'(SizeX[c]) - 1;
        WnPortWest:  return x == 0;
        WnPortNorth: return y == int'(SizeY[c]) - 1;
        WnPortSouth: return y == 0;
        default:     return 0;
      endcase
    endfunction

    // Outputs a header may take after arriving from a direction
    function automatic bit turn_ok(input int came, input int port, input bit north);
      if (port == WnPortLocal) return 1;
      case (came)
        WnPortLocal: return port != (north ? WnPortSouth : WnPortNorth);
        WnPortNorth, WnPortSouth: return port == came || port == WnPortEast || port == WnPortWest;
        default: return port == came;
      endcase
    endfunction

    task automatic walk_copy(input got_copy_t copy, input int xs, input int ys,
                             inout int reached[WnMaxTiles], inout int links[string],
                             output int ejected);
      hop_t queue                                   [$];
      hop_t first;
      int   hops = 0;
      bit   north = (copy.mc.kind == WnMcTrunkPlus);
      ejected    = 0;
      first.x    = xs;
      first.y    = ys;
      first.came = WnPortLocal;
      first.flit = copy_flit(copy, xs, ys);
      foreach (first.last_vc[p]) first.last_vc[p] = -1;
      queue.push_back(first);
      while (queue.size() != 0) begin
        hop_t      here = queue.pop_front();
        mc_hdr_t   h = hdr_fields(here.flit);
        wn_hdr_t   hdr = wn_hdr_t'(here.flit.data[WnHdrBits-1:0]);
        wn_route_t want = hop_route(geom, here.x, here.y, h);
        check(hdr.route === want, $sformatf(
              "%s: route at (%0d,%0d) cand %b vc %b, expected cand %b vc %b",
              name,
              here.x,
              here.y,
              hdr.route.cand,
              hdr.route.mc_vc,
              want.cand,
              want.mc_vc
              ));
        if (hdr.route.cand == '0)
          check(0, $sformatf("%s: dead end at (%0d,%0d)", name, here.x, here.y));
        hops++;
        if (hops > 8 * Tiles) begin
          check(0, $sformatf("%s: copy from (%0d,%0d) does not end", name, xs, ys));
          break;
        end

        // Drive the crossbar of this router from input 0 to every output
        my_x       = WnCoordBits'(here.x);
        my_y       = WnCoordBits'(here.y);
        in_flit    = '0;
        in_flit[0] = here.flit;
        for (int o = 0; o < WnNumPorts; o++) begin
          sel[o]    = WnNumPorts'(1);
          out_vc[o] = '0;
        end
        #1;

        for (int o = 0; o < WnNumPorts; o++) begin
          hop_t    next;
          mc_hdr_t got;
          mc_hdr_t expect_hdr;
          int      vc;
          string   link;
          if (!hdr.route.cand[o]) continue;
          check(turn_ok(here.came, o, north), $sformatf(
                "%s: copy turns from %0d to %0d at (%0d,%0d)", name, here.came, o, here.x, here.y));
          if (o == WnPortLocal) begin
            reached[here.y*SizeX[c]+here.x]++;
            ejected++;
            check(out_flit[o] === here.flit, $sformatf(
                  "%s: local output changed the header at (%0d,%0d)", name, here.x, here.y));
            continue;
          end

          // Link, dateline VC and the rewritten header
          vc          = hdr.route.mc_vc[o];
          link        = link_name(here.x, here.y, o);
          links[link] = links.exists(link) ? links[link] + 1 : 1;
          if (dateline(here.x, here.y, o))
            check(vc == 1, $sformatf("%s: dateline link %s on VC0", name, link));
          if (here.last_vc[o] == 0) check(vc == 0, $sformatf("%s: VC0 to VC1 on %s", name, link));
          got        = hdr_fields(out_flit[o]);
          expect_hdr = hop_header(geom, here.x, here.y, o, h);
          check(
              got.mc === expect_hdr.mc && got.map === expect_hdr.map &&
                got.dst_x == expect_hdr.dst_x && got.dst_y == expect_hdr.dst_y,
              $sformatf(
              "%s: header on %s mc %h map %h dst %0d,%0d, expected %h %h %0d,%0d",
              name,
              link,
              got.mc,
              got.map,
              got.dst_x,
              got.dst_y,
              expect_hdr.mc,
              expect_hdr.map,
              expect_hdr.dst_x,
              expect_hdr.dst_y
              ));

          next            = here;
          next.came       = o;
          next.flit       = out_flit[o];
          next.flit.vc    = '0;
          next.last_vc[o] = vc;
          case (o)
            WnPortEast:  next.x = wrap(here.x + 1, SizeX[c]);
            WnPortWest:  next.x = wrap(here.x - 1, SizeX[c]);
            WnPortNorth: next.y = wrap(here.y + 1, SizeY[c]);
            default:     next.y = wrap(here.y - 1, SizeY[c]);
          endcase
          check(tile_on(geom, next.x, next.y), $sformatf(
                "%s: copy sent on %s to disabled tile (%0d,%0d)", name, link, next.x, next.y));
          queue.push_back(next);
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // One set against the reference
    // ------------------------------------------------------------------------

    task automatic run_set(input tile_set_t tiles, input int xs, input int ys, input int ready_pct,
                           output int links_total);
      got_copy_t copies        [         $];
      copy_t     want          [         $];
      int        total_seen;
      int        reached       [WnMaxTiles];
      int        links         [string];
      int        want_links    [string];
      int        count_sum = 0;
      int        set_size = 0;
      string     where;
      string     l;

      where = $sformatf("%s source (%0d,%0d)", name, xs, ys);
      split_set(tiles, xs, ys, ready_pct, copies, total_seen);
      make_copies(geom, tiles, xs, ys, want);
      for (int t = 0; t < Tiles; t++) set_size += tiles[t];

      check(copies.size() == want.size(), $sformatf(
            "%s: %0d copies, expected %0d", where, copies.size(), want.size()));
      for (int i = 0; i < copies.size(); i++) begin
        if (i < want.size()) begin
          check(
              copies[i].mc.kind == (want[i].north ? WnMcTrunkPlus : WnMcTrunkMinus) &&
                int'(copies[i].mc.band) == want[i].band && int'(copies[i].mc.rows) == want[i].rows &&
                copies[i].map === want[i].map && copies[i].count == want[i].count &&
                copies[i].dst_x == want[i].dst_x && copies[i].dst_y == want[i].dst_y &&
                copies[i].last == (i == want.size() - 1),
              $sformatf(
              "%s copy %0d: kind %0d band %0d rows %0d count %0d dst %0d,%0d last %0b map %h, expected %0d %0d %0d %0d %0d,%0d %0b %h",
              where,
              i,
              copies[i].mc.kind,
              copies[i].mc.band,
              copies[i].mc.rows,
              copies[i].count,
              copies[i].dst_x,
              copies[i].dst_y,
              copies[i].last,
              copies[i].map,
              want[i].north ? 0 : 1,
              want[i].band,
              want[i].rows,
              want[i].count,
              want[i].dst_x,
              want[i].dst_y,
              i == want.size() - 1,
              want[i].map
              ));
          copy_links(geom, tiles, xs, ys, want[i], want_links);
        end
        count_sum += copies[i].count;
      end
      if (set_size != 0) begin
        check(total_seen == set_size, $sformatf(
              "%s: total %0d, expected %0d", where, total_seen, set_size));
      end
      check(count_sum == set_size, $sformatf(
            "%s: copy counts sum to %0d, set holds %0d", where, count_sum, set_size));

      foreach (reached[t]) reached[t] = 0;
      for (int i = 0; i < copies.size(); i++) begin
        int ejected;
        walk_copy(copies[i], xs, ys, reached, links, ejected);
        check(ejected == copies[i].count, $sformatf(
              "%s copy %0d: %0d ejections, count %0d", where, i, ejected, copies[i].count));
      end
      for (int t = 0; t < Tiles; t++) begin
        check(reached[t] == int'(tiles[t]), $sformatf(
              "%s: tile (%0d,%0d) reached %0d times, in set %0b",
              where,
              t % SizeX[c],
              t / SizeX[c],
              reached[t],
              tiles[t]
              ));
      end

      // Walk the keys with first and next, because Verilator refuses foreach
      // over these arrays in a build with line coverage
      links_total = 0;
      check(links.size() == want_links.size(), $sformatf(
            "%s: %0d links used, tree has %0d", where, links.size(), want_links.size()));
      if (links.first(l)) begin
        do begin
          links_total += links[l];
          check(want_links.exists(l) && want_links[l] == links[l], $sformatf(
                "%s: link %s crossed %0d times, tree %0d",
                where,
                l,
                links[l],
                want_links.exists(
                    l
                ) ? want_links[l] : 0
                ));
        end while (links.next(
            l
        ));
      end
    endtask

    // ------------------------------------------------------------------------
    // Sets
    // ------------------------------------------------------------------------

    function automatic tile_set_t random_set(input int kind);
      tile_set_t tiles;
      int        density = $urandom_range(1, 99);
      int        x0 = $urandom_range(SizeX[c] - 1);
      int        x1 = $urandom_range(SizeX[c] - 1);
      int        y0 = $urandom_range(SizeY[c] - 1);
      int        y1 = $urandom_range(SizeY[c] - 1);
      foreach (tiles[t]) tiles[t] = 0;
      for (int t = 0; t < Tiles; t++) begin
        int x = t % SizeX[c];
        int y = t / SizeX[c];
        case (kind)
          0: tiles[t] = ($urandom_range(99) < density);
          1:
          tiles[t] = (wrap(x - x0, SizeX[c]) <= wrap(x1 - x0, SizeX[c])) &&
              (wrap(y - y0, SizeY[c]) <= wrap(y1 - y0, SizeY[c]));
          2: tiles[t] = (y == y0);
          3: tiles[t] = (x == x0);
          default: tiles[t] = (t == y0 * SizeX[c] + x0);
        endcase
        tiles[t] &= tile_on(geom, x, y);
      end
      return tiles;
    endfunction

    // Broadcast to every enabled tile from every enabled source, or from a
    // few of them, then random sets from random enabled sources
    task automatic run_map(input int sources, input int sets);
      tile_set_t all;
      int        enabled = 0;
      int        links_total;
      foreach (all[t]) all[t] = (t < Tiles) && tile_on(geom, t % SizeX[c], t / SizeX[c]);
      foreach (all[t]) enabled += all[t];
      for (int n = 0; n < Tiles; n++) begin
        int    s = (sources >= Tiles) ? n : $urandom_range(Tiles - 1);
        copy_t want                                                   [$];
        bit    one_each = 1;
        if (n >= sources || !all[s]) continue;
        make_copies(geom, all, s % SizeX[c], s / SizeX[c], want);
        foreach (want[i]) if (i > 0 && want[i].north == want[i-1].north) one_each = 0;
        run_set(all, s % SizeX[c], s / SizeX[c], 100, links_total);
        if (one_each)
          check(links_total == enabled - 1, $sformatf(
                "%s: broadcast from (%0d,%0d) crosses %0d links, %0d tiles enabled",
                name,
                s % SizeX[c],
                s / SizeX[c],
                links_total,
                enabled
                ));
      end

      for (int n = 0; n < sets; n++) begin
        automatic int xs;
        automatic int ys;
        do begin
          xs = $urandom_range(SizeX[c] - 1);
          ys = $urandom_range(SizeY[c] - 1);
        end while (!tile_on(
            geom, xs, ys
        ));
        run_set(random_set($urandom_range(4)), xs, ys, $urandom_range(20, 100), links_total);
      end
    endtask

    function automatic bit [WnMaxDim-1:0] run_of(input int first, input int length, input int size);
      bit [WnMaxDim-1:0] cut = '0;
      for (int i = 0; i < length; i++) cut[wrap(first+i, size)] = 1'b1;
      return cut;
    endfunction

    task automatic set_map(input bit [WnMaxDim-1:0] off_x, input bit [WnMaxDim-1:0] off_y);
      geom.off_x = off_x;
      geom.off_y = off_y;
      harvest    = harvest_map(Cfg, off_x, off_y);
      name       = $sformatf("%0dx%0d/%0d off %h/%h", SizeX[c], SizeY[c], FlitWidth, off_x, off_y);
    endtask

    initial begin
      tile_set_t none;
      int        links_total;
      int        size_x;
      int        size_y;
      size_x      = SizeX[c];
      size_y      = SizeY[c];
      geom.size_x = size_x;
      geom.size_y = size_y;
      geom.fit    = mc_rows_fit(Cfg);
      rst_n       = 1'b0;
      start       = 1'b0;
      set         = '0;
      src_x       = '0;
      src_y       = '0;
      copy_ready  = 1'b0;
      sel         = '0;
      in_flit     = '0;
      out_vc      = '0;
      my_x        = '0;
      my_y        = '0;
      set_map('0, '0);
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      // Ring, as in release 1.0
      run_map(Tiles, RandomSets);

      // Lines: a column at the edge, rows across the wraparound, two columns
      // left, one row left, and runs in the middle of both
      if (size_x >= 2) begin
        set_map(run_of(0, 1, size_x), '0);
        run_map(LineSources, LineSets);
      end
      if (size_y >= 2) begin
        set_map('0, run_of(size_y - 1, (size_y >= 3) ? 2 : 1, size_y));
        run_map(LineSources, LineSets);
      end
      if (size_x >= 3 && size_y >= 2) begin
        set_map(run_of(1, size_x - 2, size_x), run_of(size_y / 2 + 1, size_y - 1, size_y));
        run_map(LineSources, LineSets);
      end
      if (size_x >= 5 && size_y >= 5) begin
        set_map(run_of(size_x / 3, size_x / 3, size_x), run_of(size_y / 2, size_y / 3, size_y));
        run_map(LineSources, LineSets);
      end

      // An empty set sends nothing
      set_map('0, '0);
      foreach (none[t]) none[t] = 0;
      run_set(none, 0, 0, 100, links_total);
      finished++;
    end
  end

  // --------------------------------------------------------------------------
  // Summary
  // --------------------------------------------------------------------------

  initial begin
    void'($urandom(Seed));
    wait (finished == NumCfgs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Cycle watchdog at about four times the length of the whole run (22,300
  // cycles), so that a fault that keeps a copy walking fails in good time
  initial begin
    repeat (WatchdogCycles) @(posedge g_cfg[0].clk);
    $display("FAIL: watchdog after %0d cycles with %0d of %0d configurations done", WatchdogCycles,
             finished, NumCfgs);
    $fatal(1);
  end

endmodule
