// Correctly rounded reciprocal. A tangent-line seed from a 256-entry table
// gives 1/m to about 17 bits, and one Newton step y0 (2 - m y0) takes it to
// well below one unit of the result's half ulp. The estimate minus one such
// unit is a candidate c at most three units below 2^(2F) / M, and the exact
// remainder 2^(2F) - M c compared with M, 2M and 3M gives the integer part,
// from which the rounded significand follows. Ties cannot occur.
module fbk_fp_recip
  import fbk_apc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  fp_t  a_i,
    output logic valid_o,
    output fp_t  r_o,
    output logic ovf_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  localparam int unsigned STAGES = 14;
  localparam int unsigned XEXP_W = FP_EXP_W + 3;

  // Seed: 1/c - (m - c)/c^2 at the middle c of segment idx
  localparam int unsigned IDX_W = 8;
  localparam int unsigned SEGMENTS = 1 << IDX_W;
  localparam int unsigned DIFF_W = 12;  // m - c in units of 2^-20
  localparam int unsigned SEED_FRAC = 22;
  localparam int unsigned SEED_W = SEED_FRAC + 1;
  localparam int unsigned SLOPE_W = 11;  // 1/c^2 in units of 2^-11
  localparam int unsigned SLOPE_SHIFT = 9;  // product in units of 2^-31
  localparam int unsigned SLOPE_PROD_W = SLOPE_W + DIFF_W;
  localparam int unsigned SLOPE_GROUP_W = 16;

  // Newton step: t = 2 - m y0 with MANT_W + 4 fraction bits. The products
  // keep only the bits that are read.
  localparam int unsigned T_FRAC = MANT_W + 4;
  localparam int unsigned T_W = T_FRAC + 1;
  localparam int unsigned P1_SHIFT = MANT_W - 1 + SEED_FRAC - T_FRAC;
  localparam int unsigned P1_W = P1_SHIFT + T_W;
  // y1 = y0 t in units of 2^-(SEED_FRAC + T_FRAC), candidate in units of 2^-(MANT_W + 1)
  localparam int unsigned Y1_SHIFT = SEED_FRAC + T_FRAC - (MANT_W + 1);
  localparam int unsigned CAND_W = MANT_W + 1;
  localparam int unsigned P2_W = Y1_SHIFT + CAND_W;

  // Remainder check modulo 2^REM_W
  localparam int unsigned REM_W = MANT_W + 3;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic signed [XEXP_W-1:0] xexp_t;
  typedef logic [REM_W-1:0] rem_t;

  if (FP_RECIP_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_recip has %0d stages", STAGES);
  end

  // round(2^31 / (513 + 2 idx)), 1/c with SEED_FRAC fraction bits
  function automatic longint unsigned seed_value(input int unsigned idx);
    longint unsigned den;
    den = longint'(2 * SEGMENTS + 1 + 2 * idx);
    return ((64'd1 << (SEED_FRAC + IDX_W + 2)) / den + 1) >> 1;
  endfunction

  // round(2^29 / (513 + 2 idx)^2), 1/c^2 with SLOPE_W fraction bits
  function automatic longint unsigned seed_slope(input int unsigned idx);
    longint unsigned den;
    den = longint'(2 * SEGMENTS + 1 + 2 * idx);
    return ((64'd1 << (SLOPE_W + 2 * IDX_W + 3)) / (den * den) + 1) >> 1;
  endfunction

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

  // Stage 1: operand fields, kept beside the datapath by stage. 1/m is 1 at
  // m = 1 and in (1/2, 1) above it.
  logic  sign_q[1:STAGES-1];
  logic  zero_q[1:STAGES-1];
  logic  one_q [1:STAGES-1];
  xexp_t exp_q [1:STAGES-1];
  mant_t mant_q[1:STAGES-1];

  always_ff @(posedge clk_i) begin
    sign_q[1] <= a_i.sign;
    zero_q[1] <= a_i.exp == '0;
    one_q[1]  <= a_i.frac == '0;
    exp_q[1]  <= xexp_t'(2 * FP_BIAS - 1) - xexp_t'(a_i.exp) + xexp_t'(a_i.frac == '0);
    mant_q[1] <= {1'b1, a_i.frac};
    for (int unsigned s = 2; s < STAGES; s++) begin
      sign_q[s] <= sign_q[s-1];
      zero_q[s] <= zero_q[s-1];
      one_q[s]  <= one_q[s-1];
      exp_q[s]  <= exp_q[s-1];
      mant_q[s] <= mant_q[s-1];
    end
  end

  // Stage 2: seed table
  logic [ SEED_W-1:0] seed_values[SEGMENTS];
  logic [SLOPE_W-1:0] seed_slopes[SEGMENTS];

  for (genvar idx = 0; idx < SEGMENTS; idx++) begin : g_seed
    assign seed_values[idx] = SEED_W'(seed_value(idx));
    assign seed_slopes[idx] = SLOPE_W'(seed_slope(idx));
  end

  logic [IDX_W-1:0] seed_idx;
  logic [SEED_W-1:0] seed_value_q[2:3];
  logic [SLOPE_W-1:0] seed_slope_q;
  logic signed [DIFF_W-1:0] diff_q;

  assign seed_idx = mant_q[1][MANT_W-2-:IDX_W];

  always_ff @(posedge clk_i) begin
    seed_value_q[2] <= seed_values[seed_idx];
    seed_slope_q <= seed_slopes[seed_idx];
    // Bits below the index, less half a segment
    diff_q <= {~mant_q[1][MANT_W-2-IDX_W], mant_q[1][MANT_W-3-IDX_W-:DIFF_W-1]};
  end

  // Stage 3: slope times offset
  logic [SLOPE_PROD_W-1:0] slope_sum;
  logic [SLOPE_PROD_W-1:0] slope_carry;
  logic [SLOPE_PROD_W-1:0] slope_prod;
  logic signed [SLOPE_PROD_W-1:0] slope_prod_q;

  fbk_fp_product_array #(
      .A_W     (SLOPE_W),
      .B_W     (DIFF_W),
      .B_SIGNED(1'b1),
      .GROUP_W (SLOPE_GROUP_W)
  ) u_slope_array (
      .a_i    (seed_slope_q),
      .b_i    (diff_q),
      .sum_o  (slope_sum),
      .carry_o(slope_carry)
  );

  fbk_fp_prefix_add #(
      .W(SLOPE_PROD_W)
  ) u_slope_add (
      .x_i  (slope_sum),
      .y_i  (slope_carry),
      .sum_o(slope_prod)
  );

  always_ff @(posedge clk_i) begin
    slope_prod_q <= slope_prod;
    seed_value_q[3] <= seed_value_q[2];
  end

  // Stage 4: seed y0
  logic signed [SEED_W:0] seed_q[4:7];

  always_ff @(posedge clk_i) begin
    seed_q[4] <= $signed({1'b0, seed_value_q[3]}) - (SEED_W + 1)'(slope_prod_q >>> SLOPE_SHIFT);
    for (int unsigned s = 5; s <= 7; s++) seed_q[s] <= seed_q[s-1];
  end

  // Stages 5 to 7: m y0. The seed lies in (1/2, 1], so its sign bit is
  // left out of the product. Of p1 and p2 only the top bits are read, the
  // low ones only carry into them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P1_W-1:0] p1;
  logic [P2_W-1:0] p2;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_product #(
      .A_W(MANT_W),
      .B_W(SEED_W),
      .P_W(P1_W)
  ) u_mul_seed (
      .clk_i(clk_i),
      .a_i  (mant_q[4]),
      .b_i  (seed_q[4][SEED_W-1:0]),
      .p_o  (p1)
  );

  // Stages 8 to 10: y1 = y0 (2 - m y0), with m y0 rounded down. 2 - m y0
  // lies in (0, 2), so it is the negation modulo 2^T_W.
  logic [T_W-1:0] t;

  assign t = T_W'(0) - p1[P1_W-1-:T_W];

  fbk_fp_product #(
      .A_W(T_W),
      .B_W(SEED_W),
      .P_W(P2_W)
  ) u_mul_newton (
      .clk_i(clk_i),
      .a_i  (t),
      .b_i  (seed_q[7][SEED_W-1:0]),
      .p_o  (p2)
  );

  // Stages 11 to 13: M c modulo 2^REM_W, with c one unit below the estimate
  logic [CAND_W-1:0] cand;
  rem_t p3_low;

  assign cand = p2[P2_W-1-:CAND_W] - CAND_W'(1);

  fbk_fp_product #(
      .A_W(MANT_W),
      .B_W(CAND_W),
      .P_W(REM_W)
  ) u_mul_check (
      .clk_i(clk_i),
      .a_i  (mant_q[10]),
      .b_i  (cand),
      .p_o  (p3_low)
  );

  // Rounded significands for an integer part of c to c + 3: half of c + 1,
  // c + 2 and c + 3, rounded down. Also 3M for the remainder check.
  logic [CAND_W-1:0] cand_q;
  mant_t half_q[12:13];
  mant_t half_1_q[12:13];
  mant_t half_2_q[12:13];
  logic cand_odd_q[12:13];
  rem_t mant_3_q;

  always_ff @(posedge clk_i) begin
    cand_q <= cand;
    half_q[12] <= MANT_W'(cand_q >> 1);
    half_1_q[12] <= MANT_W'(cand_q >> 1) + mant_t'(1);
    half_2_q[12] <= MANT_W'(cand_q >> 1) + mant_t'(2);
    cand_odd_q[12] <= cand_q[0];
    half_q[13] <= half_q[12];
    half_1_q[13] <= half_1_q[12];
    half_2_q[13] <= half_2_q[12];
    cand_odd_q[13] <= cand_odd_q[12];
    mant_3_q <= rem_t'(mant_q[12]) + (rem_t'(mant_q[12]) << 1);
  end

  // Stage 14: the remainder R = 2^(2F) - M c against M, 2M and 3M. R lies
  // below 4M, so each kM - R fits REM_W bits, and M c + kM is kM - R modulo
  // 2^REM_W. Its sign picks the significand.
  rem_t  less_1;
  rem_t  less_2;
  rem_t  less_3;
  logic  at_least_1;
  logic  at_least_2;
  logic  at_least_3;
  mant_t quotient;
  fp_t   result;

  assign less_1 = p3_low + rem_t'(mant_q[13]);
  assign less_2 = p3_low + (rem_t'(mant_q[13]) << 1);
  assign less_3 = p3_low + mant_3_q;
  assign at_least_1 = less_1[REM_W-1];
  assign at_least_2 = less_2[REM_W-1];
  assign at_least_3 = less_3[REM_W-1];

  always_comb begin
    if (cand_odd_q[13]) begin
      quotient = at_least_2 ? half_2_q[13] : half_1_q[13];
    end else if (at_least_3) begin
      quotient = half_2_q[13];
    end else begin
      quotient = at_least_1 ? half_1_q[13] : half_q[13];
    end

    result.sign = sign_q[13];
    result.exp  = exp_q[13][FP_EXP_W-1:0];
    result.frac = one_q[13] ? '0 : quotient[FP_FRAC_W-1:0];
    if (zero_q[13]) begin
      result = FP_MAX;
    end else if (exp_q[13] < xexp_t'(1)) begin
      result = FP_ZERO;
    end
  end

  always_ff @(posedge clk_i) begin
    r_o   <= result;
    ovf_o <= zero_q[13];
  end

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown({r_o, ovf_o}))
  `FBK_ASSERT(
      a_remainder_window,
      valid_q[12] && !zero_q[13] && !one_q[13] |-> (p3_low == '0 || p3_low[REM_W-1]) && ((p3_low + (rem_t'(mant_q[13]) << 2)) & (rem_t'(1) << (REM_W - 1))) == '0)
  `FBK_ASSERT(a_seed_positive, valid_q[3] |-> !seed_q[4][SEED_W])
  `FBK_ASSERT(a_normalized, valid_q[12] && !zero_q[13] && !one_q[13] |-> quotient[MANT_W-1])
  `FBK_ASSERT(a_zero_word, valid_o && r_o.exp == '0 |-> r_o == FP_ZERO)
  `FBK_COVER(c_flush, valid_o && !ovf_o && r_o == FP_ZERO)
  `FBK_COVER(c_window_top, valid_q[12] && at_least_3)

endmodule
