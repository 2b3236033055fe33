// Blind-range gain and alignment of the egress words. Each component is
// multiplied by its gain (unity outside the blind range), then aligned to 32
// bits with 8 fractional bits and saturated, with one rounding step for both.
// The pipeline never stalls, and a tag travels with every word.
module fbk_egress_gain
  import fbk_pkg::*;
#(
    parameter int unsigned TAG_W   = 1,
    parameter int unsigned LATENCY = 7
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic     [ TAG_W-1:0] tag_i,
    input  cpx_inv_t              data_i,
    input  exp_t                  exp_i,
    input  logic                  gain_en_i,
    input  logic     [GAIN_W-1:0] gain_i,
    output logic                  valid_o,
    output logic     [ TAG_W-1:0] tag_o,
    output logic     [ OUT_W-1:0] i_o,
    output logic     [ OUT_W-1:0] q_o,
    output logic                  sat_o
);

  `include "fbk_assert.svh"

  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned GAIN_OP_W = GAIN_W + 1;
  localparam int unsigned PROD_W = INV_W + GAIN_OP_W;
  localparam logic signed [GAIN_OP_W-1:0] GAIN_UNITY = GAIN_OP_W'(1 << GAIN_FRAC);

  // Alignment computes (P << 33) >>> k with k = 36 - E, which is
  // P * 2^(E + 8 - 12) with one extra bit below the point for rounding. Outside
  // 0 <= k <= 77 the result no longer changes, so k is clamped to that range.
  localparam int unsigned PRE_SHIFT = OUT_W + 1;
  localparam int unsigned WIDE_W = PROD_W + PRE_SHIFT;
  localparam int unsigned ROUND_W = WIDE_W - 1;
  localparam int unsigned SHIFT_W = $clog2(WIDE_W);
  localparam int SHIFT_BIAS = PRE_SHIFT + GAIN_FRAC - OUT_FRAC - 1;
  localparam int SHIFT_MAX = WIDE_W - 1;

  if (LATENCY != MUL_STAGES + 4) begin : g_latency_check
    $error("fbk_egress_gain has a latency of %0d, not %0d", MUL_STAGES + 4, LATENCY);
  end

  logic signed [EXP_W+1:0] shift_raw;
  logic [SHIFT_W-1:0] shift;
  logic signed [GAIN_OP_W-1:0] gain_op;
  logic mul_en;

  // Multiply stages
  logic [MUL_STAGES-1:0] mul_valid_q;
  logic [TAG_W-1:0] mul_tag_q[MUL_STAGES];
  logic [SHIFT_W-1:0] mul_shift_q[MUL_STAGES];

  // Alignment stages
  logic coarse_valid_q;
  logic [TAG_W-1:0] coarse_tag_q;
  logic [2:0] fine_shift_q;
  logic fine_valid_q;
  logic [TAG_W-1:0] fine_tag_q;
  logic round_valid_q;
  logic [TAG_W-1:0] round_tag_q;
  logic sat_valid_q;
  logic [TAG_W-1:0] sat_tag_q;
  logic [1:0] sat_part;
  logic [OUT_W-1:0] sat_word[2];

  // Shift amount and gain operand
  assign shift_raw = (EXP_W + 2)'(SHIFT_BIAS) - (EXP_W + 2)'(exp_i);

  always_comb begin
    if (shift_raw < 0) shift = '0;
    else if (int'(shift_raw) > SHIFT_MAX) shift = SHIFT_W'(SHIFT_MAX);
    else shift = SHIFT_W'($unsigned(shift_raw));
  end

  assign gain_op = gain_en_i ? $signed({1'b0, gain_i}) : GAIN_UNITY;

  // The multipliers only run while a word is in them
  assign mul_en  = valid_i || (|mul_valid_q);

  // Valid and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q    <= '0;
      coarse_valid_q <= 1'b0;
      fine_valid_q   <= 1'b0;
      round_valid_q  <= 1'b0;
      sat_valid_q    <= 1'b0;
    end else begin
      mul_valid_q    <= {mul_valid_q[MUL_STAGES-2:0], valid_i};
      coarse_valid_q <= mul_valid_q[MUL_STAGES-1];
      fine_valid_q   <= coarse_valid_q;
      round_valid_q  <= fine_valid_q;
      sat_valid_q    <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mul_tag_q[0]   <= tag_i;
      mul_shift_q[0] <= shift;
    end
    for (int unsigned s = 1; s < MUL_STAGES; s++) begin
      if (mul_valid_q[s-1]) begin
        mul_tag_q[s]   <= mul_tag_q[s-1];
        mul_shift_q[s] <= mul_shift_q[s-1];
      end
    end
    if (mul_valid_q[MUL_STAGES-1]) begin
      coarse_tag_q <= mul_tag_q[MUL_STAGES-1];
      fine_shift_q <= mul_shift_q[MUL_STAGES-1][2:0];
    end
    if (coarse_valid_q) fine_tag_q <= coarse_tag_q;
    if (fine_valid_q) round_tag_q <= fine_tag_q;
    if (round_valid_q) sat_tag_q <= round_tag_q;
  end

  // Datapath, per component
  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [INV_W-1:0] word;
    logic signed [PROD_W-1:0] product;
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] coarse_q;
    logic signed [WIDE_W-1:0] fine_q;
    logic signed [WIDE_W-1:0] half_up;
    logic signed [ROUND_W-1:0] round_q;
    logic fits;
    logic sat_q;
    logic [OUT_W-1:0] out_q;

    assign word = (part == 0) ? data_i.re : data_i.im;

    fbk_mul #(
        .A_W   (INV_W),
        .B_W   (GAIN_OP_W),
        .STAGES(MUL_STAGES)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (mul_en),
        .a_i  (word),
        .b_i  (gain_op),
        .p_o  (product)
    );

    assign wide = $signed({product, PRE_SHIFT'(0)});
    assign half_up = fine_q + $signed(WIDE_W'(1));
    assign fits = (round_q[ROUND_W-1:OUT_W-1] == '0) || (round_q[ROUND_W-1:OUT_W-1] == '1);

    always_ff @(posedge clk_i) begin
      if (mul_valid_q[MUL_STAGES-1]) begin
        coarse_q <= wide >>> {mul_shift_q[MUL_STAGES-1][SHIFT_W-1:3], 3'b000};
      end
      if (coarse_valid_q) fine_q <= coarse_q >>> fine_shift_q;
      if (fine_valid_q) round_q <= ROUND_W'(half_up >>> 1);
      if (round_valid_q) begin
        sat_q <= !fits;
        if (fits) out_q <= round_q[OUT_W-1:0];
        else if (round_q[ROUND_W-1]) out_q <= {1'b1, {(OUT_W - 1) {1'b0}}};
        else out_q <= {1'b0, {(OUT_W - 1) {1'b1}}};
      end
    end

    assign sat_part[part] = sat_q;
    assign sat_word[part] = out_q;
  end

  assign valid_o = sat_valid_q;
  assign tag_o   = sat_tag_q;
  assign i_o     = sat_word[0];
  assign q_o     = sat_word[1];
  assign sat_o   = |sat_part;

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_gain_known, valid_i |-> !$isunknown(gain_en_i) && !(gain_en_i && $isunknown(gain_i)
                            ))
  `FBK_ASSERT(a_latency, valid_i |-> ##LATENCY valid_o)
  `FBK_ASSERT(a_no_invention, valid_o |-> $past(valid_i, LATENCY))
  `FBK_COVER(c_gain_zero, valid_i && gain_en_i && gain_i == '0)
  `FBK_COVER(c_gain_full, valid_i && gain_en_i && gain_i == '1)
  `FBK_COVER(c_saturation, valid_o && sat_o)

endmodule
