// Last pipeline stage of the adder, the multiplier and the integer
// conversion. It rounds a normalized significand to nearest even with the
// round and sticky bits, then flushes a result below the smallest normal to
// the all-zero word and saturates one above MAX, both on the rounded value.
module fbk_fp_round
  import fbk_apc_pkg::*;
#(
    parameter int unsigned XEXP_W = FP_EXP_W + 3
) (
    input  logic                        clk_i,
    input  logic                        valid_i,
    input  logic                        sign_i,
    input  logic signed [   XEXP_W-1:0] exp_i,
    input  logic        [FP_MANT_W-1:0] mant_i,
    input  logic                        round_i,
    input  logic                        sticky_i,
    input  logic                        zero_i,
    output fp_t                         r_o,
    output logic                        ovf_o
);

  `include "fbk_assert.svh"

  typedef logic signed [XEXP_W-1:0] xexp_t;

  localparam xexp_t EXP_MIN = xexp_t'(1);
  localparam xexp_t EXP_MAX = xexp_t'((1 << FP_EXP_W) - 1);

  logic round_up;
  logic carry;
  // The hidden bit of the sum is implied by the exponent
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP_MANT_W-1:0] mant_inc;
  /* verilator lint_on UNUSEDSIGNAL */
  xexp_t exp_inc;
  logic flush;
  logic saturate;
  fp_t result;

  // Increment, and both exponents checked in parallel
  assign round_up = round_i && (sticky_i || mant_i[0]);
  assign {carry, mant_inc} = {1'b0, mant_i} + (FP_MANT_W + 1)'(round_up);
  assign exp_inc = exp_i + xexp_t'(1);
  assign flush = carry ? exp_inc < EXP_MIN : exp_i < EXP_MIN;
  assign saturate = carry ? exp_inc > EXP_MAX : exp_i > EXP_MAX;

  // A carry leaves the significand at 1.0, so the fraction bits are zero
  always_comb begin
    if (zero_i || flush) begin
      result = FP_ZERO;
    end else if (saturate) begin
      result = FP_MAX;
      result.sign = sign_i;
    end else begin
      result.sign = sign_i;
      result.exp  = carry ? exp_inc[FP_EXP_W-1:0] : exp_i[FP_EXP_W-1:0];
      result.frac = mant_inc[FP_FRAC_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    r_o   <= result;
    ovf_o <= !zero_i && !flush && saturate;
  end

  // Assertions. valid_i only qualifies them, because the stage itself holds
  // no control state.
  `FBK_ASSERT(a_normalized, valid_i && !zero_i |-> mant_i[FP_MANT_W-1], clk_i, 1'b1)

endmodule
