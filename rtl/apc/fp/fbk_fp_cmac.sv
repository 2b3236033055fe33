// Complex multiply-accumulate r = c +- a conj(b). Four multipliers form the
// partial products, two adders the real and imaginary parts of a conj(b),
// and two more add them to c or take them from it. The accumulator c joins
// at the second pair of adders, so it is taken FP_MUL_LAT + FP_ADD_LAT cycles
// after the operands.
module fbk_fp_cmac
  import fbk_apc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  logic sub_i,
    input  logic real_i,
    input  cfp_t a_i,
    input  cfp_t b_i,
    input  cfp_t c_i,
    output logic valid_o,
    output cfp_t r_o,
    output logic ovf_o
);

  `include "fbk_assert.svh"

  localparam int unsigned PROD_LAT = FP_MUL_LAT + FP_ADD_LAT;

  // Products
  fp_t re_re;
  fp_t im_im;
  fp_t im_re;
  fp_t re_im;
  logic re_re_ovf;
  logic im_im_ovf;
  logic im_re_ovf;
  logic re_im_ovf;
  logic mul_valid;
  // All four multipliers run in step, one valid is enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] mul_valid_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_mul u_mul_re_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (a_i.re),
      .b_i    (b_i.re),
      .valid_o(mul_valid),
      .prod_o (re_re),
      .ovf_o  (re_re_ovf)
  );

  fbk_fp_mul u_mul_im_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (a_i.im),
      .b_i    (b_i.im),
      .valid_o(mul_valid_unused[0]),
      .prod_o (im_im),
      .ovf_o  (im_im_ovf)
  );

  fbk_fp_mul u_mul_im_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (a_i.im),
      .b_i    (b_i.re),
      .valid_o(mul_valid_unused[1]),
      .prod_o (im_re),
      .ovf_o  (im_re_ovf)
  );

  fbk_fp_mul u_mul_re_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (a_i.re),
      .b_i    (b_i.im),
      .valid_o(mul_valid_unused[2]),
      .prod_o (re_im),
      .ovf_o  (re_im_ovf)
  );

  // a conj(b): real part a.re b.re + a.im b.im, imaginary part a.im b.re - a.re b.im
  fp_t  prod_re;
  fp_t  prod_im;
  logic prod_re_ovf;
  logic prod_im_ovf;
  logic prod_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic prod_valid_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_add u_add_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .sub_i  (1'b0),
      .a_i    (re_re),
      .b_i    (im_im),
      .valid_o(prod_valid),
      .sum_o  (prod_re),
      .ovf_o  (prod_re_ovf)
  );

  fbk_fp_add u_add_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .sub_i  (1'b1),
      .a_i    (im_re),
      .b_i    (re_im),
      .valid_o(prod_valid_unused),
      .sum_o  (prod_im),
      .ovf_o  (prod_im_ovf)
  );

  // Controls and saturation flags wait for the product
  logic sub_q[PROD_LAT];
  logic real_q[PROD_LAT];
  logic mul_re_ovf_q[FP_ADD_LAT];
  logic mul_im_ovf_q[FP_ADD_LAT];

  always_ff @(posedge clk_i) begin
    sub_q[0]  <= sub_i;
    real_q[0] <= real_i;
    for (int unsigned s = 1; s < PROD_LAT; s++) begin
      sub_q[s]  <= sub_q[s-1];
      real_q[s] <= real_q[s-1];
    end
    mul_re_ovf_q[0] <= re_re_ovf || im_im_ovf;
    mul_im_ovf_q[0] <= im_re_ovf || re_im_ovf;
    for (int unsigned s = 1; s < FP_ADD_LAT; s++) begin
      mul_re_ovf_q[s] <= mul_re_ovf_q[s-1];
      mul_im_ovf_q[s] <= mul_im_ovf_q[s-1];
    end
  end

  // Accumulate
  fp_t  acc_re;
  fp_t  acc_im;
  logic acc_re_ovf;
  logic acc_im_ovf;
  /* verilator lint_off UNUSEDSIGNAL */
  logic acc_valid_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_add u_acc_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid),
      .sub_i  (sub_q[PROD_LAT-1]),
      .a_i    (c_i.re),
      .b_i    (prod_re),
      .valid_o(valid_o),
      .sum_o  (acc_re),
      .ovf_o  (acc_re_ovf)
  );

  fbk_fp_add u_acc_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid),
      .sub_i  (sub_q[PROD_LAT-1]),
      .a_i    (c_i.im),
      .b_i    (prod_im),
      .valid_o(acc_valid_unused),
      .sum_o  (acc_im),
      .ovf_o  (acc_im_ovf)
  );

  // A real result drops the imaginary part and every saturation on its way
  logic real_out_q[FP_ADD_LAT];
  logic re_ovf_q  [FP_ADD_LAT];
  logic im_ovf_q  [FP_ADD_LAT];

  always_ff @(posedge clk_i) begin
    real_out_q[0] <= real_q[PROD_LAT-1];
    re_ovf_q[0]   <= mul_re_ovf_q[FP_ADD_LAT-1] || prod_re_ovf;
    im_ovf_q[0]   <= mul_im_ovf_q[FP_ADD_LAT-1] || prod_im_ovf;
    for (int unsigned s = 1; s < FP_ADD_LAT; s++) begin
      real_out_q[s] <= real_out_q[s-1];
      re_ovf_q[s]   <= re_ovf_q[s-1];
      im_ovf_q[s]   <= im_ovf_q[s-1];
    end
  end

  logic real_out;

  assign real_out = real_out_q[FP_ADD_LAT-1];
  assign r_o.re = acc_re;
  assign r_o.im = real_out ? FP_ZERO : acc_im;
  assign ovf_o = re_ovf_q[FP_ADD_LAT-1] || acc_re_ovf
      || (!real_out && (im_ovf_q[FP_ADD_LAT-1] || acc_im_ovf));

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_controls_known, valid_i |-> !$isunknown({sub_i, real_i}))
  `FBK_ASSERT(a_acc_known, prod_valid |-> !$isunknown(c_i))
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown({r_o, ovf_o}))
  `FBK_ASSERT(a_real_zero, valid_o && real_out |-> r_o.im == FP_ZERO)
  `FBK_COVER(c_real, valid_o && real_out)
  `FBK_COVER(c_saturate, valid_o && ovf_o)

endmodule
