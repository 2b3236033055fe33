// Partial-product array of a b reduced to a sum and a carry word, with no
// carry chain, of which the low P_W bits are kept. A signed operand takes
// Baugh-Wooley rows: a bit p of weight -2^k enters as ~p, and the -2^k of
// every such bit is summed into one constant row.
module fbk_fp_product_array #(
    parameter int unsigned A_W      = 24,
    parameter int unsigned B_W      = 24,
    parameter bit          A_SIGNED = 1'b0,
    parameter bit          B_SIGNED = 1'b0,
    parameter int unsigned P_W      = A_W + B_W,
    // Copies of the operands, a_i in A_COPIES for groups of GROUP_W rows and
    // b_i in B_COPIES for groups of GROUP_W columns
    parameter int unsigned GROUP_W  = 8,
    parameter int unsigned A_COPIES = 1,
    parameter int unsigned B_COPIES = 1
) (
    input  logic [A_COPIES-1:0][A_W-1:0] a_i,
    input  logic [B_COPIES-1:0][B_W-1:0] b_i,
    output logic [     P_W-1:0]          sum_o,
    output logic [     P_W-1:0]          carry_o
);

  localparam bit HAS_CONST = A_SIGNED || B_SIGNED;
  localparam int unsigned TERMS = B_W + int'(HAS_CONST);

  typedef logic [P_W-1:0] word_t;

  if (P_W > A_W + B_W) begin : g_width_check
    $error("fbk_fp_product_array keeps at most A_W + B_W bits");
  end

  if (A_COPIES * GROUP_W < B_W || B_COPIES * GROUP_W < A_W) begin : g_copies_check
    $error("fbk_fp_product_array needs more operand copies");
  end

  function automatic bit negative(input int unsigned i, input int unsigned j);
    return (A_SIGNED && j == A_W - 1) != (B_SIGNED && i == B_W - 1);
  endfunction

  function automatic word_t const_row();
    word_t row;
    row = '0;
    for (int unsigned i = 0; i < B_W; i++) begin
      for (int unsigned j = 0; j < A_W; j++) begin
        if (i + j < P_W && negative(i, j)) row = row - (word_t'(1) << (i + j));
      end
    end
    return row;
  endfunction

  localparam word_t CONST_ROW = const_row();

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

  localparam int unsigned CSA_ROUNDS = csa_rounds(TERMS);

  // Row i is a b_i[i], then rounds of 3:2 compression
  always_comb begin
    word_t terms[TERMS];
    word_t next[TERMS];
    logic [A_W-1:0] row_bits;
    int unsigned count;

    for (int unsigned i = 0; i < B_W; i++) begin
      for (int unsigned j = 0; j < A_W; j++) begin
        row_bits[j] = (a_i[i/GROUP_W][j] & b_i[j/GROUP_W][i]) ^ negative(i, j);
      end
      terms[i] = word_t'(row_bits) << i;
    end
    if (HAS_CONST) terms[TERMS-1] = CONST_ROW;
    next = terms;

    /* verilator lint_off UNSIGNED */
    for (int unsigned r = 0; r < CSA_ROUNDS; r++) begin
      count = csa_terms(TERMS, r);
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

    sum_o   = terms[0];
    carry_o = terms[1];
  end

endmodule
