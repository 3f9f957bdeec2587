// ============================================================================
// tb_qos.sv : token bucket rate and depth test against a model
// ============================================================================

module tb_qos;
  import wn_pkg::*;

  localparam int NumCfgs = 3;
  localparam int unsigned FlitWidths[NumCfgs] = '{128, 256, 512};
  localparam int unsigned Seed = 32'd20261;

  // Settings for the random and rate phases, DEPTH 4 and 9 below one packet
  localparam int NumSettings = 8;
  localparam int RateList[NumSettings] = '{256, 128, 64, 1, 511, 0, 300, 37};
  localparam int DepthList[NumSettings] = '{32, 16, 4, 255, 255, 20, 9, 100};

  int   passed = 0;
  int   failed = 0;
  int   finished = 0;

  logic clk = 1'b0;

  always #5 clk = !clk;

  function automatic wn_cfg_t make_cfg(input int unsigned flit_width);
    wn_cfg_t cfg;
    cfg            = WnCfgDefault;
    cfg.flit_width = flit_width;
    return cfg;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  for (genvar c = 0; c < NumCfgs; c++) begin : g_cfg
    localparam wn_cfg_t Cfg = make_cfg(FlitWidths[c]);
    localparam int MaxPkt = max_pkt(Cfg);

    logic        rst_n;
    wn_qos_cfg_t qos_cfg;
    logic        flit;
    logic        head;
    logic        allow;

    wn_qos #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .cfg_i  (qos_cfg),
        .flit_i (flit),
        .head_i (head),
        .allow_o(allow)
    );

    // ------------------------------------------------------------------------
    // Model, in 1/256 tokens
    // ------------------------------------------------------------------------

    int tokens;
    bit model_allow;
    bit checking;

    function automatic int depth_tokens();
      int depth = (qos_cfg.depth < MaxPkt) ? MaxPkt : qos_cfg.depth;
      return depth * 256;
    endfunction

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tokens      <= 0;
        model_allow <= 0;
      end else begin
        int next;
        if (!qos_cfg.en) begin
          next = depth_tokens();
        end else begin
          next = tokens + qos_cfg.rate - (flit ? 256 : 0);
          if (next > depth_tokens()) next = depth_tokens();
        end
        tokens      <= next;
        model_allow <= !qos_cfg.en || next >= 256;
      end
    end

    always @(negedge clk) begin
      if (rst_n && checking) begin
        check(allow === model_allow, $sformatf(
              "flit %0d: allow %b, model %b (tokens %0d/256)",
              FlitWidths[c],
              allow,
              model_allow,
              tokens
              ));
        check(tokens > -MaxPkt * 256, $sformatf("flit %0d: bucket below one packet", FlitWidths[c]
              ));
      end
    end

    // ------------------------------------------------------------------------
    // Traffic
    // ------------------------------------------------------------------------

    int body_left;
    int demand;
    int injected;

    // demand is the chance, in percent, that a header is offered when allowed
    always @(negedge clk) begin
      flit <= 1'b0;
      head <= 1'b0;
      if (rst_n) begin
        if (body_left > 0) begin
          flit      <= 1'b1;
          body_left <= body_left - 1;
          injected++;
        end else if (allow && ($urandom_range(99) < demand)) begin
          flit      <= 1'b1;
          head      <= 1'b1;
          body_left <= $urandom_range(MaxPkt - 1);
          injected++;
        end
      end
    end

    task automatic idle_until_packet_end();
      demand = 0;
      while (body_left > 0 || flit) @(negedge clk);
      @(negedge clk);
    endtask

    task automatic set_cfg(input bit en, input int rate, input int depth);
      idle_until_packet_end();
      qos_cfg.en    = en;
      qos_cfg.rate  = 9'(rate);
      qos_cfg.depth = 8'(depth);
    endtask

    // Accepted flits over a window at full demand stay within one bucket of the rate
    task automatic check_rate(input int rate, input int depth);
      int cycles = 4000;
      int start;
      int expect_flits;
      int slack;
      set_cfg(1'b1, rate, depth);
      repeat (300) @(negedge clk);
      demand = 100;
      start  = injected;
      repeat (cycles) @(negedge clk);
      expect_flits = (cycles * rate) / 256;
      slack        = ((depth < MaxPkt) ? MaxPkt : depth) + MaxPkt;
      if (rate >= 256) begin
        // Above one token per cycle the port itself is the limit
        check(injected - start >= cycles - 2, $sformatf(
              "flit %0d rate %0d: %0d flits in %0d cycles",
              FlitWidths[c],
              rate,
              injected - start,
              cycles
              ));
      end else begin
        check(
            (injected - start) <= expect_flits + slack &&
              (injected - start) >= expect_flits - slack,
            $sformatf(
            "flit %0d rate %0d depth %0d: %0d flits, expected %0d",
            FlitWidths[c],
            rate,
            depth,
            injected - start,
            expect_flits
            ));
      end
    endtask

    // From a full bucket with almost no refill, one burst spends the depth
    task automatic check_burst(input int depth);
      int start;
      int depth_eff = (depth < MaxPkt) ? MaxPkt : depth;
      set_cfg(1'b0, 0, depth);
      repeat (5) @(negedge clk);
      qos_cfg.en = 1'b1;
      demand     = 100;
      start      = injected;
      repeat (depth_eff + 4 * MaxPkt) @(negedge clk);
      check((injected - start) >= depth_eff && (injected - start) < depth_eff + MaxPkt, $sformatf(
            "flit %0d depth %0d: burst of %0d flits", FlitWidths[c], depth, injected - start));
      idle_until_packet_end();
      check(!allow, $sformatf(
            "flit %0d depth %0d: allowed with an empty bucket", FlitWidths[c], depth));
    endtask

    initial begin
      rst_n     = 1'b0;
      checking  = 1'b0;
      qos_cfg   = '{en: 1'b0, rate: 9'd256, depth: 8'd32};
      body_left = 0;
      demand    = 0;
      injected  = 0;
      repeat (3) @(negedge clk);
      rst_n    = 1'b1;
      checking = 1'b1;

      // Disabled: never limits
      demand   = 70;
      repeat (500) @(negedge clk);

      // Random traffic on a spread of settings
      foreach (RateList[i]) begin
        set_cfg(1'b1, RateList[i], DepthList[i]);
        demand = 20 + $urandom_range(80);
        repeat (2000) @(negedge clk);
      end

      foreach (RateList[i]) check_rate(RateList[i], DepthList[i]);
      check_burst(4);
      check_burst(40);
      check_burst(255);

      // Reset in mid-traffic empties the bucket
      set_cfg(1'b1, 64, 32);
      demand = 100;
      repeat (57) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (1000) @(negedge clk);

      checking = 1'b0;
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
