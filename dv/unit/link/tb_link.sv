// ============================================================================
// tb_link.sv : link stages with zero, one and two registers
// ============================================================================

`include "wn_typedef.svh"

module tb_link;
  import wn_pkg::*;

  localparam int NumCfgs = 3;
  localparam int unsigned Seed = 32'd7151;
  localparam int Cycles = 5000;

  `WN_TYPEDEF_FLIT(flit_t, 128)

  int   passed = 0;
  int   failed = 0;
  int   finished = 0;

  logic clk = 1'b0;

  always #5 clk = !clk;

  function automatic wn_cfg_t make_cfg(input int unsigned stages);
    wn_cfg_t cfg;
    cfg             = WnCfgDefault;
    cfg.flit_width  = 128;
    cfg.link_stages = stages;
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
    localparam int Stages = c;

    logic                       rst_n;
    flit_t                      in_flit;
    flit_t                      out_flit;
    wn_credit_t                 credit_in;
    wn_credit_t                 credit_out;
    logic       [WnCntBits-1:0] flits_in_flight;
    logic       [WnCntBits-1:0] credits_in_flight;

    wn_link #(
        .Cfg   (make_cfg(Stages)),
        .flit_t(flit_t)
    ) u_dut (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .in_flit_i          (in_flit),
        .out_flit_o         (out_flit),
        .credit_i           (credit_in),
        .credit_o           (credit_out),
        .flits_in_flight_o  (flits_in_flight),
        .credits_in_flight_o(credits_in_flight)
    );

    // History of driven values, newest first; index Stages is what leaves
    flit_t      flit_hist  [Stages+1];
    wn_credit_t credit_hist[Stages+1];

    task automatic drive_random();
      in_flit       = '0;
      credit_in     = '0;
      in_flit.valid = ($urandom_range(99) < 60);
      if (in_flit.valid) begin
        in_flit.head = 1'($urandom());
        in_flit.tail = 1'($urandom());
        in_flit.vc   = 4'($urandom());
        in_flit.be   = 16'($urandom());
        in_flit.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      credit_in.valid = ($urandom_range(99) < 50);
      if (credit_in.valid) credit_in.vc = 4'($urandom());
    endtask

    task automatic check_outputs();
      int flit_count = 0;
      int credit_count = 0;
      flit_hist[0]   = in_flit;
      credit_hist[0] = credit_in;
      for (int s = 0; s <= Stages; s++) begin
        flit_count += flit_hist[s].valid;
        credit_count += credit_hist[s].valid;
      end
      check(
          out_flit.valid === flit_hist[Stages].valid &&
            (!out_flit.valid || out_flit === flit_hist[Stages]),
          $sformatf("%0d stages: flit %h, expected %h", Stages, out_flit, flit_hist[Stages]));
      check(
          credit_out.valid === credit_hist[Stages].valid &&
            (!credit_out.valid || credit_out === credit_hist[Stages]),
          $sformatf("%0d stages: credit %h, expected %h", Stages, credit_out, credit_hist[Stages]));
      check(
          flits_in_flight == WnCntBits'(flit_count) &&
            credits_in_flight == WnCntBits'(credit_count),
          $sformatf(
          "%0d stages: in flight %0d/%0d, expected %0d/%0d",
          Stages,
          flits_in_flight,
          credits_in_flight,
          flit_count,
          credit_count
          ));
    endtask

    task automatic clear_history();
      for (int s = 0; s <= Stages; s++) begin
        flit_hist[s]   = '0;
        credit_hist[s] = '0;
      end
    endtask

    initial begin
      rst_n     = 1'b0;
      in_flit   = '0;
      credit_in = '0;
      clear_history();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < Cycles; cycle++) begin
        drive_random();
        #1 check_outputs();
        @(posedge clk);
        for (int s = Stages; s > 0; s--) begin
          flit_hist[s]   = flit_hist[s-1];
          credit_hist[s] = credit_hist[s-1];
        end
        @(negedge clk);

        // Reset in mid-stream drops everything in the stages
        if (cycle == Cycles / 2) begin
          in_flit   = '0;
          credit_in = '0;
          rst_n     = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          clear_history();
        end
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
