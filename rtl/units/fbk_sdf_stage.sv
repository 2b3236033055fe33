// One radix-2 single-path delay feedback stage. The first half of each block
// of 2^STAGE words is parked in the delay line while its previous contents go
// out, and in the second half the butterfly sends u + v out and parks u - v.
// A word whose frame is smaller than 2^STAGE takes the first-half path, so the
// stage is then a plain delay and frames of any size can follow each other.
// Each word's tag travels through the delay line with its data.
module fbk_sdf_stage
  import fbk_pkg::*;
#(
    parameter int unsigned STAGE      = 1,
    parameter int unsigned NUM_STAGES = FWD_MAX_LOG2,
    parameter int unsigned WIDTH      = FWD_W,
    parameter bit          INVERSE    = 1'b0,
    // Take the butterfly select from the in_next_* tag a cycle ahead
    parameter bit          EARLY_SEL  = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    // Same enable as en_i, from a register of its own
    input  logic                  line_en_i,
    input  logic                  in_valid_i,
    input  logic                  in_sof_i,
    input  logic [    LOG2_W-1:0] in_n_log2_i,
    input  logic [NUM_STAGES-1:0] in_shift_i,
    input  logic [   2*WIDTH-1:0] in_data_i,
    // Tag that in_valid_i, in_sof_i and in_n_log2_i take at the next enable
    input  logic                  in_next_valid_i,
    input  logic                  in_next_sof_i,
    input  logic [    LOG2_W-1:0] in_next_n_log2_i,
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

  localparam int unsigned HALF = 2 ** (STAGE - 1);
  // Shift bits still needed by the stages behind this one
  localparam int unsigned KEEP_W = INVERSE ? NUM_STAGES - STAGE : 0;
  localparam int unsigned TAG_W = 2 + LOG2_W + KEEP_W;
  localparam int unsigned LINE_W = 2 * WIDTH + TAG_W;
  localparam int unsigned SUM_W = WIDTH + 1;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  // Tag fields
  localparam int unsigned TAG_VALID = 0;
  localparam int unsigned TAG_SOF = 1;
  localparam int unsigned TAG_SIZE = 2;

  typedef logic signed [WIDTH-1:0] word_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic [     STAGE-1:0] count_q;
  logic [     STAGE-1:0] pos;
  logic                  second_half;
  logic                  rotate;
  // Select copies: out and park muxes, then the re and im operand swaps and
  // the re and im sign swaps
  logic [           1:0] half_sel;
  logic [           3:0] rotate_sel;
  logic                  do_round;
  logic                  wraps;
  logic [     TAG_W-1:0] in_tag;
  logic [     TAG_W-1:0] park_tag_q;
  logic [     TAG_W-1:0] line_tag;
  logic [NUM_STAGES-1:0] line_shift;
  logic [   2*WIDTH-1:0] park_d;
  logic [   2*WIDTH-1:0] park_q;
  logic [   2*WIDTH-1:0] line_data;
  logic [   2*WIDTH-1:0] out_d;
  logic [   2*WIDTH-1:0] out_q;
  logic                  out_valid_q;
  logic                  out_sof_q;
  logic [    LOG2_W-1:0] out_n_log2_q;
  logic [NUM_STAGES-1:0] out_shift_q;

  // Position in the frame
  assign pos = in_sof_i ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (en_i && in_valid_i) begin
      count_q <= pos + 1'b1;
    end
  end

  // Butterfly controls
  assign second_half = in_valid_i && (32'(in_n_log2_i) >= STAGE) && pos[STAGE-1];
  assign do_round = !INVERSE || in_shift_i[STAGE-1];

  if (STAGE % 2 == 0) begin : g_rotate
    assign rotate = pos[STAGE-2];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // The select drives over a hundred loads, so in the later stages it is
  // computed from the next tag and count and registered in copies, one for
  // each group of loads.
  if (EARLY_SEL) begin : g_early_sel
    logic [STAGE-1:0] count_next;
    logic [STAGE-1:0] pos_next;
    logic             half_next;
    logic             rotate_next;
    logic [      1:0] half_sel_q;
    logic [      3:0] rotate_sel_q;

    assign count_next = in_valid_i ? pos + 1'b1 : count_q;
    assign pos_next   = in_next_sof_i ? '0 : count_next;
    assign half_next  = in_next_valid_i && (32'(in_next_n_log2_i) >= STAGE) && pos_next[STAGE-1];

    if (STAGE % 2 == 0) begin : g_rotate_next
      assign rotate_next = pos_next[STAGE-2];
    end else begin : g_no_rotate_next
      assign rotate_next = 1'b0;
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_sel_q   <= '0;
        rotate_sel_q <= '0;
      end else if (en_i) begin
        half_sel_q   <= {2{half_next}};
        rotate_sel_q <= {4{rotate_next}};
      end
    end

    assign half_sel   = half_sel_q;
    assign rotate_sel = rotate_sel_q;

    `FBK_ASSERT(a_early_half, half_sel_q == {2{second_half}})
    `FBK_ASSERT(a_early_rotate, rotate_sel_q == {4{rotate}})
  end else begin : g_late_sel
    assign half_sel   = {2{second_half}};
    assign rotate_sel = {4{rotate}};

    // Only the stages with an early select read the next tag
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_next;
    assign unused_next = ^{in_next_valid_i, in_next_sof_i, in_next_n_log2_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Word tag
  if (KEEP_W > 0) begin : g_keep
    assign in_tag = {in_shift_i[NUM_STAGES-1:STAGE], in_n_log2_i, in_sof_i, in_valid_i};
    assign line_shift = {line_tag[TAG_W-1-:KEEP_W], STAGE'(0)};
  end else begin : g_no_keep
    assign in_tag = {in_n_log2_i, in_sof_i, in_valid_i};
    assign line_shift = '0;
  end

  // Delay line, one word shorter than HALF because of the park register
  fbk_delay_line #(
      .WIDTH (LINE_W),
      .CTRL_W(TAG_W),
      .DELAY (HALF - 1)
  ) u_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (line_en_i),
      .data_i({park_q, park_tag_q}),
      .data_o({line_data, line_tag})
  );

  // a + b + carry for a carry of up to 2. A 3:2 compressor takes the carry,
  // then a carry-select add halves the ripple, which alone misses the clock.
  function automatic logic [SUM_W-1:0] add_select(
      input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b, input logic [1:0] carry);
    logic [SUM_W-1:0] c;
    logic [SUM_W-1:0] s;
    logic [SUM_W-1:0] k;
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_plain;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HIGH_W:0] high_carry;
    /* verilator lint_on UNUSEDSIGNAL */

    c = SUM_W'(carry);
    s = a ^ b ^ c;
    k = ((a & b) | (a & c) | (b & c)) << 1;

    low = (LOW_W + 1)'(s[LOW_W-1:0]) + (LOW_W + 1)'(k[LOW_W-1:0]);
    high_plain = s[SUM_W-1:LOW_W] + k[SUM_W-1:LOW_W];
    high_carry = {s[SUM_W-1:LOW_W], 1'b1} + {k[SUM_W-1:LOW_W], 1'b1};
    return {low[LOW_W] ? high_carry[HIGH_W:1] : high_plain, low[LOW_W-1:0]};
  endfunction

  // Add and subtract. The rotation by -j or +j swaps the operand halves and
  // turns one of the two sums into a difference.
  always_comb begin
    word_t u_re;
    word_t u_im;
    word_t x_re;
    word_t x_im;
    word_t opnd_re;
    word_t opnd_im;
    logic  neg_re;
    logic  neg_im;
    sum_t  plus_re;
    sum_t  minus_re;
    sum_t  plus_im;
    sum_t  minus_im;
    sum_t  sum_re;
    sum_t  sum_im;
    sum_t  diff_re;
    sum_t  diff_im;

    u_re = line_data[WIDTH-1:0];
    u_im = line_data[2*WIDTH-1:WIDTH];
    x_re = in_data_i[WIDTH-1:0];
    x_im = in_data_i[2*WIDTH-1:WIDTH];

    opnd_re = rotate_sel[0] ? x_im : x_re;
    opnd_im = rotate_sel[1] ? x_re : x_im;
    neg_re = rotate_sel[2] && INVERSE;
    neg_im = rotate_sel[3] && !INVERSE;

    // u - x + r is u + ~x + 1 + r
    plus_re = add_select(SUM_W'(u_re), SUM_W'(opnd_re), {1'b0, do_round});
    minus_re = add_select(SUM_W'(u_re), ~SUM_W'(opnd_re), {do_round, !do_round});
    plus_im = add_select(SUM_W'(u_im), SUM_W'(opnd_im), {1'b0, do_round});
    minus_im = add_select(SUM_W'(u_im), ~SUM_W'(opnd_im), {do_round, !do_round});

    sum_re = neg_re ? minus_re : plus_re;
    diff_re = neg_re ? plus_re : minus_re;
    sum_im = neg_im ? minus_im : plus_im;
    diff_im = neg_im ? plus_im : minus_im;

    wraps = (sum_re[WIDTH] != sum_re[WIDTH-1]) || (sum_im[WIDTH] != sum_im[WIDTH-1])
        || (diff_re[WIDTH] != diff_re[WIDTH-1]) || (diff_im[WIDTH] != diff_im[WIDTH-1]);

    if (!half_sel[0]) begin
      out_d = line_data;
    end else if (do_round) begin
      out_d = {sum_im[SUM_W-1:1], sum_re[SUM_W-1:1]};
    end else begin
      out_d = {sum_im[WIDTH-1:0], sum_re[WIDTH-1:0]};
    end

    if (!half_sel[1]) begin
      park_d = in_data_i;
    end else if (do_round) begin
      park_d = {diff_im[SUM_W-1:1], diff_re[SUM_W-1:1]};
    end else begin
      park_d = {diff_im[WIDTH-1:0], diff_re[WIDTH-1:0]};
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_tag_q   <= '0;
      out_valid_q  <= 1'b0;
      out_sof_q    <= 1'b0;
      out_n_log2_q <= '0;
      out_shift_q  <= '0;
    end else if (en_i) begin
      park_tag_q   <= in_tag;
      out_valid_q  <= line_tag[TAG_VALID];
      out_sof_q    <= line_tag[TAG_SOF];
      out_n_log2_q <= line_tag[TAG_SIZE+:LOG2_W];
      out_shift_q  <= line_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      park_q <= park_d;
      out_q  <= out_d;
    end
  end

  assign out_next_valid_o  = line_tag[TAG_VALID];
  assign out_next_sof_o    = line_tag[TAG_SOF];
  assign out_next_n_log2_o = line_tag[TAG_SIZE+:LOG2_W];

  assign out_valid_o  = out_valid_q;
  assign out_sof_o    = out_sof_q;
  assign out_n_log2_o = out_n_log2_q;
  assign out_shift_o  = out_shift_q;
  assign out_data_o   = out_q;

  // A second-half word always meets its valid partner from the same frame
  `FBK_ASSERT(a_partner_valid, en_i && second_half |-> line_tag[TAG_VALID] && !in_sof_i)
  `FBK_ASSERT(a_partner_size, en_i && second_half |-> line_tag[TAG_SIZE+:LOG2_W] == in_n_log2_i)

  // A stage without its shift must not overflow the word
  `FBK_ASSERT(a_no_wrap, en_i && second_half && !do_round |-> !wraps)
  `FBK_ASSERT(a_line_en_agrees, line_en_i == en_i)
  `FBK_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `FBK_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `FBK_ASSERT(a_in_tag_known, in_valid_i |-> !$isunknown({in_sof_i, in_n_log2_i}))

endmodule
