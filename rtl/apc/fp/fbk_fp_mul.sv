// Floating-point multiplier. The significand product is formed while the
// exponent sum and the sign wait beside it: operand registers, a carry-save
// array that ends in a sum and a carry word, and a sectioned add of the two
// whose carries between sections are passed in the fourth stage. That stage
// then picks the product's top bits by its leading one and gathers the round
// and sticky bits, and the fifth rounds.
module fbk_fp_mul
  import fbk_apc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  fp_t  a_i,
    input  fp_t  b_i,
    output logic valid_o,
    output fp_t  prod_o,
    output logic ovf_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned XEXP_W = FP_EXP_W + 3;
  localparam int unsigned STAGES = MUL_STAGES + 2;

  // Operand copies and adder sections
  localparam int unsigned ROW_GROUP_W = 8;
  localparam int unsigned OPND_COPIES = (MANT_W + ROW_GROUP_W - 1) / ROW_GROUP_W;
  localparam int unsigned SECTION_W = 12;
  localparam int unsigned SECTIONS = (PROD_W + SECTION_W - 1) / SECTION_W;
  localparam int unsigned PAD_W = SECTIONS * SECTION_W;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [PAD_W-1:0] pad_t;
  typedef logic [SECTION_W:0] section_t;
  typedef logic signed [XEXP_W-1:0] xexp_t;

  // Terms left after n rounds of 3:2 compression
  function automatic int unsigned csa_terms(input int unsigned terms, input int unsigned rounds);
    int unsigned left;
    left = terms;
    for (int unsigned r = 0; r < rounds; r++) left = left - left / 3;
    return left;
  endfunction

  function automatic int unsigned csa_rounds(input int unsigned terms);
    int unsigned rounds;
    rounds = 0;
    while (csa_terms(terms, rounds) > 2) rounds++;
    return rounds;
  endfunction

  localparam int unsigned CSA_ROUNDS = csa_rounds(MANT_W);

  if (FP_MUL_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_mul has %0d stages", STAGES);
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

  // Stage 1: significand registers. Each operand is held in OPND_COPIES
  // copies, one per group of partial-product rows (a) or columns (b), to
  // keep the fan-out of a register bit into the array near ROW_GROUP_W.
  // Keep stops synthesis from joining the copies again.
  mant_t mant_a;
  mant_t mant_b;
  mant_t mant_a_q[OPND_COPIES];
  mant_t mant_b_q[OPND_COPIES];

  assign mant_a = {a_i.exp != '0, a_i.frac};
  assign mant_b = {b_i.exp != '0, b_i.frac};

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < OPND_COPIES; k++) begin
      mant_a_q[k] <= mant_a;
      mant_b_q[k] <= mant_b;
    end
  end

  // Stage 2: partial products, reduced to a sum and a carry word by rounds
  // of 3:2 compression. No carry propagates in this stage.
  prod_t save_sum_d;
  prod_t save_carry_d;
  prod_t save_sum_q;
  prod_t save_carry_q;

  always_comb begin
    prod_t terms[MANT_W];
    prod_t next[MANT_W];
    mant_t row_bits;
    int unsigned count;

    for (int unsigned i = 0; i < MANT_W; i++) begin
      for (int unsigned j = 0; j < MANT_W; j++) begin
        row_bits[j] = mant_a_q[i/ROW_GROUP_W][j] & mant_b_q[j/ROW_GROUP_W][i];
      end
      terms[i] = prod_t'(row_bits) << i;
    end
    next = terms;

    /* verilator lint_off UNSIGNED */
    for (int unsigned r = 0; r < CSA_ROUNDS; r++) begin
      count = csa_terms(MANT_W, r);
      for (int unsigned g = 0; g < count / 3; g++) begin
        next[2*g] = terms[3*g] ^ terms[3*g+1] ^ terms[3*g+2];
        next[2*g+1] = ((terms[3*g] & terms[3*g+1]) | (terms[3*g] & terms[3*g+2])
            | (terms[3*g+1] & terms[3*g+2])) << 1;
      end
      for (int unsigned k = 3 * (count / 3); k < count; k++) begin
        next[k-count/3] = terms[k];
      end
      terms = next;
    end
    /* verilator lint_on UNSIGNED */

    save_sum_d   = terms[0];
    save_carry_d = terms[1];
  end

  always_ff @(posedge clk_i) begin
    save_sum_q   <= save_sum_d;
    save_carry_q <= save_carry_d;
  end

  // Stage 3: every section of the two words added for a carry in of 0 and
  // of 1. The carries between sections are resolved in stage 4, because in
  // one stage synthesis folds the two adds back into one ripple chain.
  pad_t save_sum_pad;
  pad_t save_carry_pad;
  section_t section_plain_q[SECTIONS];
  section_t section_plus_q[SECTIONS];

  assign save_sum_pad   = pad_t'(save_sum_q);
  assign save_carry_pad = pad_t'(save_carry_q);

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < SECTIONS; k++) begin
      section_plain_q[k] <= section_t'(save_sum_pad[k*SECTION_W+:SECTION_W])
          + section_t'(save_carry_pad[k*SECTION_W+:SECTION_W]);
      section_plus_q[k] <= section_t'(save_sum_pad[k*SECTION_W+:SECTION_W])
          + section_t'(save_carry_pad[k*SECTION_W+:SECTION_W]) + section_t'(1);
    end
  end

  // Exponent, sign and zero flag beside the multiplier
  logic sign_q[MUL_STAGES];
  logic zero_q[MUL_STAGES];
  xexp_t exp_q[MUL_STAGES];
  xexp_t exp_inc_q;

  always_ff @(posedge clk_i) begin
    sign_q[0] <= a_i.sign ^ b_i.sign;
    zero_q[0] <= a_i.exp == '0 || b_i.exp == '0;
    exp_q[0]  <= xexp_t'(a_i.exp) + xexp_t'(b_i.exp) - xexp_t'(FP_BIAS);
    for (int unsigned s = 1; s < MUL_STAGES; s++) begin
      sign_q[s] <= sign_q[s-1];
      zero_q[s] <= zero_q[s-1];
      exp_q[s]  <= exp_q[s-1];
    end
    exp_inc_q <= exp_q[MUL_STAGES-2] + xexp_t'(1);
  end

  // Stage 4: carries between the sections, then normalize. The product of
  // two significands stays below 2^PROD_W, and it lies in [1, 4).
  // The last section can reach past the product, whose top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  pad_t  prod_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  prod_t prod;
  logic  carry;
  mant_t norm_mant_q;
  logic  norm_round_q;
  logic  norm_sticky_q;
  logic  norm_zero_q;
  logic  norm_sign_q;
  xexp_t norm_exp_q;

  always_comb begin
    logic section_carry;
    section_carry = 1'b0;
    for (int unsigned k = 0; k < SECTIONS; k++) begin
      prod_pad[k*SECTION_W+:SECTION_W] = section_carry ? section_plus_q[k][SECTION_W-1:0]
          : section_plain_q[k][SECTION_W-1:0];
      section_carry = section_carry ? section_plus_q[k][SECTION_W] : section_plain_q[k][SECTION_W];
    end
  end

  assign prod  = prod_pad[PROD_W-1:0];
  assign carry = prod[2*MANT_W-1];

  always_ff @(posedge clk_i) begin
    if (carry) begin
      norm_mant_q   <= prod[2*MANT_W-1-:MANT_W];
      norm_round_q  <= prod[MANT_W-1];
      norm_sticky_q <= |prod[MANT_W-2:0];
    end else begin
      norm_mant_q   <= prod[2*MANT_W-2-:MANT_W];
      norm_round_q  <= prod[MANT_W-2];
      norm_sticky_q <= |prod[MANT_W-3:0];
    end
    norm_exp_q  <= carry ? exp_inc_q : exp_q[MUL_STAGES-1];
    norm_zero_q <= zero_q[MUL_STAGES-1];
    norm_sign_q <= sign_q[MUL_STAGES-1];
  end

  // Stage 5: round
  fbk_fp_round #(
      .XEXP_W(XEXP_W)
  ) u_round (
      .clk_i   (clk_i),
      .valid_i (valid_q[3]),
      .sign_i  (norm_sign_q),
      .exp_i   (norm_exp_q),
      .mant_i  (norm_mant_q),
      .round_i (norm_round_q),
      .sticky_i(norm_sticky_q),
      .zero_i  (norm_zero_q),
      .r_o     (prod_o),
      .ovf_o   (ovf_o)
  );

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown({prod_o, ovf_o}))
  `FBK_ASSERT(a_normalized, valid_q[3] && !norm_zero_q |-> norm_mant_q[MANT_W-1])
  `FBK_ASSERT(a_zero_word, valid_o && prod_o.exp == '0 |-> prod_o == FP_ZERO)
  `FBK_ASSERT(a_ovf_max,
              valid_o && ovf_o |-> prod_o.exp == FP_MAX.exp && prod_o.frac == FP_MAX.frac)
  `FBK_COVER(c_saturate, valid_o && ovf_o)
  `FBK_COVER(c_flush, valid_q[3] && !norm_zero_q && norm_exp_q < xexp_t'(1))

endmodule
