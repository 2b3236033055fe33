// Floating point to the signed output word with OUT_FRAC fraction bits,
// floor(a 2^OUT_FRAC + 1/2) clamped to the word. The first stage registers
// the operand and decodes its scale, the second shifts the significand into
// an integer part with a half bit and a sticky bit, and the third rounds and
// clamps. A negative value rounds its magnitude up only above the half,
// which lets the two's complement and the increment share one adder.
module fbk_fp_to_fixed
  import fbk_apc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  fp_t                     a_i,
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] fixed_o,
    output logic                    sat_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MANT_W = FP_MANT_W;
  localparam int unsigned STAGES = 3;
  localparam int unsigned INT_W = OUT_W + 1;
  // Significand shifted left by scale + 1, 0 .. OUT_W
  localparam int unsigned SHIFT_W = $clog2(OUT_W + 1);
  localparam int unsigned WIDE_W = MANT_W + OUT_W + 1;
  // Exponent field of a 2^OUT_FRAC = 1/2
  localparam int unsigned EXP_HALF = FP_BIAS - OUT_FRAC - 1;

  // Copies of the sign in stage 2, each driving at most 16 bits of the word
  localparam int unsigned SIGN_GROUP_W = 16;
  localparam int unsigned SIGN_GROUPS = (OUT_W + SIGN_GROUP_W - 1) / SIGN_GROUP_W;
  localparam int unsigned SIGN_COPIES = 2 * SIGN_GROUPS + 1;

  typedef logic [OUT_W-1:0] word_t;

  // x + carry_in with the carries from a prefix tree of ANDs, written in
  // gates because synthesis builds '+' as a ripple chain
  function automatic word_t increment(input word_t x, input logic carry_in);
    word_t ones_below;
    ones_below = x;
    // Descending, so bit i - span still holds the previous level
    for (int unsigned span = 1; span < OUT_W; span = span * 2) begin
      for (int unsigned i = OUT_W - 1; i >= span; i--) begin
        ones_below[i] = ones_below[i] & ones_below[i-span];
      end
    end
    return x ^ ({ones_below[OUT_W-2:0], 1'b1} & {OUT_W{carry_in}});
  endfunction

  if (FP_CVT_LAT != STAGES) begin : g_latency_check
    $error("fbk_fp_to_fixed has %0d stages", STAGES);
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

  // Stage 1: scale of a 2^OUT_FRAC. Below 1/2 only the sticky bit is left,
  // at 2^OUT_W and above the word saturates.
  logic sign_q;
  logic zero_q;
  logic tiny_q;
  logic huge_q;
  logic [SHIFT_W-1:0] shift_q;
  logic [MANT_W-1:0] mant_q;

  always_ff @(posedge clk_i) begin
    sign_q  <= a_i.sign;
    zero_q  <= a_i.exp == '0;
    tiny_q  <= a_i.exp < FP_EXP_W'(EXP_HALF);
    huge_q  <= a_i.exp > FP_EXP_W'(EXP_HALF + OUT_W);
    shift_q <= SHIFT_W'(a_i.exp - FP_EXP_W'(EXP_HALF));
    mant_q  <= {1'b1, a_i.frac};
  end

  // Stage 2: integer part, half bit and sticky bit
  logic [WIDE_W-1:0] wide;
  logic [INT_W-1:0] int_q;
  logic half_q;
  logic sticky_q;
  logic [SIGN_COPIES-1:0] sign_2_q;
  logic huge_2_q;

  assign wide = WIDE_W'(mant_q) << shift_q;

  // Keep stops synthesis from joining the sign copies again
  (* keep *)
  always_ff @(posedge clk_i) begin
    sign_2_q <= {SIGN_COPIES{sign_q}};
  end

  always_ff @(posedge clk_i) begin
    if (zero_q || tiny_q) begin
      int_q    <= '0;
      half_q   <= 1'b0;
      sticky_q <= !zero_q;
    end else begin
      int_q    <= wide[WIDE_W-1-:INT_W];
      half_q   <= wide[MANT_W-1];
      sticky_q <= |wide[MANT_W-2:0];
    end
    huge_2_q <= huge_q && !zero_q;
  end

  // Stage 3: round and clamp. A positive value adds the half bit, a negative
  // one is ~int + 1 - (half && sticky).
  localparam word_t WORD_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam word_t WORD_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic  negative;
  logic  round_in;
  word_t magnitude;
  word_t rounded;
  word_t bound;
  logic  top_set;
  logic  pos_over;
  logic  neg_over;
  logic  clamp;

  assign negative = sign_2_q[2*SIGN_GROUPS];
  assign round_in = negative ? !(half_q && sticky_q) : half_q;

  for (genvar g = 0; g < SIGN_GROUPS; g++) begin : g_sign_group
    localparam int unsigned LO = g * SIGN_GROUP_W;
    localparam int unsigned LEN = (OUT_W - LO < SIGN_GROUP_W) ? OUT_W - LO : SIGN_GROUP_W;

    assign magnitude[LO+:LEN] = int_q[LO+:LEN] ^ {LEN{sign_2_q[2*g]}};
    assign bound[LO+:LEN] = sign_2_q[2*g+1] ? WORD_MIN[LO+:LEN] : WORD_MAX[LO+:LEN];
  end

  assign rounded = increment(magnitude, round_in);
  assign top_set = int_q[OUT_W] || int_q[OUT_W-1];
  assign pos_over = top_set || (int_q[OUT_W-1:0] == WORD_MAX && half_q);
  assign neg_over = int_q[OUT_W] || (int_q[OUT_W-1] && (int_q[OUT_W-2:0] != '0
      || (half_q && sticky_q)));
  assign clamp = huge_2_q || (negative ? neg_over : pos_over);

  always_ff @(posedge clk_i) begin
    fixed_o <= clamp ? bound : rounded;
    sat_o   <= clamp;
  end

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_result_known, valid_o |-> !$isunknown({fixed_o, sat_o}))
  `FBK_ASSERT(a_clamp_bound, valid_o && sat_o |-> fixed_o == WORD_MAX || fixed_o == WORD_MIN)
  `FBK_COVER(c_clamp_low, valid_o && sat_o && fixed_o == WORD_MIN)
  `FBK_COVER(c_clamp_high, valid_o && sat_o && fixed_o == WORD_MAX)

endmodule
