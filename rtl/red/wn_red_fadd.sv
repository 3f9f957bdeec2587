// ============================================================================
// wn_red_fadd.sv : one FP32 lane add of the reduction engine, five stages
// ============================================================================

// Each stage loads on its own enable from the caller, so the adder holds no
// control state and has no reset.

module wn_red_fadd
  import wn_pkg::*;
(
    input  logic                    clk_i,
    input  logic [WnRedLatency-1:0] en_i,
    input  logic [  WnLaneBits-1:0] a_i,
    input  logic [  WnLaneBits-1:0] b_i,
    output logic [  WnLaneBits-1:0] sum_o
);

  localparam int unsigned ExpBits = 8;
  localparam int unsigned FracBits = 23;
  localparam int unsigned SigBits = FracBits + 1;
  // Aligned significand: guard and round bits below, then the sticky bit
  localparam int unsigned AlBits = SigBits + 3;
  // Largest alignment shift that keeps a bit out of the sticky bit
  localparam int unsigned ShiftMax = SigBits + 2;
  localparam int unsigned ShiftBits = 5;
  // Normalisation works on 32 bits, the sum and its carry at the top
  localparam int unsigned NormBits = 32;
  localparam int unsigned ExpWideBits = ExpBits + 2;
  localparam logic [ExpBits-1:0] ExpMax = '1;

  // --------------------------------------------------------------------------
  // Stage 1: unpack, compare, exponent differences
  // --------------------------------------------------------------------------

  logic                        a_sign;
  logic                        b_sign;
  logic [         ExpBits-1:0] a_exp;
  logic [         ExpBits-1:0] b_exp;
  logic [        FracBits-1:0] a_frac;
  logic [        FracBits-1:0] b_frac;
  logic                        a_zero;
  logic                        b_zero;
  logic                        a_nan;
  logic                        b_nan;
  logic                        a_inf;
  logic                        b_inf;
  logic [ExpBits+FracBits-1:0] a_mag;
  logic [ExpBits+FracBits-1:0] b_mag;
  logic                        a_big;
  logic                        mag_eq;
  logic [         ExpBits-1:0] diff_ab;
  logic [         ExpBits-1:0] diff_ba;
  logic [       ShiftBits-1:0] shift_ab;
  logic [       ShiftBits-1:0] shift_ba;
  logic                        cancel;

  assign a_sign   = a_i[WnLaneBits-1];
  assign b_sign   = b_i[WnLaneBits-1];
  assign a_exp    = a_i[FracBits+:ExpBits];
  assign b_exp    = b_i[FracBits+:ExpBits];
  assign a_frac   = a_i[FracBits-1:0];
  assign b_frac   = b_i[FracBits-1:0];

  // A zero exponent is a zero or a subnormal, both taken as a zero
  assign a_zero   = (a_exp == '0);
  assign b_zero   = (b_exp == '0);
  assign a_nan    = (a_exp == ExpMax) && (a_frac != '0);
  assign b_nan    = (b_exp == ExpMax) && (b_frac != '0);
  assign a_inf    = (a_exp == ExpMax) && (a_frac == '0);
  assign b_inf    = (b_exp == ExpMax) && (b_frac == '0);
  assign a_mag    = a_zero ? '0 : a_i[WnLaneBits-2:0];
  assign b_mag    = b_zero ? '0 : b_i[WnLaneBits-2:0];

  // Both differences are taken beside the compare, and stage 2 picks one
  assign a_big    = (a_mag >= b_mag);
  assign mag_eq   = (a_mag == b_mag);
  assign diff_ab  = a_exp - b_exp;
  assign diff_ba  = b_exp - a_exp;
  assign shift_ab = (diff_ab > ExpBits'(ShiftMax)) ? ShiftBits'(ShiftMax) : diff_ab[ShiftBits-1:0];
  assign shift_ba = (diff_ba > ExpBits'(ShiftMax)) ? ShiftBits'(ShiftMax) : diff_ba[ShiftBits-1:0];

  // The sum is exactly zero for equal magnitudes of opposite signs, or for two
  // zeros, and is then -0 only for two negative zeros
  assign cancel   = mag_eq && ((a_sign != b_sign) || a_zero);

  logic                 s1_sign_q;
  logic                 s1_sub_q;
  logic                 s1_zero_q;
  logic                 s1_nan_q;
  logic                 s1_inf_q;
  logic                 s1_a_big_q;
  logic [  ExpBits-1:0] s1_a_exp_q;
  logic [  ExpBits-1:0] s1_b_exp_q;
  logic [  SigBits-1:0] s1_a_sig_q;
  logic [  SigBits-1:0] s1_b_sig_q;
  logic [ShiftBits-1:0] s1_shift_ab_q;
  logic [ShiftBits-1:0] s1_shift_ba_q;

  // An infinity has the larger magnitude of a sum that is not a NaN, so its
  // sign is the larger operand's
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      s1_sign_q     <= cancel ? (a_sign && b_sign) : (a_big ? a_sign : b_sign);
      s1_sub_q      <= (a_sign != b_sign);
      s1_zero_q     <= cancel;
      s1_nan_q      <= a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
      s1_inf_q      <= a_inf || b_inf;
      s1_a_big_q    <= a_big;
      s1_a_exp_q    <= a_exp;
      s1_b_exp_q    <= b_exp;
      s1_a_sig_q    <= {!a_zero, a_mag[FracBits-1:0]};
      s1_b_sig_q    <= {!b_zero, b_mag[FracBits-1:0]};
      s1_shift_ab_q <= shift_ab;
      s1_shift_ba_q <= shift_ba;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: swap, align with guard, round and sticky bits
  // --------------------------------------------------------------------------

  // The swap is left to this stage. A select on the compare in stage 1 let
  // synthesis share one exponent subtractor behind it, which missed the clock
  // from the ports.
  logic [  SigBits-1:0] big_sig;
  logic [  SigBits-1:0] small_sig;
  logic [ShiftBits-1:0] shift;

  assign big_sig   = s1_a_big_q ? s1_a_sig_q : s1_b_sig_q;
  assign small_sig = s1_a_big_q ? s1_b_sig_q : s1_a_sig_q;
  assign shift     = s1_a_big_q ? s1_shift_ab_q : s1_shift_ba_q;

  // The smaller significand shifted right keeps its guard and round bits, and
  // the bits shifted below them OR into the sticky bit. A small bit i goes
  // below the round bit when i < shift - 2, so the sticky bit is taken from
  // a mask of the shift, beside the shifter.
  logic [SigBits+1:0] small_shifted;
  logic [SigBits-1:0] sticky_mask;
  logic               small_sticky;

  assign small_shifted = {small_sig, 2'b00} >> shift;
  assign sticky_mask = (shift < ShiftBits'(3)) ? '0 : ~({SigBits{1'b1}} << (shift - ShiftBits'(2)));
  assign small_sticky = |(small_sig & sticky_mask);

  logic               s2_sign_q;
  logic               s2_sub_q;
  logic               s2_zero_q;
  logic               s2_nan_q;
  logic               s2_inf_q;
  logic [ExpBits-1:0] s2_exp_q;
  logic [SigBits-1:0] s2_big_q;
  logic [ AlBits-1:0] s2_small_q;

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      s2_sign_q  <= s1_sign_q;
      s2_sub_q   <= s1_sub_q;
      s2_zero_q  <= s1_zero_q;
      s2_nan_q   <= s1_nan_q;
      s2_inf_q   <= s1_inf_q;
      s2_exp_q   <= s1_a_big_q ? s1_a_exp_q : s1_b_exp_q;
      s2_big_q   <= big_sig;
      s2_small_q <= {small_shifted, small_sticky};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: add or subtract
  // --------------------------------------------------------------------------

  // The larger magnitude comes first, so a difference is never negative
  logic [AlBits-1:0] big_al;
  logic [  AlBits:0] sum;

  assign big_al = {s2_big_q, 3'b000};
  assign sum = s2_sub_q ? {1'b0, big_al} - {1'b0, s2_small_q} : {1'b0, big_al} + {1'b0, s2_small_q};

  logic               s3_sign_q;
  logic               s3_zero_q;
  logic               s3_nan_q;
  logic               s3_inf_q;
  logic [ExpBits-1:0] s3_exp_q;
  logic [   AlBits:0] s3_sum_q;

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      s3_sign_q <= s2_sign_q;
      s3_zero_q <= s2_zero_q;
      s3_nan_q  <= s2_nan_q;
      s3_inf_q  <= s2_inf_q;
      s3_exp_q  <= s2_exp_q;
      s3_sum_q  <= sum;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: leading-zero count and normalising shift
  // --------------------------------------------------------------------------

  // The leading-zero count is found by halves, each shift taken on the result
  // of the one before, so the count and the shifted sum come out together.
  // The sum's carry bit lands at the top, so a count of zero is a carry out.
  logic [ NormBits-1:0] norm16;
  logic [ NormBits-1:0] norm8;
  logic [ NormBits-1:0] norm4;
  logic [ NormBits-1:0] norm2;
  logic [ NormBits-1:0] norm1;
  logic [ShiftBits-1:0] lead;

  assign lead[4] = (s3_sum_q[AlBits-:16] == '0);
  assign norm16  = lead[4] ? {s3_sum_q[AlBits-16:0], 20'b0} : {s3_sum_q, 4'b0};
  assign lead[3] = (norm16[NormBits-1-:8] == '0);
  assign norm8   = lead[3] ? {norm16[NormBits-9:0], 8'b0} : norm16;
  assign lead[2] = (norm8[NormBits-1-:4] == '0);
  assign norm4   = lead[2] ? {norm8[NormBits-5:0], 4'b0} : norm8;
  assign lead[1] = (norm4[NormBits-1-:2] == '0);
  assign norm2   = lead[1] ? {norm4[NormBits-3:0], 2'b0} : norm4;
  assign lead[0] = !norm2[NormBits-1];
  assign norm1   = lead[0] ? {norm2[NormBits-2:0], 1'b0} : norm2;

  logic                 s4_sign_q;
  logic                 s4_zero_q;
  logic                 s4_nan_q;
  logic                 s4_inf_q;
  logic [  ExpBits-1:0] s4_exp_q;
  logic [ShiftBits-1:0] s4_lead_q;
  logic [ NormBits-1:0] s4_norm_q;

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      s4_sign_q <= s3_sign_q;
      s4_zero_q <= s3_zero_q;
      s4_nan_q  <= s3_nan_q;
      s4_inf_q  <= s3_inf_q;
      s4_exp_q  <= s3_exp_q;
      s4_lead_q <= lead;
      s4_norm_q <= norm1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: round to nearest even, exponent, specials, pack
  // --------------------------------------------------------------------------

  // s4_norm_q holds the significand at 31:8, the round bit at 7 and the
  // sticky bits at 6:4, and is zero below. The biased exponent is the larger
  // operand's, plus one for the carry position, less the count.
  logic [     ExpWideBits-1:0] exp_norm;
  logic                        round_up;
  logic                        tiny;
  logic                        huge;
  logic [ExpBits+FracBits-1:0] packed_mag;
  logic [ExpBits+FracBits-1:0] rounded_mag;
  logic [      WnLaneBits-1:0] result;

  assign exp_norm    = ExpWideBits'(s4_exp_q) + ExpWideBits'(1) - ExpWideBits'(s4_lead_q);
  assign round_up    = s4_norm_q[7] && (s4_norm_q[8] || (s4_norm_q[6:4] != '0));
  // Below 2^-126 (a negative or zero biased exponent), or above the largest
  // finite exponent. The rounding carry of the largest finite exponent moves
  // the packed value to the infinity code itself.
  assign tiny        = exp_norm[ExpWideBits-1] || (exp_norm == '0);
  assign huge        = (exp_norm == ExpWideBits'(ExpMax));
  assign packed_mag  = {exp_norm[ExpBits-1:0], s4_norm_q[NormBits-2-:FracBits]};
  assign rounded_mag = packed_mag + (ExpBits + FracBits)'(round_up);

  always_comb begin
    if (s4_nan_q) result = WnFp32QuietNan;
    else if (s4_inf_q || huge) result = {s4_sign_q, ExpMax, FracBits'(0)};
    else if (s4_zero_q || tiny) result = {s4_sign_q, (WnLaneBits - 1)'(0)};
    else result = {s4_sign_q, rounded_mag};
  end

  always_ff @(posedge clk_i) begin
    if (en_i[4]) sum_o <= result;
  end

  // The leading one is implied, and the bits below the sticky bits are zero
  logic [4:0] unused_norm;
  assign unused_norm = {s4_norm_q[NormBits-1], s4_norm_q[3:0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (WnRedLatency == 5 && WnLaneBits == 32)
    else $fatal(1, "wn_red_fadd: built for five stages and 32-bit lanes");
  end
`endif

endmodule
