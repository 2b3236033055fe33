// Pipelined signed multiplier with a latency of STAGES enabled cycles. The
// operands are split into limbs of near-equal width (the top limb signed),
// and the limb products are registered in the second stage. The adder tree
// that sums them takes one level per stage, and the last stage reduces what
// is left to two words with carry-save adders and adds these in two halves
// with a carry select. Spare stages delay the result.
module fbk_mul #(
    parameter  int unsigned A_W    = 16,
    parameter  int unsigned B_W    = 16,
    parameter  int unsigned STAGES = 3,
    localparam int unsigned P_W    = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic                  en_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  `include "fbk_assert.svh"

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned NUM_A = (A_W > LIMB_W + 1) ? (A_W - 2) / LIMB_W + 1 : 1;
  localparam int unsigned NUM_B = (B_W > LIMB_W + 1) ? (B_W - 2) / LIMB_W + 1 : 1;
  // Width of every limb but the top one
  localparam int unsigned A_LIMB_W = (A_W + NUM_A - 1) / NUM_A;
  localparam int unsigned B_LIMB_W = (B_W + NUM_B - 1) / NUM_B;
  localparam int unsigned NUM_PP = NUM_A * NUM_B;
  localparam int unsigned LEVELS = $clog2(NUM_PP);
  localparam int unsigned LIMB_PROD_W = (P_W < A_LIMB_W + B_LIMB_W + 2) ? P_W
      : A_LIMB_W + B_LIMB_W + 2;
  // Pairwise adder levels that get a stage of their own
  localparam int unsigned PAIR_LEVELS = (LEVELS + 2 < STAGES) ? LEVELS : STAGES - 3;
  localparam int unsigned NUM_LEFT = (NUM_PP + (1 << PAIR_LEVELS) - 1) >> PAIR_LEVELS;
  localparam int unsigned DELAY_STAGES = (LEVELS + 2 < STAGES) ? STAGES - 2 - LEVELS : 0;
  localparam int unsigned LOW_W = P_W / 2;
  localparam int unsigned HIGH_W = P_W - LOW_W;

  if (STAGES < 3) begin : g_stages_check
    $error("fbk_mul needs STAGES >= 3");
  end

  typedef logic [P_W-1:0] word_t;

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

  localparam int unsigned CSA_ROUNDS = csa_rounds(NUM_LEFT);

  // x + y with the upper half built twice, for a carry in of 0 and of 1
  function automatic word_t add_halves(input word_t x, input word_t y);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_plain;
    logic [HIGH_W-1:0] high_carry;
    low = (LOW_W + 1)'(x[LOW_W-1:0]) + (LOW_W + 1)'(y[LOW_W-1:0]);
    high_plain = x[P_W-1:LOW_W] + y[P_W-1:LOW_W];
    high_carry = x[P_W-1:LOW_W] + y[P_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
  endfunction

  logic signed [P_W-1:0] partial[NUM_PP];
  logic signed [P_W-1:0] tree_out;

  // Operand registers, one copy of each operand per limb of the other. Keep
  // stops synthesis from joining the copies, or the registers of two
  // multipliers that share an operand, into one register with a large
  // fan-out into the limb products.
  logic signed [A_W-1:0] a_q[NUM_B];
  logic signed [B_W-1:0] b_q[NUM_A];

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned j = 0; j < NUM_B; j++) a_q[j] <= a_i;
      for (int unsigned i = 0; i < NUM_A; i++) b_q[i] <= b_i;
    end
  end

  // Limb products
  for (genvar i = 0; i < NUM_A; i++) begin : g_a
    localparam int unsigned A_LO = i * A_LIMB_W;
    localparam int unsigned A_LEN = (i == NUM_A - 1) ? A_W - A_LO : A_LIMB_W;

    for (genvar j = 0; j < NUM_B; j++) begin : g_b
      localparam int unsigned B_LO = j * B_LIMB_W;
      localparam int unsigned B_LEN = (j == NUM_B - 1) ? B_W - B_LO : B_LIMB_W;
      logic signed [A_LIMB_W:0] limb_a;
      logic signed [B_LIMB_W:0] limb_b;
      logic signed [LIMB_PROD_W-1:0] limb_prod_q;

      if (i == NUM_A - 1) begin : g_a_top
        assign limb_a = (A_LIMB_W + 1)'($signed(a_q[j][A_LO+:A_LEN]));
      end else begin : g_a_low
        assign limb_a = $signed({1'b0, a_q[j][A_LO+:A_LIMB_W]});
      end

      if (j == NUM_B - 1) begin : g_b_top
        assign limb_b = (B_LIMB_W + 1)'($signed(b_q[i][B_LO+:B_LEN]));
      end else begin : g_b_low
        assign limb_b = $signed({1'b0, b_q[i][B_LO+:B_LIMB_W]});
      end

      always_ff @(posedge clk_i) begin
        if (en_i) limb_prod_q <= limb_a * limb_b;
      end

      assign partial[i*NUM_B+j] = P_W'(limb_prod_q) <<< (A_LO + B_LO);
    end
  end

  // Pairwise levels with a stage each
  logic signed [P_W-1:0] left[NUM_LEFT];

  if (PAIR_LEVELS == 0) begin : g_no_pairs
    assign left = partial;
  end else begin : g_pairs
    for (genvar level = 1; level <= PAIR_LEVELS; level++) begin : g_level
      localparam int unsigned N_IN = (NUM_PP + (1 << (level - 1)) - 1) >> (level - 1);
      localparam int unsigned N_OUT = (N_IN + 1) / 2;
      logic signed [P_W-1:0] sum_in[ N_IN];
      logic signed [P_W-1:0] sum_q [N_OUT];

      if (level == 1) begin : g_first
        assign sum_in = partial;
      end else begin : g_next
        assign sum_in = g_level[level-1].sum_q;
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          for (int unsigned k = 0; k < N_OUT; k++) begin
            if (2 * k + 1 < N_IN) sum_q[k] <= sum_in[2*k] + sum_in[2*k+1];
            else sum_q[k] <= sum_in[2*k];
          end
        end
      end
    end

    assign left = g_level[PAIR_LEVELS].sum_q;
  end

  // Last tree stage
  if (NUM_LEFT == 1) begin : g_one_left
    assign tree_out = left[0];
  end else begin : g_reduce
    logic signed [P_W-1:0] sum_d;
    logic signed [P_W-1:0] sum_q;

    always_comb begin
      word_t terms[NUM_LEFT];
      word_t next[NUM_LEFT];
      int unsigned count;

      for (int unsigned k = 0; k < NUM_LEFT; k++) terms[k] = left[k];
      next = terms;

      // 3:2 compression rounds
      /* verilator lint_off UNSIGNED */
      for (int unsigned r = 0; r < CSA_ROUNDS; r++) begin
        count = csa_terms(NUM_LEFT, r);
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

      sum_d = add_halves(terms[0], terms[1]);
    end

    always_ff @(posedge clk_i) begin
      if (en_i) sum_q <= sum_d;
    end

    assign tree_out = sum_q;
  end

  // Spare stages
  if (DELAY_STAGES == 0) begin : g_no_delay
    assign p_o = tree_out;
  end else begin : g_delay
    logic signed [P_W-1:0] delay_q[DELAY_STAGES];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        delay_q[0] <= tree_out;
        for (int unsigned k = 1; k < DELAY_STAGES; k++) delay_q[k] <= delay_q[k-1];
      end
    end

    assign p_o = delay_q[DELAY_STAGES-1];
  end

  `FBK_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)

endmodule
