// ============================================================================
// wn_cdc_async_fifo.sv : gray-pointer clock crossing FIFO
// ============================================================================

module wn_cdc_async_fifo #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Depth    = 8,
    parameter  bit          Sync     = 1'b0,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    // With Sync set the crossing is a wire and uses no clock or reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk_wr_i,
    input  logic             rst_wr_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [Width-1:0] wr_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk_rd_i,
    input  logic             rst_rd_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [Width-1:0] rd_data_o
);

  if (Sync) begin : g_sync

    // Both sides run on one clock, so the FIFOs on either side already give
    // the buffering and this crossing adds no cycle.
    assign rd_valid_o = wr_valid_i;
    assign wr_ready_o = rd_ready_i;
    assign rd_data_o  = wr_data_i;

  end else begin : g_async

    localparam int unsigned PtrBits = AddrBits + 1;

    logic [  Width-1:0] mem_q       [Depth];
    logic [PtrBits-1:0] wr_bin_q;
    logic [PtrBits-1:0] wr_gray_q;
    logic [PtrBits-1:0] wr_gray_rd;
    logic [PtrBits-1:0] wr_bin_next;
    logic [PtrBits-1:0] rd_bin_q;
    logic [PtrBits-1:0] rd_gray_q;
    logic [PtrBits-1:0] rd_gray_wr;
    logic [PtrBits-1:0] rd_bin_next;
    logic               full;
    logic               empty;
    logic               push;
    logic               pop;

    // ------------------------------------------------------------------------
    // Write side
    // ------------------------------------------------------------------------

    assign full        = (wr_gray_q == {~rd_gray_wr[PtrBits-1-:2], rd_gray_wr[PtrBits-3:0]});
    assign wr_ready_o  = !full;
    assign push        = wr_valid_i && !full;
    assign wr_bin_next = wr_bin_q + PtrBits'(push);

    always_ff @(posedge clk_wr_i or negedge rst_wr_ni) begin
      if (!rst_wr_ni) begin
        wr_bin_q  <= '0;
        wr_gray_q <= '0;
      end else begin
        wr_bin_q  <= wr_bin_next;
        wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
      end
    end

    always_ff @(posedge clk_wr_i) begin
      if (push) mem_q[wr_bin_q[AddrBits-1:0]] <= wr_data_i;
    end

    wn_sync #(
        .Width (PtrBits),
        .Stages(2)
    ) u_rd_ptr_sync (
        .clk_i (clk_wr_i),
        .rst_ni(rst_wr_ni),
        .d_i   (rd_gray_q),
        .q_o   (rd_gray_wr)
    );

    // ------------------------------------------------------------------------
    // Read side
    // ------------------------------------------------------------------------

    assign empty       = (rd_gray_q == wr_gray_rd);
    assign rd_valid_o  = !empty;
    assign pop         = rd_ready_i && !empty;
    assign rd_bin_next = rd_bin_q + PtrBits'(pop);

    // The slot is stable here because its write pointer crossed after it
    assign rd_data_o   = mem_q[rd_bin_q[AddrBits-1:0]];

    always_ff @(posedge clk_rd_i or negedge rst_rd_ni) begin
      if (!rst_rd_ni) begin
        rd_bin_q  <= '0;
        rd_gray_q <= '0;
      end else begin
        rd_bin_q  <= rd_bin_next;
        rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
      end
    end

    wn_sync #(
        .Width (PtrBits),
        .Stages(2)
    ) u_wr_ptr_sync (
        .clk_i (clk_rd_i),
        .rst_ni(rst_rd_ni),
        .d_i   (wr_gray_q),
        .q_o   (wr_gray_rd)
    );

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------

`ifndef SYNTHESIS
    initial begin
      assert (Depth >= 4 && (Depth & (Depth - 1)) == 0)
      else $fatal(1, "wn_cdc_async_fifo: Depth must be a power of two from 4");
    end

    // A reset driven low from time zero clears these registers only at the
    // first edge, so the step is checked from the second edge on
    bit wr_past_valid;
    bit rd_past_valid;

    initial begin
      wr_past_valid = 1'b0;
      rd_past_valid = 1'b0;
    end

    always @(posedge clk_wr_i) wr_past_valid <= 1'b1;
    always @(posedge clk_rd_i) rd_past_valid <= 1'b1;

    a_gray_step_wr :
    assert property (@(posedge clk_wr_i) disable iff (!rst_wr_ni) wr_past_valid |-> $countones(
        wr_gray_q ^ $past(wr_gray_q)
    ) <= 1);
    a_gray_step_rd :
    assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni) rd_past_valid |-> $countones(
        rd_gray_q ^ $past(rd_gray_q)
    ) <= 1);
    a_wr_hold :
    assert property (@(posedge clk_wr_i) disable iff (!rst_wr_ni)
                     wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
        wr_data_i
    ));
`endif

  end

endmodule
