// ============================================================================
// tb_inbuf.sv : input buffer testbench over several configurations
// ============================================================================

module tb_inbuf;

  // --------------------------------------------------------------------------
  // Configurations under test
  // --------------------------------------------------------------------------

  localparam int unsigned NumEnvs = 6;
  localparam int unsigned EnvFlitWidth[NumEnvs] = '{256, 256, 128, 512, 128, 512};
  localparam int unsigned EnvAdaptive[NumEnvs] = '{1, 1, 2, 1, 1, 2};
  localparam int unsigned EnvEscape[NumEnvs] = '{1, 1, 2, 1, 1, 2};
  localparam int unsigned EnvMcast[NumEnvs] = '{1, 0, 2, 0, 0, 1};
  localparam int unsigned EnvBufPackets[NumEnvs] = '{2, 2, 8, 8, 2, 2};
  localparam int unsigned Cycles = 20000;

  logic               clk;
  logic [NumEnvs-1:0] done;
  int                 passed[NumEnvs];
  int                 failed[NumEnvs];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar env = 0; env < NumEnvs; env++) begin : g_env
    tb_inbuf_env #(
        .FlitWidth (EnvFlitWidth[env]),
        .VcAdaptive(EnvAdaptive[env]),
        .VcEscape  (EnvEscape[env]),
        .VcMcast   (EnvMcast[env]),
        .BufPackets(EnvBufPackets[env]),
        .Cycles    (Cycles),
        .Seed      (env + 1)
    ) u_env (
        .clk_i   (clk),
        .done_o  (done[env]),
        .passed_o(passed[env]),
        .failed_o(failed[env])
    );
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  initial begin
    int total_passed;
    int total_failed;
    // The done flags hold their random initial value until time zero ends
    @(posedge clk);
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NumEnvs; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
      if (passed[i] == 0) total_failed++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "inbuf test failed");
    $finish;
  end

endmodule
