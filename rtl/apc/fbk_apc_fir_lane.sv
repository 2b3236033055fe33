// One lag-sum lane: rho times the lag product, added to its accumulator.
// Steps of one accumulator come one row pass apart, five to eight cycles,
// so the running sum is taken from the adder output, its registered copy or
// an eight-word accumulator RAM indexed by block, whichever holds it.
`include "fbk_assert.svh"

module fbk_apc_fir_lane
  import fbk_apc_pkg::*;
  import fbk_apc_fir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Multiply stage
    input logic mul_valid_i,
    input fp_t  rho_i,
    input cfp_t lag_i,

    // Accumulator RAM read, one cycle ahead of the add stage
    input logic               acc_rd_i,
    input logic [BLOCK_W-1:0] acc_rd_block_i,

    // Add stage
    input logic    add_valid_i,
    input logic    first_i,
    input logic    sigma_i,
    input lag_fb_e fb_i,
    input fp_t     sigma2_i,

    // Result stage
    input  logic               res_valid_i,
    input  logic [BLOCK_W-1:0] res_block_i,
    output cfp_t               res_o,
    output logic               res_ovf_o
);

  typedef struct packed {
    logic ovf;
    cfp_t value;
  } acc_word_t;

  // Products
  cfp_t prod;
  logic prod_valid_re;
  logic prod_valid_im;
  logic prod_ovf_re;
  logic prod_ovf_im;

  fbk_fp_mul u_mul_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid_i),
      .a_i    (rho_i),
      .b_i    (lag_i.re),
      .valid_o(prod_valid_re),
      .prod_o (prod.re),
      .ovf_o  (prod_ovf_re)
  );

  fbk_fp_mul u_mul_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid_i),
      .a_i    (rho_i),
      .b_i    (lag_i.im),
      .valid_o(prod_valid_im),
      .prod_o (prod.im),
      .ovf_o  (prod_ovf_im)
  );

  // Running sum
  acc_word_t res;
  acc_word_t res_q;
  acc_word_t ram_word;
  acc_word_t feedback;
  cfp_t      addend;
  cfp_t      augend;
  logic      ovf_in;

  always_comb begin
    case (fb_i)
      FB_LIVE: feedback = res;
      FB_REG:  feedback = res_q;
      default: feedback = ram_word;
    endcase
    augend = first_i ? '0 : feedback.value;
    addend = sigma_i ? '{re: sigma2_i, im: FP_ZERO} : prod;
    ovf_in = (!first_i && feedback.ovf) || (!sigma_i && (prod_ovf_re || prod_ovf_im));
  end

  logic sum_valid_re;
  logic sum_valid_im;
  logic sum_ovf_re;
  logic sum_ovf_im;
  logic ovf_line_valid;
  logic ovf_line;

  fbk_fp_add u_add_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(add_valid_i),
      .sub_i  (1'b0),
      .a_i    (augend.re),
      .b_i    (addend.re),
      .valid_o(sum_valid_re),
      .sum_o  (res.value.re),
      .ovf_o  (sum_ovf_re)
  );

  fbk_fp_add u_add_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(add_valid_i),
      .sub_i  (1'b0),
      .a_i    (augend.im),
      .b_i    (addend.im),
      .valid_o(sum_valid_im),
      .sum_o  (res.value.im),
      .ovf_o  (sum_ovf_im)
  );

  fbk_apc_fir_delay #(
      .WIDTH(1),
      .DEPTH(FP_ADD_LAT)
  ) u_ovf_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(add_valid_i),
      .data_i (ovf_in),
      .valid_o(ovf_line_valid),
      .data_o (ovf_line)
  );

  assign res.ovf = ovf_line || sum_ovf_re || sum_ovf_im;

  always_ff @(posedge clk_i) begin
    res_q <= res;
  end

  // Accumulators of the row's blocks
  fbk_ram_2p #(
      .DEPTH(LAG_BLOCKS),
      .WIDTH($bits(acc_word_t))
  ) u_acc (
      .clk_i  (clk_i),
      .we_i   (res_valid_i),
      .waddr_i(res_block_i),
      .wdata_i(res),
      .re_i   (acc_rd_i),
      .raddr_i(acc_rd_block_i),
      .rdata_o(ram_word)
  );

  assign res_o     = res.value;
  assign res_ovf_o = res.ovf;

  // Assertions
  `FBK_ASSERT(
      a_units_agree,
      prod_valid_re == prod_valid_im && sum_valid_re == sum_valid_im && ovf_line_valid == sum_valid_re)
  `FBK_ASSERT(a_result_valid, res_valid_i |-> sum_valid_re)
  `FBK_ASSERT(a_product_valid, add_valid_i && !sigma_i |-> prod_valid_re)

endmodule
