// Correctly rounded square root. The significand, doubled for an even
// exponent, is X in [1, 4). Two tangent-line seeds from 256-entry tables give
// s0 ~ sqrt(X) and y0 ~ 1/sqrt(X) to about 18 bits, and one correction
// s1 = s0 + (X - s0^2) y0 / 2 brings s0 to well below one unit of the
// result's half ulp. The estimate minus one unit is a candidate c at most
// three units below sqrt(X) 2^F, and the exact remainder X 2^(2F) - c^2
// compared with (c + k)^2 - c^2 for k = 1 .. 3 gives the integer part, from
// which the rounded significand follows. Ties cannot occur.
module fbk_fp_sqrt
  import fbk_apc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  fp_t  a_i,
    output logic valid_o,
    output fp_t  r_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  localparam int unsigned STAGES = 14;

  // Seeds: value and slope at the middle of segment idx of m, for X = m and X = 2m
  localparam int unsigned IDX_W = 7;
  localparam int unsigned SEGMENTS = 1 << IDX_W;
  localparam int unsigned TABLE_W = IDX_W + 1;
  localparam int unsigned ENTRIES = 1 << TABLE_W;
  localparam int unsigned DIFF_W = 12;  // m - c in units of 2^-19
  localparam int unsigned SEED_FRAC = 22;
  localparam int unsigned ROOT_W = SEED_FRAC + 1;  // s0 below 2
  localparam int unsigned INV_W = SEED_FRAC;  // y0 below 1
  localparam int unsigned SLOPE_W = 12;
  localparam int unsigned ROOT_SLOPE_SHIFT = 9;  // 2^-12 times 2^-19 to 2^-22
  localparam int unsigned INV_SLOPE_SHIFT = 10;  // 2^-13 times 2^-19 to 2^-22
  localparam int unsigned SLOPE_PROD_W = SLOPE_W + DIFF_W;
  localparam int unsigned SLOPE_GROUP_W = 16;

  // X - s0^2 in units of 2^-(2 SEED_FRAC), kept modulo 2^DIFF_SQ_W, then
  // truncated to units of 2^-(MANT_W + 6)
  localparam int unsigned X_W = MANT_W + 2;
  localparam int unsigned SQ_FRAC = 2 * SEED_FRAC;
  localparam int unsigned DIFF_SQ_W = 34;
  localparam int unsigned RES_FRAC = MANT_W + 6;
  localparam int unsigned RES_W = DIFF_SQ_W - (SQ_FRAC - RES_FRAC);
  localparam int unsigned P2_W = RES_W + INV_W;
  // s1 in units of 2^-(MANT_W + 4); the half of the correction is one more shift
  localparam int unsigned S1_FRAC = MANT_W + 4;
  localparam int unsigned S1_W = S1_FRAC + 2;
  localparam int unsigned CORR_SHIFT = RES_FRAC + SEED_FRAC - S1_FRAC + 1;
  localparam int unsigned CAND_W = MANT_W + 1;

  // Remainder check modulo 2^REM_W
  localparam int unsigned REM_W = MANT_W + 6;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [REM_W-1:0] rem_t;

  if (FP_SQRT_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_sqrt has %0d stages", STAGES);
  end

  function automatic longint unsigned isqrt(input longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int b = 30; b >= 0; b--) begin
      trial = root | (64'd1 << b);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // round(sqrt(num / den)), to within one
  function automatic longint unsigned round_sqrt(input longint unsigned num,
                                                 input longint unsigned den);
    return (isqrt((num << 2) / den) + 1) >> 1;
  endfunction

  // Entry e: segment middle c = q / 256 with q = 257 + 2 (e mod 128), and
  // X = 2m above entry 127, where Xc = q / 128 and the slopes take dX = 2 dm
  function automatic longint unsigned middle(input int unsigned entry);
    int unsigned segment;
    segment = entry % SEGMENTS;
    return longint'(2 * SEGMENTS + 1 + 2 * segment);
  endfunction

  function automatic longint unsigned root_value(input int unsigned entry);
    longint unsigned q;
    q = middle(entry);
    return (entry < SEGMENTS) ? round_sqrt(q << 36, 1) : round_sqrt(q << 37, 1);
  endfunction

  function automatic longint unsigned root_slope(input int unsigned entry);
    longint unsigned q;
    q = middle(entry);
    return (entry < SEGMENTS) ? round_sqrt(64'd1 << 30, q) : round_sqrt(64'd1 << 31, q);
  endfunction

  function automatic longint unsigned inv_value(input int unsigned entry);
    longint unsigned q;
    q = middle(entry);
    return (entry < SEGMENTS) ? round_sqrt(64'd1 << 52, q) : round_sqrt(64'd1 << 51, q);
  endfunction

  function automatic longint unsigned inv_slope(input int unsigned entry);
    longint unsigned q;
    q = middle(entry);
    return (entry < SEGMENTS) ? round_sqrt(
        64'd1 << 48, q * q * q
    ) : round_sqrt(
        64'd1 << 47, q * q * q
    );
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

  // Stage 1: operand fields, kept beside the datapath by stage. A negative
  // operand gives zero like a zero one.
  logic                 zero_q   [1:STAGES-1];
  logic  [FP_EXP_W-1:0] exp_q    [1:STAGES-1];
  logic  [     X_W-1:0] x_q      [1:STAGES-1];
  logic                 double_q;
  mant_t                mant_q;

  always_ff @(posedge clk_i) begin
    zero_q[1] <= a_i.exp == '0 || a_i.sign;
    exp_q[1]  <= FP_EXP_W'((9'(a_i.exp) + 9'(FP_BIAS)) >> 1);
    x_q[1]    <= a_i.exp[0] ? {1'b0, 1'b1, a_i.frac, 1'b0} : {1'b1, a_i.frac, 2'b00};
    double_q  <= !a_i.exp[0];
    mant_q    <= {1'b1, a_i.frac};
    for (int unsigned s = 2; s < STAGES; s++) begin
      zero_q[s] <= zero_q[s-1];
      exp_q[s]  <= exp_q[s-1];
    end
    for (int unsigned s = 2; s < STAGES; s++) x_q[s] <= x_q[s-1];
  end

  // Stage 2: seed tables
  logic [ ROOT_W-1:0] root_values[ENTRIES];
  logic [SLOPE_W-1:0] root_slopes[ENTRIES];
  logic [  INV_W-1:0] inv_values [ENTRIES];
  logic [SLOPE_W-1:0] inv_slopes [ENTRIES];

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_seed
    assign root_values[entry] = ROOT_W'(root_value(entry));
    assign root_slopes[entry] = SLOPE_W'(root_slope(entry));
    assign inv_values[entry]  = INV_W'(inv_value(entry));
    assign inv_slopes[entry]  = SLOPE_W'(inv_slope(entry));
  end

  logic [TABLE_W-1:0] entry;
  logic [ ROOT_W-1:0] root_value_q [2:3];
  logic [  INV_W-1:0] inv_value_q  [2:3];
  logic [SLOPE_W-1:0] root_slope_q;
  logic [SLOPE_W-1:0] inv_slope_q;
  // The offset in one copy for each slope product
  logic [ DIFF_W-1:0] root_diff_q;
  logic [ DIFF_W-1:0] inv_diff_q;

  assign entry = {double_q, mant_q[MANT_W-2-:IDX_W]};

  always_ff @(posedge clk_i) begin
    root_value_q[2] <= root_values[entry];
    root_slope_q <= root_slopes[entry];
    inv_value_q[2] <= inv_values[entry];
    inv_slope_q <= inv_slopes[entry];
  end

  // Bits below the index, less half a segment. Keep stops synthesis from
  // joining the copies again.
  (* keep *)
  always_ff @(posedge clk_i) begin
    root_diff_q <= {~mant_q[MANT_W-2-IDX_W], mant_q[MANT_W-3-IDX_W-:DIFF_W-1]};
    inv_diff_q  <= {~mant_q[MANT_W-2-IDX_W], mant_q[MANT_W-3-IDX_W-:DIFF_W-1]};
  end

  // Stage 3: slopes times offset
  logic [SLOPE_PROD_W-1:0] root_sum;
  logic [SLOPE_PROD_W-1:0] root_carry;
  logic [SLOPE_PROD_W-1:0] root_prod;
  logic [SLOPE_PROD_W-1:0] inv_sum;
  logic [SLOPE_PROD_W-1:0] inv_carry;
  logic [SLOPE_PROD_W-1:0] inv_prod;
  logic signed [SLOPE_PROD_W-1:0] root_prod_q;
  logic signed [SLOPE_PROD_W-1:0] inv_prod_q;

  fbk_fp_product_array #(
      .A_W     (SLOPE_W),
      .B_W     (DIFF_W),
      .B_SIGNED(1'b1),
      .GROUP_W (SLOPE_GROUP_W)
  ) u_root_array (
      .a_i    (root_slope_q),
      .b_i    (root_diff_q),
      .sum_o  (root_sum),
      .carry_o(root_carry)
  );

  fbk_fp_prefix_add #(
      .W(SLOPE_PROD_W)
  ) u_root_add (
      .x_i  (root_sum),
      .y_i  (root_carry),
      .sum_o(root_prod)
  );

  fbk_fp_product_array #(
      .A_W     (SLOPE_W),
      .B_W     (DIFF_W),
      .B_SIGNED(1'b1),
      .GROUP_W (SLOPE_GROUP_W)
  ) u_inv_array (
      .a_i    (inv_slope_q),
      .b_i    (inv_diff_q),
      .sum_o  (inv_sum),
      .carry_o(inv_carry)
  );

  fbk_fp_prefix_add #(
      .W(SLOPE_PROD_W)
  ) u_inv_add (
      .x_i  (inv_sum),
      .y_i  (inv_carry),
      .sum_o(inv_prod)
  );

  always_ff @(posedge clk_i) begin
    root_prod_q <= root_prod;
    inv_prod_q <= inv_prod;
    root_value_q[3] <= root_value_q[2];
    inv_value_q[3] <= inv_value_q[2];
  end

  // Stage 4: seeds s0 and y0
  logic signed [ROOT_W:0] root_q[4:9];
  logic signed [ INV_W:0] inv_q [4:7];

  always_ff @(posedge clk_i) begin
    root_q[4] <= $signed({1'b0, root_value_q[3]}) + (ROOT_W + 1)'(root_prod_q >>> ROOT_SLOPE_SHIFT);
    inv_q[4] <= $signed({1'b0, inv_value_q[3]}) - (INV_W + 1)'(inv_prod_q >>> INV_SLOPE_SHIFT);
    for (int unsigned s = 5; s <= 7; s++) inv_q[s] <= inv_q[s-1];
    for (int unsigned s = 5; s <= 9; s++) root_q[s] <= root_q[s-1];
  end

  // Stages 5 to 7: s0^2 modulo 2^DIFF_SQ_W. The seeds s0 and y0 are
  // positive, so their sign bits are left out of the products.
  logic [DIFF_SQ_W-1:0] p1;

  fbk_fp_product #(
      .A_W(ROOT_W),
      .B_W(ROOT_W),
      .P_W(DIFF_SQ_W)
  ) u_mul_square (
      .clk_i(clk_i),
      .a_i  (root_q[4][ROOT_W-1:0]),
      .b_i  (root_q[4][ROOT_W-1:0]),
      .p_o  (p1)
  );

  // Stages 8 to 10: (X - s0^2) y0. The difference is small, so its top bits
  // are dropped, and so are the bits below the residual's unit.
  logic [DIFF_SQ_W-1:0] x_scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIFF_SQ_W-1:0] diff_sq;
  logic signed [P2_W-1:0] p2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RES_W-1:0] residual;

  assign x_scaled = DIFF_SQ_W'(x_q[7]) << (SQ_FRAC - MANT_W);
  assign diff_sq  = x_scaled - p1;
  assign residual = diff_sq[DIFF_SQ_W-1-:RES_W];

  fbk_fp_product #(
      .A_W     (RES_W),
      .B_W     (INV_W),
      .A_SIGNED(1'b1),
      .P_W     (P2_W)
  ) u_mul_correct (
      .clk_i(clk_i),
      .a_i  (residual),
      .b_i  (inv_q[7][INV_W-1:0]),
      .p_o  (p2)
  );

  // s0 in units of 2^-S1_FRAC less one unit of the candidate, ready for the correction
  logic signed [S1_W-1:0] base_q;

  always_ff @(posedge clk_i) begin
    base_q <= (S1_W'(root_q[9]) <<< (S1_FRAC - SEED_FRAC)) - S1_W'(1 << (S1_FRAC - MANT_W));
  end

  // Stages 11 to 13: c^2 modulo 2^REM_W
  logic signed [S1_W-1:0] estimate;
  logic [CAND_W-1:0] cand;
  rem_t p3_low;

  fbk_fp_prefix_add #(
      .W(S1_W)
  ) u_estimate_add (
      .x_i  (base_q),
      .y_i  (S1_W'(p2 >>> CORR_SHIFT)),
      .sum_o(estimate)
  );
  assign cand = CAND_W'(estimate >>> (S1_FRAC - MANT_W));

  fbk_fp_product #(
      .A_W(CAND_W),
      .B_W(CAND_W),
      .P_W(REM_W)
  ) u_mul_check (
      .clk_i(clk_i),
      .a_i  (cand),
      .b_i  (cand),
      .p_o  (p3_low)
  );

  // Bounds (c + k)^2 - c^2 - 1 for k = 1 .. 3, then less X 2^(2F) modulo
  // 2^REM_W, which has only its bits from MANT_W up. Also the rounded
  // significands for an integer part of c to c + 3.
  logic [CAND_W-1:0] cand_q;
  rem_t x_high;
  rem_t bound_1_q[12:13];
  rem_t bound_2_q[12:13];
  rem_t bound_3_q[12:13];
  mant_t half_q[12:13];
  mant_t half_1_q[12:13];
  mant_t half_2_q[12:13];
  logic cand_odd_q[12:13];

  assign x_high = rem_t'(x_q[12]) << MANT_W;

  // 6c + 8 as one 3:2 compression and a prefix add, because two ripple adds
  // in series miss the cycle at F = 32
  rem_t bound_3_sum;
  rem_t bound_3_carry;
  rem_t bound_3;

  assign bound_3_sum = (rem_t'(cand_q) << 2) ^ (rem_t'(cand_q) << 1) ^ rem_t'(8);
  assign bound_3_carry = (((rem_t'(cand_q) << 2) & (rem_t'(cand_q) << 1))
      | (((rem_t'(cand_q) << 2) | (rem_t'(cand_q) << 1)) & rem_t'(8))) << 1;

  fbk_fp_prefix_add #(
      .W(REM_W)
  ) u_bound_3_add (
      .x_i  (bound_3_sum),
      .y_i  (bound_3_carry),
      .sum_o(bound_3)
  );

  always_ff @(posedge clk_i) begin
    cand_q <= cand;
    bound_1_q[12] <= rem_t'(cand_q) << 1;
    bound_2_q[12] <= (rem_t'(cand_q) << 2) + rem_t'(3);
    bound_3_q[12] <= bound_3;
    half_q[12] <= MANT_W'(cand_q >> 1);
    half_1_q[12] <= MANT_W'(cand_q >> 1) + mant_t'(1);
    half_2_q[12] <= MANT_W'(cand_q >> 1) + mant_t'(2);
    cand_odd_q[12] <= cand_q[0];
    bound_1_q[13] <= bound_1_q[12] - x_high;
    bound_2_q[13] <= bound_2_q[12] - x_high;
    bound_3_q[13] <= bound_3_q[12] - x_high;
    half_q[13] <= half_q[12];
    half_1_q[13] <= half_1_q[12];
    half_2_q[13] <= half_2_q[12];
    cand_odd_q[13] <= cand_odd_q[12];
  end

  // Stage 14: the remainder R = X 2^(2F) - c^2 against (c + k)^2 - c^2,
  // read from the sign of c^2 + bound_k, picks the significand
  rem_t  less_1;
  rem_t  less_2;
  rem_t  less_3;
  logic  at_least_1;
  logic  at_least_2;
  logic  at_least_3;
  mant_t root_mant;
  fp_t   result;

  assign less_1 = p3_low + bound_1_q[13];
  assign less_2 = p3_low + bound_2_q[13];
  assign less_3 = p3_low + bound_3_q[13];
  assign at_least_1 = less_1[REM_W-1];
  assign at_least_2 = less_2[REM_W-1];
  assign at_least_3 = less_3[REM_W-1];

  always_comb begin
    if (cand_odd_q[13]) begin
      root_mant = at_least_2 ? half_2_q[13] : half_1_q[13];
    end else if (at_least_3) begin
      root_mant = half_2_q[13];
    end else begin
      root_mant = at_least_1 ? half_1_q[13] : half_q[13];
    end

    result.sign = 1'b0;
    result.exp  = exp_q[13];
    result.frac = root_mant[FP_FRAC_W-1:0];
    if (zero_q[13]) result = FP_ZERO;
  end

  always_ff @(posedge clk_i) begin
    r_o <= result;
  end

  // Assertions
`ifdef FBK_ASSERTIONS_ON
  // c^2 - X 2^(2F) and (c + 4)^2 - 1 - X 2^(2F), modulo 2^REM_W
  rem_t cand_check;
  rem_t below_c;
  rem_t below_top;

  assign cand_check = rem_t'({half_q[13], cand_odd_q[13]});
  assign below_c = p3_low - (rem_t'(x_q[13]) << MANT_W);
  assign below_top = below_c + (cand_check << 3) + rem_t'(15);
`endif

  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown(r_o))
  `FBK_ASSERT(a_seeds_positive, valid_q[3] |-> !root_q[4][ROOT_W] && !inv_q[4][INV_W])
  `FBK_ASSERT(a_normalized, valid_q[12] && !zero_q[13] |-> root_mant[MANT_W-1])
  `FBK_ASSERT(
      a_window,
      valid_q[12] && !zero_q[13] |-> (below_c == '0 || below_c[REM_W-1]) && !below_top[REM_W-1])
  `FBK_ASSERT(a_zero_word, valid_o && r_o.exp == '0 |-> r_o == FP_ZERO)
  `FBK_COVER(c_window_top, valid_q[12] && at_least_3)

endmodule
