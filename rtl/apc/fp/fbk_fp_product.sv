// Integer product in three stages, with the low P_W bits of a b on p_o. The
// first stage registers the operands in copies, the second reduces the
// partial-product array to a sum and a carry word, and the third adds the
// two in a prefix tree.
module fbk_fp_product #(
    parameter int unsigned A_W      = 24,
    parameter int unsigned B_W      = 24,
    parameter bit          A_SIGNED = 1'b0,
    parameter bit          B_SIGNED = 1'b0,
    parameter int unsigned P_W      = A_W + B_W
) (
    input  logic           clk_i,
    input  logic [A_W-1:0] a_i,
    input  logic [B_W-1:0] b_i,
    output logic [P_W-1:0] p_o
);

  // One copy of a per group of rows and of b per group of columns keeps the
  // fan-out of an operand bit into the array near GROUP_W
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned A_COPIES = (B_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned B_COPIES = (A_W + GROUP_W - 1) / GROUP_W;

  // Stage 1: operand registers. Keep stops synthesis from joining the
  // copies, or the registers of two products that share an operand, into one
  // register with a large fan-out into the array.
  logic [A_COPIES-1:0][A_W-1:0] a_q;
  logic [B_COPIES-1:0][B_W-1:0] b_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < A_COPIES; k++) a_q[k] <= a_i;
    for (int unsigned k = 0; k < B_COPIES; k++) b_q[k] <= b_i;
  end

  // Stage 2: sum and carry words
  logic [P_W-1:0] save_sum;
  logic [P_W-1:0] save_carry;
  logic [P_W-1:0] save_sum_q;
  logic [P_W-1:0] save_carry_q;

  fbk_fp_product_array #(
      .A_W     (A_W),
      .B_W     (B_W),
      .A_SIGNED(A_SIGNED),
      .B_SIGNED(B_SIGNED),
      .P_W     (P_W),
      .GROUP_W (GROUP_W),
      .A_COPIES(A_COPIES),
      .B_COPIES(B_COPIES)
  ) u_array (
      .a_i    (a_q),
      .b_i    (b_q),
      .sum_o  (save_sum),
      .carry_o(save_carry)
  );

  always_ff @(posedge clk_i) begin
    save_sum_q   <= save_sum;
    save_carry_q <= save_carry;
  end

  // Stage 3: product
  logic [P_W-1:0] prod;
  logic [P_W-1:0] prod_q;

  fbk_fp_prefix_add #(
      .W(P_W)
  ) u_add (
      .x_i  (save_sum_q),
      .y_i  (save_carry_q),
      .sum_o(prod)
  );

  always_ff @(posedge clk_i) begin
    prod_q <= prod;
  end

  assign p_o = prod_q;

endmodule
