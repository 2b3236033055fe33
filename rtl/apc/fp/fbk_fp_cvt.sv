// Signed integer to floating point, rounded to nearest even. The magnitude
// is taken in the first stage, normalized by its leading-zero count in the
// second and rounded in the third.
module fbk_fp_cvt
  import fbk_apc_pkg::*;
#(
    parameter int unsigned IN_W = 48
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic signed [IN_W-1:0] int_i,
    output logic                   valid_o,
    output fp_t                    r_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  localparam int unsigned STAGES = 3;
  localparam int unsigned XEXP_W = FP_EXP_W + 3;
  // Magnitude with room below it for the significand, round and sticky bits
  localparam int unsigned NORM_W = IN_W + MANT_W + 1;
  localparam int unsigned LZC_W = $clog2(IN_W + 1);

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic signed [XEXP_W-1:0] xexp_t;

  if (FP_CVT_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_cvt has %0d stages", STAGES);
  end

  if (IN_W < 2 || IN_W > 64) begin : g_width_check
    $error("fbk_fp_cvt takes 2 to 64 input bits");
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

  // Stage 1: magnitude, which holds -2^(IN_W-1) as well
  logic [IN_W-1:0] mag_q;
  logic sign_q;

  always_ff @(posedge clk_i) begin
    mag_q  <= int_i[IN_W-1] ? IN_W'(-int_i) : IN_W'(int_i);
    sign_q <= int_i[IN_W-1];
  end

  // Stage 2: normalize
  logic [LZC_W-1:0] lead_zeros;
  logic [NORM_W-1:0] norm;
  mant_t norm_mant_q;
  logic norm_round_q;
  logic norm_sticky_q;
  logic norm_zero_q;
  logic norm_sign_q;
  xexp_t norm_exp_q;

  fbk_fp_lzc #(
      .W(IN_W)
  ) u_lzc (
      .value_i(mag_q),
      .count_o(lead_zeros)
  );

  assign norm = {mag_q, (MANT_W + 1)'(0)} << lead_zeros;

  always_ff @(posedge clk_i) begin
    norm_mant_q   <= norm[NORM_W-1-:MANT_W];
    norm_round_q  <= norm[NORM_W-1-MANT_W];
    norm_sticky_q <= |norm[NORM_W-2-MANT_W:0];
    norm_zero_q   <= lead_zeros == LZC_W'(IN_W);
    norm_sign_q   <= sign_q;
    norm_exp_q    <= xexp_t'(FP_BIAS + IN_W - 1) - xexp_t'(lead_zeros);
  end

  // Stage 3: round
  // The largest magnitude, 2^(IN_W-1), stays far below MAX
  /* verilator lint_off UNUSEDSIGNAL */
  logic ovf_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_round #(
      .XEXP_W(XEXP_W)
  ) u_round (
      .clk_i   (clk_i),
      .valid_i (valid_q[1]),
      .sign_i  (norm_sign_q),
      .exp_i   (norm_exp_q),
      .mant_i  (norm_mant_q),
      .round_i (norm_round_q),
      .sticky_i(norm_sticky_q),
      .zero_i  (norm_zero_q),
      .r_o     (r_o),
      .ovf_o   (ovf_unused)
  );

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown(r_o))
  `FBK_ASSERT(a_normalized, valid_q[1] && !norm_zero_q |-> norm_mant_q[MANT_W-1])
  `FBK_ASSERT(a_zero_word, valid_o && r_o.exp == '0 |-> r_o == FP_ZERO)
  `FBK_COVER(c_inexact, valid_q[1] && (norm_round_q || norm_sticky_q))

endmodule
