// ============================================================================
// tb_xbar.sv : crossbar selection and lookahead header rewrite
// ============================================================================

`include "wn_typedef.svh"

module tb_xbar;
  import wn_pkg::*;
  import tb_route_ref_pkg::*;
  import tb_mctree_ref_pkg::*;

  localparam int NumCfgs = 4;
  localparam int unsigned SizeX[NumCfgs] = '{8, 3, 1, 2};
  localparam int unsigned SizeY[NumCfgs] = '{8, 5, 7, 16};
  localparam int unsigned Width[NumCfgs] = '{256, 128, 512, 128};
  localparam int unsigned Seed = 32'd5381;
  localparam int Trials = 4000;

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
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endtask

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(c);
    localparam int FlitWidth = Width[c];
    localparam int MapUsed = SizeX[c] * mc_rows_fit(Cfg);

    `WN_TYPEDEF_FLIT(flit_t, FlitWidth)

    flit_t [ WnNumPorts-1:0]                 in_flit;
    logic  [ WnNumPorts-1:0][WnNumPorts-1:0] sel;
    logic  [ WnNumPorts-1:0][  WnVcBits-1:0] out_vc;
    logic  [WnCoordBits-1:0]                 my_x;
    logic  [WnCoordBits-1:0]                 my_y;
    flit_t [ WnNumPorts-1:0]                 out_flit;

    wn_xbar #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_dut (
        .in_flit_i (in_flit),
        .sel_i     (sel),
        .out_vc_i  (out_vc),
        .my_x_i    (my_x),
        .my_y_i    (my_y),
        .harvest_i (harvest_map(Cfg, '0, '0)),
        .out_flit_o(out_flit)
    );

    function automatic flit_t random_flit();
      flit_t   flit;
      wn_hdr_t hdr;
      flit.valid = 1'b1;
      flit.head  = 1'($urandom());
      flit.tail  = 1'($urandom());
      flit.vc    = 4'($urandom());
      for (int b = 0; b < FlitWidth / 32; b++) flit.data[32*b+:32] = $urandom();
      for (int b = 0; b < FlitWidth / 8; b++) flit.be[b] = 1'($urandom());
      if (flit.head) begin
        hdr       = wn_hdr_t'(flit.data[WnHdrBits-1:0]);
        hdr.dst_x = 4'($urandom_range(SizeX[c] - 1));
        hdr.dst_y = 4'($urandom_range(SizeY[c] - 1));
        // Results travel as multicast writes, and the other types as unicast
        if ($urandom_range(1)) hdr.ptype = $urandom_range(1) ? WnPktMcastWrite : WnPktRedResult;
        flit.data[WnHdrBits-1:0] = hdr;
      end
      return flit;
    endfunction

    // Neighbour on each output, from the port numbering of the specification
    function automatic void neighbour(input int port, input int x, input int y, output int nx,
                                      output int ny);
      nx = x;
      ny = y;
      case (port)
        1: nx = step_plus(x, SizeX[c]);
        2: nx = step_minus(x, SizeX[c]);
        3: ny = step_plus(y, SizeY[c]);
        4: ny = step_minus(y, SizeY[c]);
        default: ;
      endcase
    endfunction

    function automatic flit_t expected_flit(input int o);
      flit_t   flit;
      wn_hdr_t hdr;
      int      source = -1;
      int      nx;
      int      ny;
      for (int i = 0; i < WnNumPorts; i++) if (sel[o][i]) source = i;
      if (source < 0) return '0;
      flit    = in_flit[source];
      flit.vc = out_vc[o];
      if (flit.head && o != 0) begin
        hdr = wn_hdr_t'(flit.data[WnHdrBits-1:0]);
        neighbour(o, my_x, my_y, nx, ny);
        if (ptype_mcast(hdr.ptype)) begin
          geom_t                               geom;
          mc_hdr_t                             h;
          logic    [FlitWidth+FlitWidth/8-1:0] bits;
          geom.size_x = SizeX[c];
          geom.size_y = SizeY[c];
          geom.fit    = mc_rows_fit(Cfg);
          geom.off_x  = '0;
          geom.off_y  = '0;
          bits        = {flit.be, flit.data};
          h.mc        = hdr.mc;
          h.map       = '0;
          for (int b = 0; b < MapUsed; b++) h.map[b] = bits[WnHdrBits+b];
          h.dst_x   = hdr.dst_x;
          h.dst_y   = hdr.dst_y;
          h         = hop_header(geom, my_x, my_y, o, h);
          hdr.mc    = h.mc;
          hdr.dst_x = 4'(h.dst_x);
          hdr.dst_y = 4'(h.dst_y);
          hdr.route = hop_route(geom, nx, ny, h);
          for (int b = 0; b < MapUsed; b++) bits[WnHdrBits+b] = h.map[b];
          bits[WnHdrBits-1:0]  = hdr;
          {flit.be, flit.data} = bits;
        end else begin
          hdr.route                = ref_route(nx, ny, hdr.dst_x, hdr.dst_y, SizeX[c], SizeY[c]);
          flit.data[WnHdrBits-1:0] = hdr;
        end
      end
      return flit;
    endfunction

    initial begin
      for (int trial = 0; trial < Trials; trial++) begin
        my_x = 4'($urandom_range(SizeX[c] - 1));
        my_y = 4'($urandom_range(SizeY[c] - 1));
        for (int i = 0; i < WnNumPorts; i++) in_flit[i] = random_flit();
        for (int o = 0; o < WnNumPorts; o++) begin
          automatic int pick = $urandom_range(WnNumPorts);
          sel[o]    = (pick == WnNumPorts) ? '0 : WnNumPorts'(1) << pick;
          out_vc[o] = 4'($urandom());
        end
        #1;
        for (int o = 0; o < WnNumPorts; o++) begin
          automatic flit_t want = expected_flit(o);
          if (want.valid) begin
            check(out_flit[o] === want, $sformatf(
                  "%0dx%0d at (%0d,%0d) output %0d: %h, expected %h",
                  SizeX[c],
                  SizeY[c],
                  my_x,
                  my_y,
                  o,
                  out_flit[o],
                  want
                  ));
          end else begin
            check(out_flit[o].valid === 1'b0, $sformatf(
                  "%0dx%0d output %0d valid without a selected input", SizeX[c], SizeY[c], o));
          end
        end
        #1;
      end
      finished++;
    end
  end

  initial begin
    void'($urandom(Seed));
    wait (finished == NumCfgs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
