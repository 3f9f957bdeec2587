// ============================================================================
// tb_credit_check.sv : credit invariant of one link or port
// ============================================================================

module tb_credit_check #(
    parameter int unsigned Expected = 0,
    parameter int unsigned Tile     = 0,
    parameter string       Where    = ""
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [wn_pkg::WnCntBits-1:0] term_a_i,
    input logic [wn_pkg::WnCntBits-1:0] term_b_i,
    input logic [wn_pkg::WnCntBits-1:0] term_c_i,
    input logic [wn_pkg::WnCntBits-1:0] term_d_i
);

  int unsigned total;
  assign total = 32'(term_a_i) + 32'(term_b_i) + 32'(term_c_i) + 32'(term_d_i);

  always @(posedge clk_i) begin
    if (rst_ni && total != Expected) begin
      tb_dpi_pkg::tb_check_fail($sformatf(
                                "tile %0d %s: credit invariant %0d + %0d + %0d + %0d = %0d, expected %0d",
                                Tile,
                                Where,
                                term_a_i,
                                term_b_i,
                                term_c_i,
                                term_d_i,
                                total,
                                Expected
                                ));
    end
  end

endmodule
