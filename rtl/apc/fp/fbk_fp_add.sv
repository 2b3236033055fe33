// Floating-point adder, fadd or fsub with sub_i. The first stage compares
// the magnitudes, and the second puts the larger operand first, so the
// significand sum is never negative, and aligns the smaller significand with
// guard, round and sticky bits. The third stage adds, the fourth normalizes
// the sum by its leading-zero count and the last one rounds it.
module fbk_fp_add
  import fbk_apc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  logic sub_i,
    input  fp_t  a_i,
    input  fp_t  b_i,
    output logic valid_o,
    output fp_t  sum_o,
    output logic ovf_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  // Aligned significand: guard and round bits, then the sticky bit
  localparam int unsigned ALIGN_W = MANT_W + 2;
  localparam int unsigned OPND_W = ALIGN_W + 1;
  localparam int unsigned SUM_W = OPND_W + 1;
  localparam int unsigned SHIFT_W = $clog2(ALIGN_W + 1);
  localparam int unsigned WIDE_W = ALIGN_W + MANT_W;
  localparam int unsigned LZC_W = $clog2(SUM_W + 1);
  localparam int unsigned XEXP_W = FP_EXP_W + 3;
  localparam int unsigned STAGES = 5;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [XEXP_W-1:0] xexp_t;

  // x + y + carry_in modulo 2^SUM_W as a Kogge-Stone prefix tree. Written
  // out in gates, because synthesis builds '+' as a ripple chain that does
  // not fit the cycle.
  function automatic sum_t prefix_add(input sum_t x, input sum_t y, input logic carry_in);
    sum_t propagate;
    sum_t group_gen;
    sum_t group_prop;
    propagate = x ^ y;
    group_gen = x & y;
    group_gen[0] = group_gen[0] | (propagate[0] & carry_in);
    group_prop = propagate;
    // Descending, so bit i - span still holds the previous level
    for (int unsigned span = 1; span < SUM_W; span = span * 2) begin
      for (int unsigned i = SUM_W - 1; i >= span; i--) begin
        group_gen[i]  = group_gen[i] | (group_prop[i] & group_gen[i-span]);
        group_prop[i] = group_prop[i] & group_prop[i-span];
      end
    end
    return propagate ^ {group_gen[SUM_W-2:0], carry_in};
  endfunction

  if (FP_ADD_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_add has %0d stages", STAGES);
  end

  // Valid chain
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[STAGES-1];

  // Stage 1: compare magnitudes
  fp_t b_eff;
  fp_t a_q;
  fp_t b_q;
  // The swap select is held in one copy per operand side and one for the
  // shift, because a single register drives too many multiplexers
  logic [2:0] a_larger_q;
  logic [FP_EXP_W-1:0] diff_ab_q;
  logic [FP_EXP_W-1:0] diff_ba_q;

  assign b_eff = '{sign: b_i.sign ^ sub_i, exp: b_i.exp, frac: b_i.frac};

  (* keep *)
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_eff;
    a_larger_q <= {3{{a_i.exp, a_i.frac} >= {b_i.exp, b_i.frac}}};
    diff_ab_q <= a_i.exp - b_i.exp;
    diff_ba_q <= b_i.exp - a_i.exp;
  end

  // Stage 2: swap, and align the smaller significand
  fp_t larger;
  fp_t smaller;
  logic [FP_EXP_W-1:0] exp_diff;
  mant_t big_mant;
  mant_t small_mant;
  logic [SHIFT_W-1:0] shift;
  logic [WIDE_W-1:0] shifted;
  logic [OPND_W-1:0] big_ext_q;
  logic [OPND_W-1:0] small_ext_q;
  logic subtract_q;
  logic sign_q;
  logic [FP_EXP_W-1:0] big_exp_q;

  assign larger = a_larger_q[0] ? a_q : b_q;
  assign smaller = a_larger_q[1] ? b_q : a_q;
  assign exp_diff = a_larger_q[2] ? diff_ab_q : diff_ba_q;

  // Only the all-zero word is zero, but any word with exponent 0 reads as zero
  assign big_mant = (larger.exp != '0) ? {1'b1, larger.frac} : '0;
  assign small_mant = (smaller.exp != '0) ? {1'b1, smaller.frac} : '0;
  assign shift = (exp_diff > FP_EXP_W'(ALIGN_W)) ? SHIFT_W'(ALIGN_W) : SHIFT_W'(exp_diff);
  assign shifted = {small_mant, ALIGN_W'(0)} >> shift;

  always_ff @(posedge clk_i) begin
    big_ext_q <= {big_mant, 3'b000};
    small_ext_q <= {shifted[WIDE_W-1-:ALIGN_W], |shifted[MANT_W-1:0]}
        ^ {OPND_W{larger.sign ^ smaller.sign}};
    subtract_q <= larger.sign ^ smaller.sign;
    sign_q <= larger.sign;
    big_exp_q <= larger.exp;
  end

  // Stage 3: add, or subtract with the smaller significand inverted in stage 2
  sum_t sum_q;
  logic sign_2_q;
  logic [FP_EXP_W-1:0] big_exp_2_q;

  always_ff @(posedge clk_i) begin
    sum_q <= prefix_add(SUM_W'(big_ext_q), {subtract_q, small_ext_q}, subtract_q);
    sign_2_q <= sign_q;
    big_exp_2_q <= big_exp_q;
  end

  // Stage 4: normalize
  logic [LZC_W-1:0] lead_zeros;
  sum_t norm;
  mant_t norm_mant_q;
  logic norm_round_q;
  logic norm_sticky_q;
  logic norm_zero_q;
  logic sign_3_q;
  xexp_t norm_exp_q;

  fbk_fp_lzc #(
      .W(SUM_W)
  ) u_lzc (
      .value_i(sum_q),
      .count_o(lead_zeros)
  );

  assign norm = sum_q << lead_zeros;

  // The sum has one integer bit above the larger operand's leading one
  always_ff @(posedge clk_i) begin
    norm_mant_q <= norm[SUM_W-1-:MANT_W];
    norm_round_q <= norm[SUM_W-1-MANT_W];
    norm_sticky_q <= |norm[SUM_W-2-MANT_W:0];
    norm_zero_q <= lead_zeros == LZC_W'(SUM_W);
    sign_3_q <= sign_2_q;
    norm_exp_q <= xexp_t'(big_exp_2_q) + xexp_t'(1) - xexp_t'(lead_zeros);
  end

  // Stage 5: round
  fbk_fp_round #(
      .XEXP_W(XEXP_W)
  ) u_round (
      .clk_i   (clk_i),
      .valid_i (valid_q[3]),
      .sign_i  (sign_3_q),
      .exp_i   (norm_exp_q),
      .mant_i  (norm_mant_q),
      .round_i (norm_round_q),
      .sticky_i(norm_sticky_q),
      .zero_i  (norm_zero_q),
      .r_o     (sum_o),
      .ovf_o   (ovf_o)
  );

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown({sum_o, ovf_o}))
  `FBK_ASSERT(a_normalized, valid_q[3] && !norm_zero_q |-> norm_mant_q[MANT_W-1])
  `FBK_ASSERT(a_zero_word, valid_o && sum_o.exp == '0 |-> sum_o == FP_ZERO)
  `FBK_ASSERT(a_ovf_max, valid_o && ovf_o |-> sum_o.exp == FP_MAX.exp && sum_o.frac == FP_MAX.frac)
  `FBK_COVER(c_cancel, valid_q[3] && norm_zero_q)
  `FBK_COVER(c_saturate, valid_o && ovf_o)

endmodule
