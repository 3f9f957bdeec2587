// ============================================================================
// wn_qos.sv : token bucket injection regulator
// ============================================================================

module wn_qos
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  wn_qos_cfg_t cfg_i,
    input  logic        flit_i,
    input  logic        head_i,
    output logic        allow_o
);

  // --------------------------------------------------------------------------
  // Fixed-point token count
  // --------------------------------------------------------------------------

  localparam int unsigned FracBits = 8;
  localparam int unsigned DepthBits = $bits(cfg_i.depth);
  localparam int unsigned MaxPkt = max_pkt(Cfg);

  // Full bucket plus one cycle of rate, and down to one packet below zero
  localparam int unsigned CountBits = DepthBits + FracBits + 2;

  localparam logic signed [CountBits-1:0] OneToken = CountBits'(1 << FracBits);
  localparam logic [DepthBits-1:0] MinDepth = DepthBits'(MaxPkt);

  typedef logic signed [CountBits-1:0] count_t;

  count_t                 count_q;
  count_t                 count_d;
  count_t                 count_sum;
  count_t                 count_cap;
  logic   [DepthBits-1:0] depth_eff;
  logic                   allow_q;

  // A depth below one packet could never admit a whole packet
  assign depth_eff = (cfg_i.depth < MinDepth) ? MinDepth : cfg_i.depth;
  assign count_cap = count_t'({depth_eff, {FracBits{1'b0}}});

  // --------------------------------------------------------------------------
  // Refill and spend
  // --------------------------------------------------------------------------

  assign count_sum = count_q + count_t'({1'b0, cfg_i.rate}) - (flit_i ? OneToken : '0);

  always_comb begin
    if (!cfg_i.en) count_d = count_cap;
    else if (count_sum > count_cap) count_d = count_cap;
    else count_d = count_sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      allow_q <= 1'b0;
    end else begin
      count_q <= count_d;
      allow_q <= !cfg_i.en || (count_d >= OneToken);
    end
  end

  assign allow_o = allow_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam count_t Floor = -count_t'(MaxPkt << FracBits);

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(flit_i && head_i) || allow_o) && count_q > Floor);
  a_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(cfg_i) |-> count_q <= count_cap);
`endif

endmodule
