// ============================================================================
// wn_matrix_arb.sv : matrix arbiter with priority levels
// ============================================================================

module wn_matrix_arb #(
    parameter int unsigned N        = 4,
    parameter int unsigned PrioBits = 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [N-1:0]               req_i,
    input  logic [N-1:0][PrioBits-1:0] prio_i,
    input  logic [N-1:0]               served_i,
    output logic [N-1:0]               gnt_o
);

  // --------------------------------------------------------------------------
  // Precedence matrix
  // --------------------------------------------------------------------------

  // ahead[i][j] is set when i wins a tie against j. Only the upper triangle
  // is stored; a served requester drops behind every other one.
  logic [N-1:0][N-1:0] ahead;

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      if (i < j) begin : g_flop
        logic first_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            first_q <= 1'b1;
          end else if (served_i[i]) begin
            first_q <= 1'b0;
          end else if (served_i[j]) begin
            first_q <= 1'b1;
          end
        end

        assign ahead[i][j] = first_q;
      end else if (i > j) begin : g_mirror
        assign ahead[i][j] = !g_row[j].g_col[i].g_flop.first_q;
      end else begin : g_diag
        assign ahead[i][j] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------

  logic [N-1:0][N-1:0] beats;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        beats[i][j] = (prio_i[i] > prio_i[j]) || ((prio_i[i] == prio_i[j]) && ahead[i][j]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      gnt_o[i] = req_i[i];
      for (int j = 0; j < N; j++) begin
        if (j != i && req_i[j] && !beats[i][j]) gnt_o[i] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic gnt_single;
  logic served_single;

  assign gnt_single    = $onehot0(gnt_o);
  assign served_single = $onehot0(served_i);

  // One grant among the requests, and one served grant
  a_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (gnt_o & ~req_i) == '0 && (!(|req_i) || (|gnt_o)) &&
                   (served_i & ~gnt_o) == '0 && gnt_single && served_single);
`endif

endmodule
