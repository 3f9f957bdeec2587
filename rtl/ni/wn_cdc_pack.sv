// ============================================================================
// wn_cdc_pack.sv : gearbox from narrow packet words to wide ones
// ============================================================================

module wn_cdc_pack #(
    parameter  int unsigned InBytes  = 32,
    parameter  int unsigned OutBytes = 64,
    localparam int unsigned InBits   = InBytes * 8,
    localparam int unsigned OutBits  = OutBytes * 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  logic                in_head_i,
    input  logic                in_last_i,
    input  logic [ InBytes-1:0] in_be_i,
    input  logic [  InBits-1:0] in_data_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output logic                out_head_o,
    output logic                out_last_o,
    output logic [OutBytes-1:0] out_be_o,
    output logic [ OutBits-1:0] out_data_o
);

  localparam int unsigned Ratio = OutBytes / InBytes;

  if (Ratio == 1) begin : g_pass

    // A whole word holds no partial state to clear
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clear;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_clear = clear_i;

    assign out_valid_o  = in_valid_i;
    assign in_ready_o   = out_ready_i;
    assign out_head_o   = in_head_i;
    assign out_last_o   = in_last_i;
    assign out_be_o     = in_be_i;
    assign out_data_o   = in_data_i;

  end else begin : g_pack

    localparam int unsigned IndexBits = $clog2(Ratio);

    // ------------------------------------------------------------------------
    // Partial word
    // ------------------------------------------------------------------------

    logic [IndexBits-1:0]              index_q;
    logic [    Ratio-2:0][InBytes-1:0] hold_be_q;
    logic [    Ratio-2:0][ InBits-1:0] hold_data_q;
    logic [    Ratio-1:0][InBytes-1:0] word_be;
    logic [    Ratio-1:0][ InBits-1:0] word_data;
    logic                              closes;
    logic                              fire;

    // A header passes alone. A data piece closes the word when it fills the
    // last place or ends the packet, and waits in the hold register otherwise.
    assign closes      = in_head_i || in_last_i || (index_q == IndexBits'(Ratio - 1));
    assign out_valid_o = in_valid_i && closes;
    assign in_ready_o  = closes ? out_ready_i : 1'b1;
    assign fire        = in_valid_i && in_ready_o;

    always_comb begin
      for (int piece = 0; piece < Ratio; piece++) begin
        word_be[piece]   = '0;
        word_data[piece] = '0;
        if (in_head_i) begin
          if (piece == 0) begin
            word_be[piece]   = in_be_i;
            word_data[piece] = in_data_i;
          end
        end else if (IndexBits'(piece) == index_q) begin
          word_be[piece]   = in_be_i;
          word_data[piece] = in_data_i;
        end else if (IndexBits'(piece) < index_q) begin
          word_be[piece]   = hold_be_q[piece];
          word_data[piece] = hold_data_q[piece];
        end
      end
    end

    assign out_head_o = in_head_i;
    assign out_last_o = in_last_i;
    assign out_be_o   = word_be;
    assign out_data_o = word_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q <= '0;
      end else if (clear_i) begin
        index_q <= '0;
      end else if (fire && !in_head_i) begin
        index_q <= closes ? '0 : index_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int piece = 0; piece < Ratio - 1; piece++) begin
        if (fire && !closes && index_q == IndexBits'(piece)) begin
          hold_be_q[piece]   <= in_be_i;
          hold_data_q[piece] <= in_data_i;
        end
      end
    end

`ifndef SYNTHESIS
    a_head_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_head_i |-> index_q == '0);
`endif

  end

`ifndef SYNTHESIS
  initial begin
    assert (Ratio >= 1 && Ratio * InBytes == OutBytes)
    else $fatal(1, "wn_cdc_pack: OutBytes must be a multiple of InBytes");
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   out_valid_o && !out_ready_i |=> out_valid_o);
`endif

endmodule
