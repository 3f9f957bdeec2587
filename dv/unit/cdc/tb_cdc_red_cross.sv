// ============================================================================
// tb_cdc_red_cross.sv : reduction counts and faults across a tile reset
// ============================================================================

module tb_cdc_red_cross;
  import wn_pkg::*;

  localparam int G = WnRedGroups;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // Clocks, resets and device under test
  // --------------------------------------------------------------------------

  logic clk_noc = 1'b0;
  logic clk_tile = 1'b0;
  logic rst_noc_n = 1'b0;
  logic rst_tile_n = 1'b0;
  logic link_noc_n;
  logic link_tile_n;

  always #5 clk_noc = !clk_noc;
  always #7 clk_tile = !clk_tile;

  // Link resets as the crossing builds them: the tile half takes both
  // resets, the network half follows the tile level
  logic [1:0] link_tile_q;
  logic [2:0] link_noc_q;

  always_ff @(posedge clk_tile or negedge rst_tile_n or negedge rst_noc_n) begin
    if (!rst_tile_n || !rst_noc_n) link_tile_q <= '0;
    else link_tile_q <= {link_tile_q[0], 1'b1};
  end

  always_ff @(posedge clk_noc or negedge rst_tile_n or negedge rst_noc_n) begin
    if (!rst_tile_n || !rst_noc_n) link_noc_q <= '0;
    else link_noc_q <= {link_noc_q[1:0], 1'b1};
  end

  assign link_tile_n = link_tile_q[1];
  assign link_noc_n  = link_noc_q[2];

  logic          [G-1:0][  WnRedGenBits:0] state_in = '0;
  logic          [G-1:0][WnRedSeqBits-1:0] seq_in = '0;
  logic          [G-1:0][WnRedSeqBits-1:0] done_in = '0;
  logic          [ 15:0]                   drops_in = '0;
  wn_red_event_t                           event_in = '0;
  logic          [G-1:0][  WnRedGenBits:0] state_out;
  logic          [G-1:0][WnRedSeqBits-1:0] seq_out;
  logic          [G-1:0][WnRedSeqBits-1:0] done_out;
  logic          [ 15:0]                   drops_out;
  wn_red_event_t                           event_out;

  wn_cdc_red_cross #(
      .Sync(1'b0)
  ) dut (
      .clk_noc_i   (clk_noc),
      .rst_noc_ni  (rst_noc_n),
      .link_noc_ni (link_noc_n),
      .clk_tile_i  (clk_tile),
      .link_tile_ni(link_tile_n),
      .state_i     (state_in),
      .seq_i       (seq_in),
      .done_i      (done_in),
      .drops_i     (drops_in),
      .event_a_i   ('0),
      .event_b_i   (event_in),
      .state_o     (state_out),
      .seq_o       (seq_out),
      .done_o      (done_out),
      .drops_o     (drops_out),
      .event_o     (event_out)
  );

  // --------------------------------------------------------------------------
  // Tile-side observation
  // --------------------------------------------------------------------------

  int events_seen = 0;
  bit watch = 1'b0;
  bit watch_bad = 1'b0;

  always @(posedge clk_tile) begin
    if (link_tile_n && event_out.valid) events_seen++;

    // The counts and the state never leave the values they hold while watched
    if (watch && (seq_out != seq_in || done_out != done_in || drops_out != drops_in ||
                  state_out != state_in)) begin
      watch_bad = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic fault(input int seq_number);
    @(posedge clk_noc);
    event_in       <= '0;
    event_in.valid <= 1'b1;
    event_in.kind  <= WnRedErrBits'(1) << WnRedErrSlot;
    event_in.seq   <= WnRedSeqBits'(seq_number);
    @(posedge clk_noc);
    event_in <= '0;
  endtask

  // Counts move by one per network cycle, as the network half moves them
  task automatic count_to(input int target);
    while (int'(seq_in[0]) != target % 256) begin
      @(posedge clk_noc);
      for (int g = 0; g < G; g++) begin
        seq_in[g]  <= seq_in[g] + 1'b1;
        done_in[g] <= done_in[g] + 1'b1;
      end
      drops_in <= drops_in + 1'b1;
    end
    repeat (40) @(posedge clk_noc);
  endtask

  task automatic tile_reset(input int cycles);
    @(posedge clk_tile);
    rst_tile_n <= 1'b0;
    repeat (cycles) @(posedge clk_tile);
    rst_tile_n <= 1'b1;
    repeat (60) @(posedge clk_tile);
  endtask

  initial begin
    int earlier;
    repeat (4) @(posedge clk_noc);
    rst_noc_n  <= 1'b1;
    rst_tile_n <= 1'b1;
    repeat (20) @(posedge clk_tile);
    for (int g = 0; g < G; g++) state_in[g] <= {1'b1, WnRedGenBits'(g)};

    // Every fault of normal operation arrives once
    for (int k = 0; k < 5; k++) begin
      fault(k);
      repeat (30) @(posedge clk_tile);
    end
    check(events_seen == 5, $sformatf("%0d of 5 faults seen", events_seen));

    // An odd number of faults leaves the network toggle set, and the tile
    // reset must not take it as a fault
    earlier = events_seen;
    tile_reset(5);
    check(events_seen == earlier, "fault after a tile reset that never happened");
    fault(9);
    repeat (30) @(posedge clk_tile);
    check(events_seen == earlier + 1, "fault after the tile reset lost or repeated");

    // Same with the toggle clear, and with a short reset
    fault(10);
    repeat (30) @(posedge clk_tile);
    earlier = events_seen;
    tile_reset(1);
    check(events_seen == earlier, "fault after a short tile reset that never happened");
    fault(11);
    repeat (30) @(posedge clk_tile);
    check(events_seen == earlier + 1, "fault after the short tile reset lost or repeated");

    // The counts hold across a tile reset alone, near the wrap of the count
    // and of the Gray code
    count_to(250);
    watch = 1'b1;
    tile_reset(5);
    tile_reset(1);
    watch = 1'b0;
    check(!watch_bad, "count or state stepped across a tile reset");
    count_to(260);
    check(seq_out == seq_in && done_out == done_in && drops_out == drops_in,
          "counts not followed after the tile reset");

    // A network reset clears both sides
    @(posedge clk_noc);
    rst_noc_n <= 1'b0;
    seq_in    <= '0;
    done_in   <= '0;
    drops_in  <= '0;
    state_in  <= '0;
    repeat (4) @(posedge clk_noc);
    rst_noc_n <= 1'b1;
    repeat (40) @(posedge clk_tile);
    check(seq_out == '0 && done_out == '0 && drops_out == '0 && state_out == '0,
          "counts not cleared by the network reset");
    earlier = events_seen;
    fault(12);
    repeat (30) @(posedge clk_tile);
    check(events_seen == earlier + 1, "fault after the network reset lost or repeated");

    $display("tb_cdc_red_cross: %0d faults seen", events_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cdc_red_cross failed");
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "tb_cdc_red_cross timed out");
  end

endmodule
