// ============================================================================
// tb_red_alu.sv : lane adder of the reduction engine against the C reference
// ============================================================================

module tb_red_alu;
  import wn_pkg::*;

  import "DPI-C" function int unsigned red_ref_lane(
    input int op, input int unsigned old_v, input int old_p, input int unsigned in_v,
    input int in_p
  );

  localparam int NumCfgs = 3;
  localparam int unsigned Width[NumCfgs] = '{128, 256, 512};
  localparam int unsigned Seed = 32'd4099;
  localparam int RandomVectors = 6000;

  int passed = 0;
  int failed = 0;
  int finished = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL: %s", what);
    end
  endfunction

  // FP32 values that the directed pairs combine
  localparam int NumSpecial = 40;
  localparam logic [31:0] Special[NumSpecial] = '{
      32'h0000_0000,  // +0
      32'h8000_0000,  // -0
      32'h7FC0_0000,  // quiet NaN
      32'hFFC0_0001,  // quiet NaN, negative, payload
      32'h7F80_0001,  // signalling NaN
      32'hFF80_0001,  // signalling NaN, negative
      32'h7FBF_FFFF,  // signalling NaN, largest payload
      32'h7F80_0000,  // +inf
      32'hFF80_0000,  // -inf
      32'h7F7F_FFFF,  // largest normal
      32'hFF7F_FFFF,  // its negative
      32'h7F00_0000,  // 2^127
      32'hFF00_0000,
      32'h0000_0001,  // smallest subnormal
      32'h8000_0001,
      32'h007F_FFFF,  // largest subnormal
      32'h807F_FFFF,
      32'h0040_0000,
      32'h8040_0000,
      32'h0080_0000,  // 2^-126, smallest normal
      32'h8080_0000,
      32'h0080_0001,  // just above it
      32'h8080_0001,
      32'h0100_0000,  // 2^-125
      32'h8100_0000,
      32'h0100_0001,
      32'h8100_0001,
      32'h3F80_0000,  // 1.0
      32'hBF80_0000,  // -1.0
      32'h3380_0000,  // 2^-24, half an ulp of 1.0: a tie
      32'hB380_0000,
      32'h3440_0000,  // 3 * 2^-24, a tie that rounds up to even
      32'h3380_0001,  // just above the tie: sticky bit set
      32'hB380_0001,
      32'h0D80_0000,  // 2^-100, far below 1.0
      32'h8D80_0000,
      32'h3F80_0001,  // 1 + ulp
      32'hBF7F_FFFF,  // -(1 - ulp/2)
      32'h4B80_0000,  // 2^24
      32'h3F00_0000   // 0.5
  };

  function automatic wn_cfg_t make_cfg(input int unsigned width);
    wn_cfg_t cfg;
    cfg            = WnCfgDefault;
    cfg.flit_width = width;
    return cfg;
  endfunction

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam int unsigned FlitWidth = Width[c];
    localparam int unsigned Lanes = FlitWidth / WnLaneBits;

    localparam wn_cfg_t Cfg = make_cfg(FlitWidth);

    typedef struct {
      int                    cycle;
      wn_red_op_e            op;
      logic [FlitWidth-1:0]  old_v;
      logic [Lanes-1:0]      old_p;
      logic [FlitWidth-1:0]  in_v;
      logic [Lanes-1:0]      in_p;
    } vec_t;

    logic                  clk = 1'b0;
    logic                  rst_n = 1'b0;
    logic                  valid_in = 1'b0;
    wn_red_op_e            op_in = WnRedOpInt;
    logic [FlitWidth-1:0]  old_in = '0;
    logic [    Lanes-1:0]  old_lanes = '0;
    logic [FlitWidth-1:0]  in_in = '0;
    logic [    Lanes-1:0]  in_lanes = '0;
    logic                  valid_out;
    logic [FlitWidth-1:0]  sum_out;
    logic [    Lanes-1:0]  lanes_out;

    int                    cycle = 0;
    vec_t                  sent[$];
    int                    checked = 0;
    int                    offered = 0;

    always #5 clk = !clk;

    wn_red_alu #(
        .Cfg(Cfg)
    ) u_alu (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .valid_i    (valid_in),
        .op_i       (op_in),
        .old_i      (old_in),
        .old_lanes_i(old_lanes),
        .in_i       (in_in),
        .in_lanes_i (in_lanes),
        .valid_o    (valid_out),
        .sum_o      (sum_out),
        .lanes_o    (lanes_out)
    );

    // Inputs change on the falling edge; the adder samples on the rising one
    always @(posedge clk) cycle <= cycle + 1;

    // Expected outputs: the vector taken at cycle t leaves at t + latency
    always @(posedge clk) begin
      if (rst_n) begin
        bit due;
        due = (sent.size() != 0) && (sent[0].cycle + int'(WnRedLatency) == cycle);
        if (sent.size() != 0 && sent[0].cycle + int'(WnRedLatency) < cycle) begin
          check(1'b0, $sformatf("w%0d cycle %0d: input of cycle %0d never came out", FlitWidth,
                                cycle, sent[0].cycle));
          void'(sent.pop_front());
        end
        check(valid_out == due, $sformatf("w%0d cycle %0d: valid_o %0b, expected %0b",
                                          FlitWidth, cycle, valid_out, due));
        if (due) begin
          vec_t v;
          v = sent.pop_front();
          for (int l = 0; l < int'(Lanes); l++) begin
            logic [31:0] exp_v;
            logic        exp_p;
            logic [31:0] got_v;
            exp_p = v.old_p[l] | v.in_p[l];
            exp_v = red_ref_lane(int'(v.op), v.old_v[l*32+:32], int'(v.old_p[l]),
                                 v.in_v[l*32+:32], int'(v.in_p[l]));
            got_v = sum_out[l*32+:32];
            check(lanes_out[l] == exp_p && got_v == exp_v,
                  $sformatf({"w%0d cycle %0d lane %0d op %s: old %08h(%0b) + in %08h(%0b): ",
                             "expected %08h(%0b), seen %08h(%0b)"},
                            FlitWidth, cycle, l, v.op.name(), v.old_v[l*32+:32], v.old_p[l],
                            v.in_v[l*32+:32], v.in_p[l], exp_v, exp_p, got_v, lanes_out[l]));
          end
          checked++;
        end
      end
    end

    // Offer one vector at the next rising edge, with a random gap before it
    task automatic offer(input wn_red_op_e op, input logic [FlitWidth-1:0] ov,
                         input logic [Lanes-1:0] op_, input logic [FlitWidth-1:0] iv,
                         input logic [Lanes-1:0] ip, input int gap);
      vec_t v;
      for (int g = 0; g < gap; g++) begin
        valid_in  = 1'b0;
        // Idle inputs carry noise that must not come out
        old_in    = {Lanes{$urandom()}};
        in_in     = {Lanes{$urandom()}};
        old_lanes = Lanes'($urandom());
        in_lanes  = Lanes'($urandom());
        op_in     = wn_red_op_e'($urandom_range(1));
        @(negedge clk);
      end
      valid_in  = 1'b1;
      op_in     = op;
      old_in    = ov;
      old_lanes = op_;
      in_in     = iv;
      in_lanes  = ip;
      v.cycle   = cycle;
      v.op      = op;
      v.old_v   = ov;
      v.old_p   = op_;
      v.in_v    = iv;
      v.in_p    = ip;
      sent.push_back(v);
      offered++;
      @(negedge clk);
      valid_in = 1'b0;
    endtask

    function automatic logic [31:0] rand_fp();
      logic [31:0] x;
      int          kind;
      kind = $urandom_range(9);
      x    = $urandom();
      case (kind)
        0: x = Special[$urandom_range(NumSpecial - 1)];
        1: x[30:23] = 8'h00;  // subnormal or zero
        2: x[30:23] = 8'hFF;  // infinity or NaN
        3: x[30:23] = 8'(1 + $urandom_range(3));  // near 2^-126
        4: x[30:23] = 8'(250 + $urandom_range(4));  // near overflow
        5: x = {x[31], 8'(120 + $urandom_range(14)), x[22:0]};  // near 1.0
        default: ;
      endcase
      return x;
    endfunction

    // A second operand near the negative of the first, so that the sum
    // cancels, often to below 2^-126
    function automatic logic [31:0] near_neg(input logic [31:0] a);
      logic [31:0] b;
      b = {~a[31], a[30:0]};
      case ($urandom_range(3))
        0: ;
        1: b[3:0] = b[3:0] ^ 4'($urandom());
        2: b = b + 32'($urandom_range(3));
        default: b[22:0] = 23'($urandom());
      endcase
      return b;
    endfunction

    initial begin
      logic [FlitWidth-1:0] ov;
      logic [FlitWidth-1:0] iv;
      logic [Lanes-1:0] op_;
      logic [Lanes-1:0] ip;
      logic [Lanes-1:0] all;
      int unsigned add;
      if (!$value$plusargs("tb_red_seed=%d", add)) add = 0;
      void'($urandom(Seed + add * 7 + c));
      all = '1;
      repeat (4) @(negedge clk);
      // No output while in reset
      check(valid_out == 1'b0, $sformatf("w%0d: valid_o high in reset", FlitWidth));
      rst_n = 1'b1;
      @(negedge clk);

      // Every pair of special values, in both orders across lanes
      for (int a = 0; a < NumSpecial; a += 1) begin
        for (int b0 = 0; b0 < NumSpecial; b0 += int'(Lanes)) begin
          for (int l = 0; l < int'(Lanes); l++) begin
            ov[l*32+:32] = Special[a];
            iv[l*32+:32] = Special[(b0+l)%NumSpecial];
          end
          offer(WnRedOpFp32, ov, all, iv, all, $urandom_range(1));
          offer(WnRedOpFp32, iv, all, ov, all, 0);
        end
      end

      // Exact cancellation, x + -x, and near cancellation below 2^-126
      for (int n = 0; n < 300; n++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          logic [31:0] a;
          a = rand_fp();
          if (n % 3 == 0) a[30:23] = 8'(1 + $urandom_range(2));
          ov[l*32+:32] = a;
          iv[l*32+:32] = (n % 2 == 0) ? {~a[31], a[30:0]} : near_neg(a);
        end
        offer(WnRedOpFp32, ov, all, iv, all, $urandom_range(2));
      end

      // Integer wraparound and carries across the lane boundary
      for (int n = 0; n < 200; n++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          case ((n + l) % 4)
            0: begin ov[l*32+:32] = 32'hFFFF_FFFF; iv[l*32+:32] = 32'($urandom_range(1, 5)); end
            1: begin ov[l*32+:32] = 32'h7FFF_FFFF; iv[l*32+:32] = 32'h0000_0001; end
            2: begin ov[l*32+:32] = 32'h8000_0000; iv[l*32+:32] = 32'h8000_0000; end
            default: begin ov[l*32+:32] = $urandom(); iv[l*32+:32] = $urandom(); end
          endcase
        end
        offer(WnRedOpInt, ov, all, iv, all, $urandom_range(1));
      end

      // Every combination of present bits in every lane, both operations
      for (int n = 0; n < 64; n++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          int combo;
          combo = (n + l * (1 + n / 16)) % 4;
          op_[l] = combo[0];
          ip[l]  = combo[1];
          ov[l*32+:32] = (n % 2 == 0) ? rand_fp() : $urandom();
          iv[l*32+:32] = (n % 2 == 0) ? rand_fp() : $urandom();
        end
        offer((n % 2 == 0) ? WnRedOpFp32 : WnRedOpInt, ov, op_, iv, ip, 0);
      end
      offer(WnRedOpFp32, ov, '0, iv, '0, 0);
      offer(WnRedOpInt, ov, '0, iv, '0, 0);
      offer(WnRedOpFp32, ov, all, iv, '0, 0);
      offer(WnRedOpInt, ov, '0, iv, all, 0);

      // Random vectors, back to back and with gaps, operation changing
      for (int n = 0; n < RandomVectors; n++) begin
        wn_red_op_e op;
        op = wn_red_op_e'($urandom_range(1));
        for (int l = 0; l < int'(Lanes); l++) begin
          if (op == WnRedOpFp32) begin
            ov[l*32+:32] = rand_fp();
            iv[l*32+:32] = ($urandom_range(7) == 0) ? near_neg(ov[l*32+:32]) : rand_fp();
          end else begin
            ov[l*32+:32] = $urandom();
            iv[l*32+:32] = $urandom();
          end
        end
        op_ = ($urandom_range(3) == 0) ? Lanes'($urandom()) : all;
        ip  = ($urandom_range(3) == 0) ? Lanes'($urandom()) : all;
        offer(op, ov, op_, iv, ip, ($urandom_range(3) == 0) ? $urandom_range(3) : 0);
      end

      repeat (int'(WnRedLatency) + 4) @(negedge clk);
      check(sent.size() == 0, $sformatf("w%0d: %0d results missing", FlitWidth, sent.size()));
      check(checked == offered, $sformatf("w%0d: %0d of %0d checked", FlitWidth, checked,
                                          offered));
      finished++;
    end
  end

  initial begin
    wait (finished == NumCfgs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge g_cfg[0].clk);
    $display("FAIL: watchdog with %0d of %0d configurations done", finished, NumCfgs);
    $fatal(1);
  end

endmodule
