// ============================================================================
// tb_route.sv : exhaustive route test over mixed torus sizes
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

  // --------------------------------------------------------------------------
  // One design instance per size pair
  // --------------------------------------------------------------------------

  for (genvar ix = 0; ix < NumSizes; ix++) begin : g_x
    for (genvar iy = 0; iy < NumSizes; iy++) begin : g_y
      localparam int SizeX = Sizes[ix];
      localparam int SizeY = Sizes[iy];
      localparam int Tiles = SizeX * SizeY;

      logic      [WnCoordBits-1:0] cur_x;
      logic      [WnCoordBits-1:0] cur_y;
      logic      [WnCoordBits-1:0] dst_x;
      logic      [WnCoordBits-1:0] dst_y;
      wn_route_t                   route;
      wn_route_t                   seen  [Tiles*Tiles];

      wn_route #(
          .Cfg(make_cfg(SizeX, SizeY))
      ) u_dut (
          .cur_x_i(cur_x),
          .cur_y_i(cur_y),
          .dst_x_i(dst_x),
          .dst_y_i(dst_y),
          .route_o(route)
      );

      // Every pair against the reference
      task automatic check_pairs();
        for (int src = 0; src < Tiles; src++) begin
          for (int dst = 0; dst < Tiles; dst++) begin
            wn_route_t expected;
            cur_x = WnCoordBits'(src % SizeX);
            cur_y = WnCoordBits'(src / SizeX);
            dst_x = WnCoordBits'(dst % SizeX);
            dst_y = WnCoordBits'(dst / SizeX);
            #1;
            seen[src*Tiles+dst] = route;
            expected = ref_route(src % SizeX, src / SizeX, dst % SizeX, dst / SizeX, SizeX, SizeY);
            if (route === expected) begin
              passed++;
            end else begin
              failed++;
              if (failed <= 20)
                $display(
                    "FAIL %0dx%0d cur (%0d,%0d) dst (%0d,%0d): expected %b/%0d/%0d seen %b/%0d/%0d",
                    SizeX,
                    SizeY,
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

      // Escape path from every source, hop by hop through the recorded routes
      task automatic check_walks();
        for (int src = 0; src < Tiles; src++) begin
          for (int dst = 0; dst < Tiles; dst++) begin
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
            if (ok && hops != min_hops(
                    src % SizeX, tx, SizeX
                ) + min_hops(
                    src / SizeX, ty, SizeY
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
                    "FAIL %0dx%0d walk (%0d,%0d) to (%0d,%0d): %s",
                    SizeX,
                    SizeY,
                    src % SizeX,
                    src / SizeX,
                    tx,
                    ty,
                    why
                );
            end
          end
        end
      endtask

      initial begin
        check_pairs();
        check_walks();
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
