// Real-input split of a landed spectrum, in place in its buffer. A buffer is
// kept as two banks, the low and the high half of the bins, so bins k and
// N - k always sit in different banks. The pass reads one pair every other
// cycle, forms both results from one complex multiply and writes them back in
// the cycles between, N_fft cycles per record. The results also go out to the
// record statistics, one bin per cycle.
module fbk_fwd_split
  import fbk_pkg::*;
#(
    localparam int unsigned ROW_W = FWD_MAX_LOG2 - 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Landed real-mode record
    input  logic                        req_i,
    input  logic                        req_buf_i,
    input  logic     [      LOG2_W-1:0] req_n_log2_i,
    input  logic                        req_slot_i,
    input  logic                        hold_i,
    // Both banks of one spectrum buffer
    output logic                        ram_en_o,
    output logic                        ram_we_o,
    output logic                        ram_buf_o,
    output logic     [       ROW_W-1:0] ram_row_lo_o,
    output logic     [       ROW_W-1:0] ram_row_hi_o,
    output cpx_fwd_t                    ram_wdata_lo_o,
    output cpx_fwd_t                    ram_wdata_hi_o,
    input  cpx_fwd_t                    ram_rdata_lo_i,
    input  cpx_fwd_t                    ram_rdata_hi_i,
    // Split bins to the statistics
    output logic                        bin_valid_o,
    output logic                        bin_sof_o,
    output logic                        bin_eof_o,
    output logic                        bin_buf_o,
    output logic                        bin_slot_o,
    output logic     [FWD_MAX_LOG2-1:0] bin_addr_o,
    output cpx_fwd_t                    bin_data_o
);

  `include "fbk_assert.svh"

  localparam int unsigned SUM_W = FWD_W + 1;
  localparam int unsigned PROD_W = SUM_W + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned ROT_W = ACC_W - TW_FRAC;
  localparam int unsigned Y_W = ROT_W + 1;
  localparam int unsigned MUL_STAGES = 3;
  localparam logic [INV_MAX_LOG2-1:0] TW_HALF_BIN = INV_MAX_LOG2'(TW_QUARTER);

  // Cycles after the read at which each step works on a pair
  localparam int unsigned STEP_DATA = 1;
  localparam int unsigned STEP_SUMS = 2;
  localparam int unsigned STEP_MUL = 3;
  localparam int unsigned STEP_PROD = STEP_MUL + MUL_STAGES;
  localparam int unsigned STEP_ROUND = STEP_PROD + 1;
  localparam int unsigned STEP_OUT = STEP_ROUND + 1;
  localparam int unsigned STEP_WRITE = STEP_OUT + 1;

  // Reads fall in even cycles only, so the write step must be odd
  if (STEP_WRITE % 2 != 1) begin : g_step_check
    $error("fbk_fwd_split: write step must be odd");
  end

  // The hold lead of the spectrum buffers counts on this bin latency
  if (STEP_WRITE + 1 != SPLIT_BIN_LATENCY) begin : g_latency_check
    $error("fbk_fwd_split: bin latency differs from SPLIT_BIN_LATENCY");
  end

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [Y_W-1:0] y_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic              buf_idx;
    logic              slot;
    logic [LOG2_W-1:0] n_log2;
    logic [ROW_W-1:0]  pair;
  } ctrl_t;

  function automatic logic [ROW_W-1:0] half_mask(input logic [LOG2_W-1:0] n_log2);
    return ROW_W'({ROW_W{1'b1}} >> (LOG2_W'(FWD_MAX_LOG2) - n_log2));
  endfunction

  // Row of bin N - k in the high bank for row k of the low bank
  function automatic logic [ROW_W-1:0] mirror_row(input logic [ROW_W-1:0] row,
                                                  input logic [LOG2_W-1:0] n_log2);
    return (ROW_W'(0) - row) & half_mask(n_log2);
  endfunction

  function automatic rot_t round_rot(input acc_t x);
    acc_t sum;
    sum = x + (ACC_W'(1) <<< (TW_FRAC - 1));
    return rot_t'(sum >>> TW_FRAC);
  endfunction

  function automatic y_t round_half(input y_t x);
    y_t sum;
    sum = x + Y_W'(1);
    return sum >>> 1;
  endfunction

  function automatic logic fits(input y_t x);
    return x >= -(Y_W'(1) <<< (FWD_W - 1)) && x < (Y_W'(1) <<< (FWD_W - 1));
  endfunction

  // Pass sequencing
  logic               phase_q;
  logic               pend_q;
  logic               pend_buf_q;
  logic               pend_slot_q;
  logic  [LOG2_W-1:0] pend_n_log2_q;
  logic               run_q;
  logic               run_buf_q;
  logic               run_slot_q;
  logic  [LOG2_W-1:0] run_n_log2_q;
  logic  [ ROW_W-1:0] pair_q;
  logic               start;
  logic               read;
  logic               last_pair;
  ctrl_t              ctrl_d;
  ctrl_t              ctrl_q        [1:STEP_WRITE];

  // Reads go in cycles with phase_q low and writes in the others. hold_i
  // stops new reads while a complex record lands, from SPLIT_BIN_LATENCY
  // cycles before its first bin, because that record feeds the statistics
  // as it lands. A held pass resumes where it stopped.
  assign start = pend_q && !run_q && phase_q && !hold_i;
  assign read = run_q && !phase_q && !hold_i;
  assign last_pair = (pair_q == half_mask(run_n_log2_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= 1'b0;
      pend_q        <= 1'b0;
      pend_buf_q    <= 1'b0;
      pend_slot_q   <= 1'b0;
      pend_n_log2_q <= '0;
      run_q         <= 1'b0;
      run_buf_q     <= 1'b0;
      run_slot_q    <= 1'b0;
      run_n_log2_q  <= '0;
      pair_q        <= '0;
    end else begin
      phase_q <= !phase_q;
      if (req_i) begin
        pend_q        <= 1'b1;
        pend_buf_q    <= req_buf_i;
        pend_slot_q   <= req_slot_i;
        pend_n_log2_q <= req_n_log2_i;
      end else if (start) begin
        pend_q <= 1'b0;
      end
      if (start) begin
        run_q        <= 1'b1;
        run_buf_q    <= pend_buf_q;
        run_slot_q   <= pend_slot_q;
        run_n_log2_q <= pend_n_log2_q;
        pair_q       <= '0;
      end else if (read) begin
        pair_q <= pair_q + 1'b1;
        if (last_pair) run_q <= 1'b0;
      end
    end
  end

  assign ctrl_d = '{
          valid: read,
          first: pair_q == '0,
          last: last_pair,
          buf_idx: run_buf_q,
          slot: run_slot_q,
          n_log2: run_n_log2_q,
          pair: pair_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '{default: '0};
    end else begin
      ctrl_q[1] <= ctrl_d;
      for (int unsigned i = 2; i <= STEP_WRITE; i++) ctrl_q[i] <= ctrl_q[i-1];
    end
  end

  // Twiddle W(k, 2N), and W(N/2, 2N) for the pair of bins 0 and N/2
  logic    [INV_MAX_LOG2-1:0] tw_idx;
  cpx_tw_t                    tw;

  assign tw_idx = (pair_q == '0) ? TW_HALF_BIN
                                 : INV_MAX_LOG2'(pair_q) << (LOG2_W'(INV_MAX_LOG2 - 1) - run_n_log2_q);

  // The ROM registers the index itself. It is enabled in the read and the two
  // steps after it only, and its output is taken at STEP_MUL, before the
  // lookups of the cycles between reads reach it.
  fbk_twiddle_rom #(
      .IDX_REG(1'b1)
  ) u_twiddle (
      .clk_i(clk_i),
      .en_i (read || ctrl_q[STEP_DATA].valid || ctrl_q[STEP_SUMS].valid),
      .idx_i(tw_idx),
      .tw_o (tw)
  );

  // Pair from both banks. Bin 0 passes unchanged, and bin N/2 pairs with
  // itself, so the first pair feeds the high word to both inputs.
  cpx_fwd_t low_q;
  cpx_fwd_t high_q;
  cpx_fwd_t dc_q;

  always_ff @(posedge clk_i) begin
    if (ctrl_q[STEP_DATA].valid) begin
      low_q  <= ctrl_q[STEP_DATA].first ? ram_rdata_hi_i : ram_rdata_lo_i;
      high_q <= ram_rdata_hi_i;
      if (ctrl_q[STEP_DATA].first) dc_q <= ram_rdata_lo_i;
    end
  end

  // S = A + B and D = A - B with A = Z[k], B = conj(Z[N - k])
  sum_t sum_re_q  [STEP_MUL:STEP_OUT];
  sum_t sum_im_q  [STEP_MUL:STEP_OUT];
  sum_t diff_re_q;
  sum_t diff_im_q;

  always_ff @(posedge clk_i) begin
    if (ctrl_q[STEP_SUMS].valid) begin
      sum_re_q[STEP_MUL] <= SUM_W'(low_q.re) + SUM_W'(high_q.re);
      sum_im_q[STEP_MUL] <= SUM_W'(low_q.im) - SUM_W'(high_q.im);
      diff_re_q          <= SUM_W'(low_q.re) - SUM_W'(high_q.re);
      diff_im_q          <= SUM_W'(low_q.im) + SUM_W'(high_q.im);
    end
    for (int unsigned i = STEP_MUL + 1; i <= STEP_OUT; i++) begin
      if (ctrl_q[i-1].valid) begin
        sum_re_q[i] <= sum_re_q[i-1];
        sum_im_q[i] <= sum_im_q[i-1];
      end
    end
  end

  // Products of D and W
  logic signed [PROD_W-1:0] prod_rr;
  logic signed [PROD_W-1:0] prod_ii;
  logic signed [PROD_W-1:0] prod_ri;
  logic signed [PROD_W-1:0] prod_ir;

  fbk_mul #(
      .A_W   (SUM_W),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_rr (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (diff_re_q),
      .b_i  (tw.re),
      .p_o  (prod_rr)
  );

  fbk_mul #(
      .A_W   (SUM_W),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ii (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (diff_im_q),
      .b_i  (tw.im),
      .p_o  (prod_ii)
  );

  fbk_mul #(
      .A_W   (SUM_W),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ri (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (diff_re_q),
      .b_i  (tw.im),
      .p_o  (prod_ri)
  );

  fbk_mul #(
      .A_W   (SUM_W),
      .B_W   (TW_W),
      .STAGES(MUL_STAGES)
  ) u_mul_ir (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (diff_im_q),
      .b_i  (tw.re),
      .p_o  (prod_ir)
  );

  // Twiddle sums, then T rounded. Bin N - k sees D and W conjugated and
  // negated, which gives the same real sum and the negated imaginary one.
  acc_t acc_re_q;
  acc_t acc_im_q;
  rot_t rot_re_q;
  rot_t rot_im_q;
  rot_t rot_mirror_im_q;

  always_ff @(posedge clk_i) begin
    if (ctrl_q[STEP_PROD].valid) begin
      acc_re_q <= ACC_W'(prod_rr) - ACC_W'(prod_ii);
      acc_im_q <= ACC_W'(prod_ri) + ACC_W'(prod_ir);
    end
    if (ctrl_q[STEP_ROUND].valid) begin
      rot_re_q        <= round_rot(acc_re_q);
      rot_im_q        <= round_rot(acc_im_q);
      rot_mirror_im_q <= round_rot(-acc_im_q);
    end
  end

  // Y[k] and Y[N - k]
  y_t       low_re;
  y_t       low_im;
  y_t       high_re;
  y_t       high_im;
  cpx_fwd_t y_low_q;
  cpx_fwd_t y_high_q;

  assign low_re  = round_half(Y_W'(sum_re_q[STEP_OUT]) + Y_W'(rot_im_q));
  assign low_im  = round_half(Y_W'(sum_im_q[STEP_OUT]) - Y_W'(rot_re_q));
  assign high_re = round_half(Y_W'(sum_re_q[STEP_OUT]) + Y_W'(rot_mirror_im_q));
  assign high_im = round_half(-Y_W'(sum_im_q[STEP_OUT]) - Y_W'(rot_re_q));

  always_ff @(posedge clk_i) begin
    if (ctrl_q[STEP_OUT].valid) begin
      if (ctrl_q[STEP_OUT].first) begin
        y_low_q <= dc_q;
      end else begin
        y_low_q.re <= FWD_W'(low_re);
        y_low_q.im <= FWD_W'(low_im);
      end
      y_high_q.re <= FWD_W'(high_re);
      y_high_q.im <= FWD_W'(high_im);
    end
  end

  // Write-back
  logic [ROW_W-1:0] write_row_hi_q;
  logic [FWD_MAX_LOG2-1:0] high_bin_q;
  logic write;

  always_ff @(posedge clk_i) begin
    if (ctrl_q[STEP_OUT].valid) begin
      write_row_hi_q <= mirror_row(ctrl_q[STEP_OUT].pair, ctrl_q[STEP_OUT].n_log2);
      high_bin_q <= (FWD_MAX_LOG2'(1) << (ctrl_q[STEP_OUT].n_log2 - 1'b1))
          | FWD_MAX_LOG2'(mirror_row(
          ctrl_q[STEP_OUT].pair, ctrl_q[STEP_OUT].n_log2
      ));
    end
  end

  assign write          = ctrl_q[STEP_WRITE].valid;
  assign ram_en_o       = read || write;
  assign ram_we_o       = write;
  assign ram_buf_o      = write ? ctrl_q[STEP_WRITE].buf_idx : run_buf_q;
  assign ram_row_lo_o   = write ? ctrl_q[STEP_WRITE].pair : pair_q;
  assign ram_row_hi_o   = write ? write_row_hi_q : mirror_row(pair_q, run_n_log2_q);
  assign ram_wdata_lo_o = y_low_q;
  assign ram_wdata_hi_o = y_high_q;

  // Bins to the statistics, the low bin of a pair first
  logic                    bin_valid_q;
  logic                    bin_sof_q;
  logic                    bin_eof_q;
  logic                    bin_high_q;
  logic                    bin_buf_q;
  logic                    bin_slot_q;
  logic [FWD_MAX_LOG2-1:0] bin_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
      bin_sof_q   <= 1'b0;
      bin_eof_q   <= 1'b0;
      bin_high_q  <= 1'b0;
      bin_buf_q   <= 1'b0;
      bin_slot_q  <= 1'b0;
      bin_addr_q  <= '0;
    end else begin
      bin_valid_q <= ctrl_q[STEP_OUT].valid || ctrl_q[STEP_WRITE].valid;
      bin_sof_q   <= ctrl_q[STEP_OUT].valid && ctrl_q[STEP_OUT].first;
      bin_eof_q   <= ctrl_q[STEP_WRITE].valid && ctrl_q[STEP_WRITE].last;
      bin_high_q  <= ctrl_q[STEP_WRITE].valid;
      if (ctrl_q[STEP_OUT].valid) begin
        bin_buf_q  <= ctrl_q[STEP_OUT].buf_idx;
        bin_slot_q <= ctrl_q[STEP_OUT].slot;
        bin_addr_q <= FWD_MAX_LOG2'(ctrl_q[STEP_OUT].pair);
      end else if (ctrl_q[STEP_WRITE].valid) begin
        bin_addr_q <= high_bin_q;
      end
    end
  end

  assign bin_valid_o = bin_valid_q;
  assign bin_sof_o   = bin_sof_q;
  assign bin_eof_o   = bin_eof_q;
  assign bin_buf_o   = bin_buf_q;
  assign bin_slot_o  = bin_slot_q;
  assign bin_addr_o  = bin_addr_q;
  assign bin_data_o  = bin_high_q ? y_high_q : y_low_q;

  // Requests and sequencing
  `FBK_ASSERT(a_one_pending, req_i |-> !pend_q)
  `FBK_ASSERT(a_req_size, req_i |-> 32'(req_n_log2_i) inside {[NFFT_MIN_LOG2 : FWD_MAX_LOG2]})
  `FBK_ASSERT(a_read_even, read |-> !phase_q)
  `FBK_ASSERT(a_read_write_apart, !(read && write))
  `FBK_ASSERT(a_pairs_apart, !(ctrl_q[STEP_OUT].valid && ctrl_q[STEP_WRITE].valid))
  `FBK_COVER(c_start_on_end, start && ctrl_q[1].valid)
  `FBK_COVER(c_held, pend_q && !run_q && hold_i)
  `FBK_COVER(c_paused, run_q && !phase_q && hold_i)

  // Every component of Y stays below 1.28 * 2^27, so 29 bits hold it
  `FBK_ASSERT(a_y_range, ctrl_q[STEP_OUT].valid |-> fits(low_re) && fits(low_im) && fits(high_re
                         ) && fits(high_im))

  // Known values
  `FBK_ASSERT_KNOWN(a_req_known, {req_i, hold_i})
  `FBK_ASSERT(a_req_fields_known, req_i |-> !$isunknown({req_buf_i, req_slot_i, req_n_log2_i}))
  `FBK_ASSERT(a_rdata_known, ctrl_q[STEP_DATA].valid |-> !$isunknown
                             ({ram_rdata_lo_i, ram_rdata_hi_i}))
  `FBK_ASSERT_KNOWN(a_ram_ctrl_known, {ram_en_o, ram_we_o})
  `FBK_ASSERT(a_ram_addr_known, ram_en_o |-> !$isunknown({ram_buf_o, ram_row_lo_o, ram_row_hi_o}))
  `FBK_ASSERT(a_wdata_known, ram_we_o |-> !$isunknown({ram_wdata_lo_o, ram_wdata_hi_o}))
  `FBK_ASSERT(a_bin_known, bin_valid_o |-> !$isunknown({bin_data_o, bin_addr_o, bin_slot_o}))

endmodule
