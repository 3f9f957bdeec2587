// ============================================================================
// tb_route.sv : exhaustive route test over torus sizes and harvest maps
// ============================================================================

module tb_route;
  import wn_pkg::*;
  import tb_route_ref_pkg::*;

  localparam int NumSizes = 9;
  localparam int unsigned Sizes[NumSizes] = '{1, 2, 3, 4, 5, 7, 8, 15, 16};
  localparam int MaxWalk = 2 * WnMaxDim;

  int passed = 0;
  int failed = 0;
  int finished = 0;

  function automatic wn_cfg_t make_cfg(input int unsigned size_x, input int unsigned size_y);
    wn_cfg_t cfg;
    cfg       = WnCfgDefault;
    cfg.num_x = size_x;
    cfg.num_y = size_y;
    return cfg;
  endfunction

  typedef logic [WnMaxDim-1:0] cut_t;

  function automatic cut_t run_of(input int first, input int length, input int size);
    cut_t cut = '0;
    for (int i = 0; i < length; i++) cut[(first+i)%size] = 1'b1;
    return cut;
  endfunction

  // Disabled runs of one dimension: at either edge, across the wraparound,
  // in the middle, and runs that leave one or two indices enabled
  function automatic void dim_cuts(input int size, output cut_t cuts[$]);
    cut_t wanted[$];
    cuts = {};
    if (size < 2) return;
    wanted.push_back(run_of(0, 1, size));
    wanted.push_back(run_of(size - 1, 1, size));
    wanted.push_back(run_of(1, size - 1, size));
    wanted.push_back(run_of(size / 2 + 1, size - 1, size));
    if (size >= 3) begin
      wanted.push_back(run_of(size - 1, 2, size));
      wanted.push_back(run_of(1, size - 2, size));
      wanted.push_back(run_of(size / 2 + 2, size - 2, size));
    end
    if (size >= 5) wanted.push_back(run_of(size / 3, size / 3, size));
    foreach (wanted[i]) begin
      bit known = 0;
      foreach (cuts[j]) if (cuts[j] == wanted[i]) known = 1;
      if (!known) cuts.push_back(wanted[i]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // One design instance per size pair
  // --------------------------------------------------------------------------

  for (genvar ix = 0; ix < NumSizes; ix++) begin : g_x
    for (genvar iy = 0; iy < NumSizes; iy++) begin : g_y
      localparam int SizeX = Sizes[ix];
      localparam int SizeY = Sizes[iy];
      localparam int Tiles = SizeX * SizeY;

      logic        [WnCoordBits-1:0] cur_x;
      logic        [WnCoordBits-1:0] cur_y;
      logic        [WnCoordBits-1:0] dst_x;
      logic        [WnCoordBits-1:0] dst_y;
      wn_harvest_t                   harvest;
      wn_route_t                     route;
      wn_route_t                     seen    [Tiles*Tiles];
      cut_t                          off_x;
      cut_t                          off_y;

      wn_route #(
          .Cfg(make_cfg(SizeX, SizeY))
      ) u_dut (
          .cur_x_i  (cur_x),
          .cur_y_i  (cur_y),
          .dst_x_i  (dst_x),
          .dst_y_i  (dst_y),
          .harvest_i(harvest),
          .route_o  (route)
      );

      function automatic bit tile_on(input int tile);
        return !off_x[tile%SizeX] && !off_y[tile/SizeX];
      endfunction

      // Every pair of enabled tiles against the reference, which on a ring
      // is the route of release 1.0
      task automatic check_pairs();
        for (int src = 0; src < Tiles; src++) begin
          for (int dst = 0; dst < Tiles; dst++) begin
            wn_route_t expected;
            if (!tile_on(src) || !tile_on(dst)) continue;
            cur_x = WnCoordBits'(src % SizeX);
            cur_y = WnCoordBits'(src / SizeX);
            dst_x = WnCoordBits'(dst % SizeX);
            dst_y = WnCoordBits'(dst / SizeX);
            #1;
            seen[src*Tiles+dst] = route;
            if (off_x == '0 && off_y == '0)
              expected = ref_route(
                  src % SizeX, src / SizeX, dst % SizeX, dst / SizeX, SizeX, SizeY
              );
            else
              expected = ref_route_cut(
                  src % SizeX, src / SizeX, dst % SizeX, dst / SizeX, SizeX, SizeY, off_x, off_y
              );
            if (route === expected) begin
              passed++;
            end else begin
              failed++;
              if (failed <= 20)
                $display(
                    "FAIL %0dx%0d off %h/%h cur (%0d,%0d) dst (%0d,%0d): expected %b/%0d/%0d seen %b/%0d/%0d",
                    SizeX,
                    SizeY,
                    off_x,
                    off_y,
                    cur_x,
                    cur_y,
                    dst_x,
                    dst_y,
                    expected.cand,
                    expected.esc_port,
                    expected.esc_vc,
                    route.cand,
                    route.esc_port,
                    route.esc_vc
                );
            end
          end
        end
      endtask

      // Escape path from every enabled source, hop by hop through the
      // recorded routes
      task automatic check_walks();
        for (int src = 0; src < Tiles; src++) begin
          for (int dst = 0; dst < Tiles; dst++) begin
            if (!tile_on(src) || !tile_on(dst)) continue;
            begin
              int       x = src % SizeX;
              int       y = src / SizeX;
              int       tx = dst % SizeX;
              int       ty = dst / SizeX;
              int       hops = 0;
              bit       ok = 1;
              bit       x_started = 0;
              int       crossings        [      2] = '{0, 0};
              int       cross_hop        [      2] = '{-1, -1};
              bit       dir_set          [      2] = '{0, 0};
              wn_port_e dir              [      2];
              int       hop_dim          [MaxWalk];
              bit       hop_vc           [MaxWalk];
              string    why = "";
              while (ok) begin
                wn_route_t r = seen[(y*SizeX+x)*Tiles+dst];
                int        dim;
                if (r.esc_port == WnPortLocal) break;
                if (hops == MaxWalk) begin
                  ok  = 0;
                  why = "no arrival";
                  break;
                end
                dim = (r.esc_port == WnPortEast || r.esc_port == WnPortWest) ? 0 : 1;
                if (dim == 0) x_started = 1;
                else if (x_started) begin
                  ok  = 0;
                  why = "Y hop after X hop";
                end
                if (dir_set[dim] && dir[dim] != r.esc_port) begin
                  ok  = 0;
                  why = "direction reversed";
                end
                dir_set[dim]  = 1;
                dir[dim]      = r.esc_port;
                hop_dim[hops] = dim;
                hop_vc[hops]  = r.esc_vc;
                case (r.esc_port)
                  WnPortEast: begin
                    if (x == SizeX - 1) crossings[0]++;
                    x = step_plus(x, SizeX);
                  end
                  WnPortWest: begin
                    if (x == 0) crossings[0]++;
                    x = step_minus(x, SizeX);
                  end
                  WnPortNorth: begin
                    if (y == SizeY - 1) crossings[1]++;
                    y = step_plus(y, SizeY);
                  end
                  default: begin
                    if (y == 0) crossings[1]++;
                    y = step_minus(y, SizeY);
                  end
                endcase
                if (crossings[dim] == 1 && cross_hop[dim] < 0) cross_hop[dim] = hops;
                hops++;
                if (!tile_on(y * SizeX + x)) begin
                  ok  = 0;
                  why = "disabled tile entered";
                end
              end
              for (int d = 0; d < 2; d++) begin
                if (crossings[d] > 1) begin
                  ok  = 0;
                  why = "dateline crossed twice";
                end
              end
              // VC1 on every hop up to and including the crossing, VC0 after it
              for (int h = 0; h < hops && ok; h++) begin
                bit want_vc1 = (cross_hop[hop_dim[h]] >= 0) && (h <= cross_hop[hop_dim[h]]);
                if (hop_vc[h] != want_vc1) begin
                  ok  = 0;
                  why = $sformatf("hop %0d on VC%0d", h, hop_vc[h]);
                end
              end
              if (ok && (x != tx || y != ty)) begin
                ok  = 0;
                why = "stopped short";
              end
              if (ok && hops != cut_hops(
                      src % SizeX, tx, SizeX, off_x
                  ) + cut_hops(
                      src / SizeX, ty, SizeY, off_y
                  )) begin
                ok  = 0;
                why = "not minimal";
              end
              if (ok) begin
                passed++;
              end else begin
                failed++;
                if (failed <= 20)
                  $display(
                      "FAIL %0dx%0d off %h/%h walk (%0d,%0d) to (%0d,%0d): %s",
                      SizeX,
                      SizeY,
                      off_x,
                      off_y,
                      src % SizeX,
                      src / SizeX,
                      tx,
                      ty,
                      why
                  );
              end
            end
          end
        end
      endtask

      // The ring first, then each cut of one dimension, then cuts of both
      task automatic check_map(input cut_t cut_x, input cut_t cut_y);
        off_x   = cut_x;
        off_y   = cut_y;
        harvest = harvest_map(make_cfg(SizeX, SizeY), cut_x, cut_y);
        check_pairs();
        check_walks();
      endtask

      initial begin
        cut_t cuts_x[$];
        cut_t cuts_y[$];
        dim_cuts(SizeX, cuts_x);
        dim_cuts(SizeY, cuts_y);
        check_map('0, '0);
        foreach (cuts_x[i]) check_map(cuts_x[i], '0);
        foreach (cuts_y[i]) check_map('0, cuts_y[i]);
        if (cuts_y.size() != 0) begin
          foreach (cuts_x[i]) check_map(cuts_x[i], cuts_y[(i+1)%cuts_y.size()]);
        end
        finished++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Summary
  // --------------------------------------------------------------------------

  initial begin
    wait (finished == NumSizes * NumSizes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
