// Post-pass of a waveform computation. It reads the stored spectrum O_w in the
// order k + v * N_fft with v innermost, rounds each word by the spectrum shift
// as the multiplier will, and folds |.|_1 over the U copies of bin k into the
// peak and sum short floats of the folded table. The RAM keeps O_w itself.
module fbk_wave_postpass
  import fbk_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic                           abort_i,
    input  logic        [      LOG2_W-1:0] nfft_log2_i,
    input  logic        [             1:0] u_log2_i,
    input  logic signed [             6:0] shift_i,
    output logic                           ram_en_o,
    output logic        [INV_MAX_LOG2-1:0] ram_addr_o,
    input  cpx_inv_t                       ram_rdata_i,
    output logic                           fold_we_o,
    output logic        [FWD_MAX_LOG2-1:0] fold_addr_o,
    output fold_t                          fold_wdata_o,
    output logic                           done_o
);

  `include "fbk_assert.svh"

  localparam int unsigned ABS_W = MANT_W;
  localparam int unsigned SUM_W = ABS_W + 3;
  localparam int unsigned BITS_W = $clog2(SUM_W + 1);
  localparam int unsigned WIDE_W = INV_W + 1;
  localparam int unsigned DRAIN = 9;
  localparam logic signed [MANT_W-1:0] ROUND_MAX = MANT_W'(1) << MANT_PEAK_LOG2;

  // Short float, first half: exponent, truncated mantissa and sticky bit
  typedef struct packed {
    logic [FL_EXP_W-1:0]  exp;
    logic [FL_MANT_W-1:0] floor;
    logic                 sticky;
  } f8_part_t;

  function automatic f8_part_t f8_split(input logic [SUM_W-1:0] value);
    f8_part_t part;
    logic [BITS_W-1:0] len;
    logic [SUM_W-1:0] low_mask;
    len = '0;
    for (int unsigned b = 0; b < SUM_W; b++) begin
      if (value[b]) len = BITS_W'(b + 1);
    end
    if (len <= BITS_W'(FL_MANT_W)) begin
      part.exp = '0;
      part.floor = value[FL_MANT_W-1:0];
      part.sticky = 1'b0;
    end else begin
      part.exp = FL_EXP_W'(len - BITS_W'(FL_MANT_W));
      low_mask = ~({SUM_W{1'b1}} << part.exp);
      part.floor = FL_MANT_W'(value >> part.exp);
      part.sticky = |(value & low_mask);
    end
    return part;
  endfunction

  function automatic fl8_t f8_round(input f8_part_t part);
    fl8_t result;
    logic [FL_MANT_W:0] mant;
    mant = (FL_MANT_W + 1)'(part.floor) + (FL_MANT_W + 1)'(part.sticky);
    if (mant[FL_MANT_W]) begin
      result.mant = FL_MANT_W'(1 << (FL_MANT_W - 1));
      result.exp  = part.exp + FL_EXP_W'(1);
    end else begin
      result.mant = mant[FL_MANT_W-1:0];
      result.exp  = part.exp;
    end
    return result;
  endfunction

  function automatic logic [ABS_W-1:0] magnitude(input logic signed [ABS_W-1:0] value);
    return value[ABS_W-1] ? ABS_W'(-value) : ABS_W'(value);
  endfunction

  // Walk over k and v
  logic run_q;
  logic draining_q;
  logic [3:0] drain_q;
  logic done_q;
  logic [FWD_MAX_LOG2-1:0] k_q;
  logic [2:0] v_q;
  logic [FWD_MAX_LOG2-1:0] k_last;
  logic [2:0] v_last;
  logic issue_last;

  assign k_last = FWD_MAX_LOG2'((IDX_W'(1) << nfft_log2_i) - IDX_W'(1));
  assign v_last = 3'((4'd1 << u_log2_i) - 4'd1);
  assign issue_last = (k_q == k_last) && (v_q == v_last);

  assign ram_en_o = run_q;
  assign ram_addr_o = INV_MAX_LOG2'((IDX_W'(v_q) << nfft_log2_i) | IDX_W'(k_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      draining_q <= 1'b0;
      drain_q <= '0;
      done_q <= 1'b0;
      k_q <= '0;
      v_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        run_q <= 1'b0;
        draining_q <= 1'b0;
      end else if (start_i) begin
        run_q <= 1'b1;
        k_q   <= '0;
        v_q   <= '0;
      end else if (run_q) begin
        if (v_q == v_last) begin
          v_q <= '0;
          k_q <= k_q + FWD_MAX_LOG2'(1);
        end else begin
          v_q <= v_q + 3'd1;
        end
        if (issue_last) begin
          run_q <= 1'b0;
          draining_q <= 1'b1;
          drain_q <= 4'(DRAIN);
        end
      end else if (draining_q) begin
        drain_q <= drain_q - 4'd1;
        if (drain_q == 4'd1) begin
          draining_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Rounding by the spectrum shift, fixed for the pass
  logic [2:0] right_q;
  logic [4:0] left_q;
  logic signed [WIDE_W-1:0] half_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      if (shift_i > 7'sd0) begin
        right_q <= 3'(shift_i);
        left_q  <= '0;
        half_q  <= WIDE_W'(1) << (shift_i - 7'sd1);
      end else begin
        right_q <= '0;
        left_q  <= 5'(-shift_i);
        half_q  <= '0;
      end
    end
  end

  // Pipeline tags: valid, first and last fold, bin. The RAM answers two
  // cycles after the read, so the tags wait a cycle in the read stage.
  logic read_q;
  logic read_first_q;
  logic read_last_q;
  logic [FWD_MAX_LOG2-1:0] read_k_q;
  logic [5:0] valid_q;
  logic [3:0] first_q;
  logic [4:0] last_q;
  logic [FWD_MAX_LOG2-1:0] k_tag_q[6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      valid_q <= '0;
    end else if (abort_i) begin
      read_q  <= 1'b0;
      valid_q <= '0;
    end else begin
      read_q  <= run_q;
      valid_q <= {valid_q[4:0], read_q};
    end
  end

  always_ff @(posedge clk_i) begin
    read_first_q <= v_q == '0;
    read_last_q <= v_q == v_last;
    read_k_q <= k_q;
    first_q <= {first_q[2:0], read_first_q};
    last_q <= {last_q[3:0], read_last_q};
    k_tag_q[0] <= read_k_q;
    for (int unsigned i = 1; i < 6; i++) k_tag_q[i] <= k_tag_q[i-1];
  end

  // Read data, rounding, |.|_1, fold, short float in two steps
  cpx_inv_t word_q;
  logic signed [MANT_W-1:0] round_re_q;
  logic signed [MANT_W-1:0] round_im_q;
  logic [ABS_W-1:0] abs_q;
  logic [ABS_W-1:0] peak_q;
  logic [SUM_W-1:0] sum_q;
  f8_part_t peak_part_q;
  f8_part_t sum_part_q;
  logic fold_we_q;
  logic [FWD_MAX_LOG2-1:0] fold_addr_q;
  fold_t fold_wdata_q;

  // A pass shifts one way only, so the rounding shift right and the plain
  // shift left are built side by side and selected, not chained.
  logic shift_left;
  logic signed [MANT_W-1:0] right_re;
  logic signed [MANT_W-1:0] right_im;
  logic signed [MANT_W-1:0] left_re;
  logic signed [MANT_W-1:0] left_im;

  assign shift_left = left_q != '0;
  assign right_re = MANT_W'((WIDE_W'(word_q.re) + half_q) >>> right_q);
  assign right_im = MANT_W'((WIDE_W'(word_q.im) + half_q) >>> right_q);
  assign left_re = MANT_W'(WIDE_W'(word_q.re)) <<< left_q;
  assign left_im = MANT_W'(WIDE_W'(word_q.im)) <<< left_q;

  always_ff @(posedge clk_i) begin
    word_q <= ram_rdata_i;
    round_re_q <= shift_left ? left_re : right_re;
    round_im_q <= shift_left ? left_im : right_im;
    abs_q <= magnitude(round_re_q) + magnitude(round_im_q);
    if (first_q[3]) begin
      peak_q <= abs_q;
      sum_q  <= SUM_W'(abs_q);
    end else begin
      if (abs_q > peak_q) peak_q <= abs_q;
      sum_q <= sum_q + SUM_W'(abs_q);
    end
    peak_part_q  <= f8_split(SUM_W'(peak_q));
    sum_part_q   <= f8_split(sum_q);
    fold_addr_q  <= k_tag_q[5];
    fold_wdata_q <= {f8_round(sum_part_q), f8_round(peak_part_q)};
  end

  // Write at the last fold of each bin
  logic emit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= 1'b0;
      fold_we_q <= 1'b0;
    end else if (abort_i) begin
      emit_q <= 1'b0;
      fold_we_q <= 1'b0;
    end else begin
      emit_q <= valid_q[4] && last_q[4];
      fold_we_q <= emit_q;
    end
  end

  assign fold_we_o = fold_we_q;
  assign fold_addr_o = fold_addr_q;
  assign fold_wdata_o = fold_wdata_q;
  assign done_o = done_q;

  // Assertions
  `FBK_ASSERT(a_start_idle, start_i |-> !run_q && !draining_q)
  `FBK_ASSERT(a_shift_range, start_i |-> shift_i >= -7'sd22 && shift_i <= 7'sd6)
  `FBK_ASSERT(a_sizes, start_i |-> 32'(nfft_log2_i) + 32'(u_log2_i) <= INV_MAX_LOG2)
  `FBK_ASSERT(
      a_round_range,
      valid_q[2] |-> round_re_q >= -ROUND_MAX && round_re_q <= ROUND_MAX && round_im_q >= -ROUND_MAX && round_im_q <= ROUND_MAX)
  `FBK_ASSERT(a_done_drained, done_o |-> valid_q == '0 && !emit_q && !fold_we_q)
  `FBK_ASSERT_KNOWN(a_known, {ram_en_o, fold_we_o, done_o})

endmodule
