// ============================================================================
// wn_cdc_unpack.sv : gearbox from wide packet words to narrow ones
// ============================================================================

module wn_cdc_unpack #(
    parameter  int unsigned InBytes  = 64,
    parameter  int unsigned OutBytes = 32,
    localparam int unsigned InBits   = InBytes * 8,
    localparam int unsigned OutBits  = OutBytes * 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  logic                in_last_i,
    input  logic [ InBytes-1:0] in_be_i,
    input  logic [  InBits-1:0] in_data_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output logic                out_last_o,
    output logic [OutBytes-1:0] out_be_o,
    output logic [ OutBits-1:0] out_data_o
);

  localparam int unsigned Ratio = InBytes / OutBytes;

  assign out_valid_o = in_valid_i;

  if (Ratio == 1) begin : g_pass

    assign in_ready_o = out_ready_i;
    assign out_last_o = in_last_i;
    assign out_be_o   = in_be_i;
    assign out_data_o = in_data_i;

  end else begin : g_unpack

    localparam int unsigned IndexBits = $clog2(Ratio);

    logic [IndexBits-1:0]               index_q;
    logic                               final_piece;
    logic [    Ratio-1:0][OutBytes-1:0] pieces_be;
    logic [    Ratio-1:0][ OutBits-1:0] pieces_data;

    // Every piece of a wide word is sent, the unused ones with zero enables
    assign pieces_be   = in_be_i;
    assign pieces_data = in_data_i;
    assign final_piece = (index_q == IndexBits'(Ratio - 1));
    assign in_ready_o  = out_ready_i && final_piece;
    assign out_last_o  = in_last_i && final_piece;
    assign out_be_o    = pieces_be[index_q];
    assign out_data_o  = pieces_data[index_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q <= '0;
      end else if (in_valid_i && out_ready_i) begin
        index_q <= final_piece ? '0 : index_q + 1'b1;
      end
    end

  end

`ifndef SYNTHESIS
  initial begin
    assert (Ratio >= 1 && Ratio * OutBytes == InBytes)
    else $fatal(1, "wn_cdc_unpack: InBytes must be a multiple of OutBytes");
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
