// Exact pipelined complex product. Four pipelined multipliers feed two sums
// that are split into a low and a high half over two stages, so no add
// wider than half the result sits in one cycle.
`include "fbk_assert.svh"

module fbk_cmul #(
    parameter int unsigned X_W = 29,
    parameter int unsigned Y_W = 24,
    parameter int unsigned MUL_STAGES = 3,
    localparam int unsigned P_W = X_W + Y_W + 1
) (
    input  logic                  clk_i,
    input  logic                  en_i,
    input  logic signed [X_W-1:0] x_re_i,
    input  logic signed [X_W-1:0] x_im_i,
    input  logic signed [Y_W-1:0] y_re_i,
    input  logic signed [Y_W-1:0] y_im_i,
    output logic signed [P_W-1:0] p_re_o,
    output logic signed [P_W-1:0] p_im_o
);

  localparam int unsigned M_W = X_W + Y_W;
  localparam int unsigned LO_W = P_W / 2;
  localparam int unsigned HI_W = P_W - LO_W;

  logic signed [M_W-1:0] re_re;
  logic signed [M_W-1:0] im_im;
  logic signed [M_W-1:0] re_im;
  logic signed [M_W-1:0] im_re;

  fbk_mul #(
      .A_W   (X_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES)
  ) u_mul_rr (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (x_re_i),
      .b_i  (y_re_i),
      .p_o  (re_re)
  );

  fbk_mul #(
      .A_W   (X_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ii (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (x_im_i),
      .b_i  (y_im_i),
      .p_o  (im_im)
  );

  fbk_mul #(
      .A_W   (X_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ri (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (x_re_i),
      .b_i  (y_im_i),
      .p_o  (re_im)
  );

  fbk_mul #(
      .A_W   (X_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ir (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (x_im_i),
      .b_i  (y_re_i),
      .p_o  (im_re)
  );

  // Operands of the two sums. The difference adds the inverted operand and
  // a carry into the low half.
  logic [P_W-1:0] re_a;
  logic [P_W-1:0] re_b;
  logic [P_W-1:0] im_a;
  logic [P_W-1:0] im_b;

  assign re_a = P_W'(re_re);
  assign re_b = ~P_W'(im_im);
  assign im_a = P_W'(re_im);
  assign im_b = P_W'(im_re);

  // Low halves
  logic [  LO_W:0] re_lo_q;
  logic [  LO_W:0] im_lo_q;
  logic [HI_W-1:0] re_a_hi_q;
  logic [HI_W-1:0] re_b_hi_q;
  logic [HI_W-1:0] im_a_hi_q;
  logic [HI_W-1:0] im_b_hi_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_lo_q   <= (LO_W + 1)'(re_a[LO_W-1:0]) + (LO_W + 1)'(re_b[LO_W-1:0]) + 1'b1;
      im_lo_q   <= (LO_W + 1)'(im_a[LO_W-1:0]) + (LO_W + 1)'(im_b[LO_W-1:0]);
      re_a_hi_q <= re_a[P_W-1:LO_W];
      re_b_hi_q <= re_b[P_W-1:LO_W];
      im_a_hi_q <= im_a[P_W-1:LO_W];
      im_b_hi_q <= im_b[P_W-1:LO_W];
    end
  end

  // High halves
  logic [P_W-1:0] re_q;
  logic [P_W-1:0] im_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_q <= {re_a_hi_q + re_b_hi_q + HI_W'(re_lo_q[LO_W]), re_lo_q[LO_W-1:0]};
      im_q <= {im_a_hi_q + im_b_hi_q + HI_W'(im_lo_q[LO_W]), im_lo_q[LO_W-1:0]};
    end
  end

  assign p_re_o = $signed(re_q);
  assign p_im_o = $signed(im_q);

  `FBK_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)

endmodule
