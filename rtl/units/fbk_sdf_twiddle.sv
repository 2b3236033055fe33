// Twiddle multiply in front of SDF stage STAGE (odd, 3 or more). The index
// comes from the word's position in its frame: W(m·k) of the radix-2² pair
// when the frame has a stage beyond STAGE, W(k) in front of a lone last stage,
// and W(0) otherwise, which passes the word unchanged. The inverse uses the
// conjugate by swapping the signs of the cross products.
module fbk_sdf_twiddle
  import fbk_pkg::*;
#(
    parameter int unsigned STAGE      = 3,
    parameter int unsigned NUM_STAGES = FWD_MAX_LOG2,
    parameter int unsigned WIDTH      = FWD_W,
    parameter bit          INVERSE    = 1'b0,
    parameter int unsigned MUL_STAGES = 3
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    // Same enable as en_i for the multipliers rr, ii, ri and ir, each from a
    // register of its own
    input  logic [           3:0] mul_en_i,
    input  logic                  in_valid_i,
    input  logic                  in_sof_i,
    input  logic [    LOG2_W-1:0] in_n_log2_i,
    input  logic [NUM_STAGES-1:0] in_shift_i,
    input  logic [   2*WIDTH-1:0] in_data_i,
    // Tag that out_valid_o, out_sof_o and out_n_log2_o take at the next enable
    output logic                  out_next_valid_o,
    output logic                  out_next_sof_o,
    output logic [    LOG2_W-1:0] out_next_n_log2_o,
    output logic                  out_valid_o,
    output logic                  out_sof_o,
    output logic [    LOG2_W-1:0] out_n_log2_o,
    output logic [NUM_STAGES-1:0] out_shift_o,
    output logic [   2*WIDTH-1:0] out_data_o
);

  `include "fbk_assert.svh"

  // ROM with its index register ahead of the multipliers
  localparam int unsigned ROM_LATENCY = 3;
  localparam int unsigned LEAD = ROM_LATENCY;
  localparam int unsigned LATENCY = LEAD + MUL_STAGES + 1;
  localparam int unsigned POS_W = STAGE + 1;
  localparam int unsigned PROD_W = WIDTH + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned KEPT_W = ACC_W - TW_FRAC;
  localparam int unsigned ACC_LOW_W = ACC_W / 2;
  localparam int unsigned TAG_W = 2 + LOG2_W + NUM_STAGES;

  typedef logic signed [WIDTH-1:0] word_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic [POS_W-1:0] count_q;
  logic [POS_W-1:0] pos;
  logic [INV_MAX_LOG2-1:0] idx_d;
  cpx_tw_t tw;
  logic [2*WIDTH-1:0] lead_q[LEAD];
  logic [TAG_W-1:0] tag_q[LATENCY];
  prod_t prod_rr;
  prod_t prod_ii;
  prod_t prod_ri;
  prod_t prod_ir;
  // The fraction bits below TW_FRAC are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t acc_re;
  acc_t acc_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KEPT_W-1:0] kept_re_q;
  logic signed [KEPT_W-1:0] kept_im_q;

  // Position in the frame
  assign pos = in_sof_i ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (en_i && in_valid_i) begin
      count_q <= pos + 1'b1;
    end
  end

  // Twiddle index
  always_comb begin
    logic [1:0] c;
    logic [1:0] m;
    logic [STAGE-2:0] k;
    logic [POS_W-1:0] mk;

    c = pos[STAGE-:2];
    m = {c[0], c[1]};
    k = pos[STAGE-2:0];
    mk = (m[1] ? {1'b0, k, 1'b0} : '0) + (m[0] ? POS_W'(k) : '0);

    // W(e, L) is entry e·2^14/L of the table
    idx_d = '0;
    if (in_valid_i && 32'(in_n_log2_i) > STAGE) begin
      idx_d = INV_MAX_LOG2'(mk) << (INV_MAX_LOG2 - 1 - STAGE);
    end else if (in_valid_i && 32'(in_n_log2_i) == STAGE && pos[STAGE-1]) begin
      idx_d = INV_MAX_LOG2'(k) << (INV_MAX_LOG2 - STAGE);
    end
  end

  // The ROM registers the index, so both table lookups start from a register
  fbk_twiddle_rom #(
      .IDX_REG(1'b1)
  ) u_rom (
      .clk_i(clk_i),
      .en_i (en_i),
      .idx_i(idx_d),
      .tw_o (tw)
  );

  // Data waits for the twiddle
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      lead_q[0] <= in_data_i;
      for (int unsigned i = 1; i < LEAD; i++) lead_q[i] <= lead_q[i-1];
    end
  end

  // Four real products
  fbk_mul #(
      .A_W   (WIDTH),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_rr (
      .clk_i(clk_i),
      .en_i (mul_en_i[0]),
      .a_i  (word_t'(lead_q[LEAD-1][WIDTH-1:0])),
      .b_i  (tw.re),
      .p_o  (prod_rr)
  );

  fbk_mul #(
      .A_W   (WIDTH),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ii (
      .clk_i(clk_i),
      .en_i (mul_en_i[1]),
      .a_i  (word_t'(lead_q[LEAD-1][2*WIDTH-1:WIDTH])),
      .b_i  (tw.im),
      .p_o  (prod_ii)
  );

  fbk_mul #(
      .A_W   (WIDTH),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ri (
      .clk_i(clk_i),
      .en_i (mul_en_i[2]),
      .a_i  (word_t'(lead_q[LEAD-1][WIDTH-1:0])),
      .b_i  (tw.im),
      .p_o  (prod_ri)
  );

  fbk_mul #(
      .A_W   (WIDTH),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ir (
      .clk_i(clk_i),
      .en_i (mul_en_i[3]),
      .a_i  (word_t'(lead_q[LEAD-1][2*WIDTH-1:WIDTH])),
      .b_i  (tw.re),
      .p_o  (prod_ir)
  );

  // Sums with the rounding constant. A row of 3:2 adders takes the constant
  // and the carry of a difference, and the halves of the last add run side
  // by side with a carry select, because a 50-bit ripple misses the clock.
  function automatic acc_t round_sum(input acc_t x, input acc_t y, input bit sub);
    acc_t y_signed;
    acc_t k;
    acc_t s;
    acc_t c;
    logic [ACC_LOW_W:0] low;
    logic [ACC_W-ACC_LOW_W-1:0] high_plain;
    logic [ACC_W-ACC_LOW_W-1:0] high_carry;

    y_signed = sub ? ~y : y;
    k = ACC_W'(1 << (TW_FRAC - 1)) + ACC_W'(sub);
    s = x ^ y_signed ^ k;
    c = ((x & y_signed) | (x & k) | (y_signed & k)) << 1;

    low = (ACC_LOW_W + 1)'(s[ACC_LOW_W-1:0]) + (ACC_LOW_W + 1)'(c[ACC_LOW_W-1:0]);
    high_plain = s[ACC_W-1:ACC_LOW_W] + c[ACC_W-1:ACC_LOW_W];
    high_carry = s[ACC_W-1:ACC_LOW_W] + c[ACC_W-1:ACC_LOW_W] + 1'b1;
    return {low[ACC_LOW_W] ? high_carry : high_plain, low[ACC_LOW_W-1:0]};
  endfunction

  if (INVERSE) begin : g_conj
    assign acc_re = round_sum(ACC_W'(prod_rr), ACC_W'(prod_ii), 1'b0);
    assign acc_im = round_sum(ACC_W'(prod_ir), ACC_W'(prod_ri), 1'b1);
  end else begin : g_plain
    assign acc_re = round_sum(ACC_W'(prod_rr), ACC_W'(prod_ii), 1'b1);
    assign acc_im = round_sum(ACC_W'(prod_ri), ACC_W'(prod_ir), 1'b0);
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      kept_re_q <= acc_re[ACC_W-1:TW_FRAC];
      kept_im_q <= acc_im[ACC_W-1:TW_FRAC];
    end
  end

  assign out_data_o = {kept_im_q[WIDTH-1:0], kept_re_q[WIDTH-1:0]};

  // Tag delay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '{default: '0};
    end else if (en_i) begin
      tag_q[0] <= {in_shift_i, in_n_log2_i, in_sof_i, in_valid_i};
      for (int unsigned i = 1; i < LATENCY; i++) tag_q[i] <= tag_q[i-1];
    end
  end

  assign {out_shift_o, out_n_log2_o, out_sof_o, out_valid_o} = tag_q[LATENCY-1];
  assign out_next_valid_o  = tag_q[LATENCY-2][0];
  assign out_next_sof_o    = tag_q[LATENCY-2][1];
  assign out_next_n_log2_o = tag_q[LATENCY-2][2+:LOG2_W];

  // The product must fit the word again after rounding
  `FBK_ASSERT(a_re_fits, out_valid_o |-> kept_re_q == KEPT_W'(word_t'(kept_re_q[WIDTH-1:0])))
  `FBK_ASSERT(a_im_fits, out_valid_o |-> kept_im_q == KEPT_W'(word_t'(kept_im_q[WIDTH-1:0])))
  `FBK_ASSERT(a_mul_en_agrees, mul_en_i == {4{en_i}})
  `FBK_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `FBK_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

endmodule
