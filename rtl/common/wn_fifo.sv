// ============================================================================
// wn_fifo.sv : flop FIFO with valid/ready on both sides
// ============================================================================

module wn_fifo #(
    parameter  int unsigned Depth     = 2,
    parameter  type         data_t    = logic,
    parameter  bit          HoldCheck = 1'b1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  data_t                 in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output data_t                 out_data_o,
    output logic  [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth <= 1) ? 1 : $clog2(Depth);

  // --------------------------------------------------------------------------
  // Storage and pointers
  // --------------------------------------------------------------------------

  data_t                 store_q  [Depth];
  logic  [  PtrBits-1:0] wr_ptr_q;
  logic  [  PtrBits-1:0] rd_ptr_q;
  logic  [CountBits-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign in_ready_o  = (count_q != CountBits'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = store_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrBits-1:0] next_ptr(input logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // Data slots hold no control state, so they are not reset
  always_ff @(posedge clk_i) begin
    if (push) store_q[wr_ptr_q] <= in_data_i;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth));
  if (HoldCheck) begin : g_hold_check
    a_in_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_valid_i && !in_ready_o |=> in_valid_i);
  end
`endif

endmodule
