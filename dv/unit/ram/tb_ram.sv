// ============================================================================
// tb_ram.sv : RAM wrapper testbench over flop and macro shapes
// ============================================================================

module tb_ram;

  // --------------------------------------------------------------------------
  // Shapes under test
  // --------------------------------------------------------------------------

  localparam int unsigned NumShapes = 8;
  localparam int unsigned ShapeDepth[NumShapes] = '{16, 25, 63, 64, 85, 306, 200, 90};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 100, 290, 288, 144, 144, 46, 46};

  logic                 clk;
  logic                 rst_n;
  logic [NumShapes-1:0] done;
  int                   passed[NumShapes];
  int                   failed[NumShapes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  for (genvar shape = 0; shape < NumShapes; shape++) begin : g_shape
    tb_ram_port #(
        .Depth(ShapeDepth[shape]),
        .Width(ShapeWidth[shape]),
        .Seed (shape + 1)
    ) u_port (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[shape]),
        .passed_o(passed[shape]),
        .failed_o(failed[shape])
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
    for (int i = 0; i < NumShapes; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
      if (passed[i] == 0) total_failed++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "ram test failed");
    $finish;
  end

endmodule
