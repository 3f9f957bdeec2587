// ============================================================================
// wn_red_alu.sv : lane adder of the reduction engine, one flit per cycle
// ============================================================================

module wn_red_alu
  import wn_pkg::*;
#(
    parameter  wn_cfg_t     Cfg   = WnCfgDefault,
    localparam int unsigned Lanes = red_lanes(Cfg)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  wn_red_op_e                      op_i,
    input  logic       [Cfg.flit_width-1:0] old_i,
    input  logic       [         Lanes-1:0] old_lanes_i,
    input  logic       [Cfg.flit_width-1:0] in_i,
    input  logic       [         Lanes-1:0] in_lanes_i,
    output logic                            valid_o,
    output logic       [Cfg.flit_width-1:0] sum_o,
    output logic       [         Lanes-1:0] lanes_o
);

  localparam int unsigned Stages = WnRedLatency;

  typedef logic [WnLaneBits-1:0] lane_t;

  // --------------------------------------------------------------------------
  // Valid chain, the only state that is reset
  // --------------------------------------------------------------------------

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], valid_i};
  end

  assign valid_o = valid_q[Stages-1];

  // --------------------------------------------------------------------------
  // Stage 1 per lane: pick the FP32 adder, or the integer terms
  // --------------------------------------------------------------------------

  // A lane absent on one side adds a zero term, which passes the other side's
  // value, or zero when both are absent
  lane_t [Lanes-1:0] old_lane;
  lane_t [Lanes-1:0] in_lane;
  lane_t [Lanes-1:0] old_term;
  lane_t [Lanes-1:0] in_term;
  logic  [Lanes-1:0] use_fp;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      old_lane[l] = old_i[l*WnLaneBits+:WnLaneBits];
      in_lane[l]  = in_i[l*WnLaneBits+:WnLaneBits];
      old_term[l] = old_lanes_i[l] ? old_lane[l] : '0;
      in_term[l]  = in_lanes_i[l] ? in_lane[l] : '0;
      use_fp[l]   = old_lanes_i[l] && in_lanes_i[l] && (op_i == WnRedOpFp32);
    end
  end

  // --------------------------------------------------------------------------
  // Data pipeline, no reset: the lanes, the FP32 selects and the direct values
  // --------------------------------------------------------------------------

  logic  [Stages-1:0][Lanes-1:0] lanes_q;
  logic  [Stages-1:0][Lanes-1:0] fp_q;
  lane_t [ Lanes-1:0]            old_term_q;
  lane_t [ Lanes-1:0]            in_term_q;
  lane_t [Stages-1:1][Lanes-1:0] direct_q;
  logic  [Stages-1:0]            load;

  assign load = {valid_q[Stages-2:0], valid_i};

  always_ff @(posedge clk_i) begin
    if (load[0]) begin
      lanes_q[0] <= old_lanes_i | in_lanes_i;
      fp_q[0]    <= use_fp;
    end
    for (int s = 1; s < Stages; s++) begin
      if (load[s]) begin
        lanes_q[s] <= lanes_q[s-1];
        fp_q[s]    <= fp_q[s-1];
      end
    end
  end

  // The integer add waits for stage 2 because it missed the clock behind the
  // input delay in stage 1. The terms and sums are loaded only for a lane that
  // the FP32 adder does not take.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (load[0] && !use_fp[l]) begin
        old_term_q[l] <= old_term[l];
        in_term_q[l]  <= in_term[l];
      end
      if (load[1] && !fp_q[0][l]) direct_q[1][l] <= old_term_q[l] + in_term_q[l];
      for (int s = 2; s < Stages; s++) begin
        if (load[s] && !fp_q[s-1][l]) direct_q[s][l] <= direct_q[s-1][l];
      end
    end
  end

  // --------------------------------------------------------------------------
  // FP32 adders, each stage loaded only for a lane it adds
  // --------------------------------------------------------------------------

  lane_t [Lanes-1:0] fp_sum;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic [Stages-1:0] fp_en;

    assign fp_en[0] = valid_i && use_fp[l];
    for (genvar s = 1; s < Stages; s++) begin : g_en
      assign fp_en[s] = valid_q[s-1] && fp_q[s-1][l];
    end

    wn_red_fadd i_fadd (
        .clk_i,
        .en_i (fp_en),
        .a_i  (old_lane[l]),
        .b_i  (in_lane[l]),
        .sum_o(fp_sum[l])
    );

    assign sum_o[l*WnLaneBits+:WnLaneBits] = fp_q[Stages-1][l] ? fp_sum[l] : direct_q[Stages-1][l];
  end

  assign lanes_o = lanes_q[Stages-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2 && Cfg.flit_width % WnLaneBits == 0)
    else $fatal(1, "wn_red_alu: configuration out of range");
  end
`endif

endmodule
