// Limit checks of a COMMIT on a register set and the waveform sizes it will
// run with. The inputs are sampled with start_i and the cause comes out three
// cycles later: sizes and the fill length F first, then the sums and compares,
// then the cause in the order of the checks table.
`include "fbk_assert.svh"

module fbk_commit_check
  import fbk_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The noise gate and PRI_CYCLES take no part in these checks
    input  regset_t  rs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wavecfg_t wc_i,
    output logic     done_o,
    output cause_e   cause_o
);

  localparam int unsigned SUM_W = IDX_W + 1;
  localparam int unsigned NFFT_MIN = 1 << NFFT_MIN_LOG2;
  localparam int unsigned UM_MAX = GAIN_MAX_N;

  logic [      2:0] valid_q;

  // Stage 1: sizes and fill length
  logic             size_bad_d;
  logic [SUM_W-1:0] nfft_d;
  logic [SUM_W-1:0] span_d;
  logic [SUM_W-1:0] fill_d;
  logic [SUM_W-1:0] keep_d;
  logic [SUM_W-1:0] blank_up_d;
  logic [SUM_W-1:0] round_d;
  logic [ LOG2_W:0] log2_span;

  logic             size_bad_q;
  logic [SUM_W-1:0] nfft_q;
  logic [SUM_W-1:0] span_q;
  logic [SUM_W-1:0] fill_q;
  logic [SUM_W-1:0] keep_q;
  logic [SUM_W-1:0] blank_up_q;
  logic [SUM_W-1:0] l_u_q;
  logic [SUM_W-1:0] n_rec_q;
  logic [SUM_W-1:0] m_q;
  logic             zmf_q;
  logic             real_q;
  logic             mask_bad_q;

  assign log2_span = {1'b0, wc_i.nfft_log2} + (LOG2_W + 1)'(wc_i.u_log2);

  always_comb begin
    size_bad_d = (wc_i.nfft_log2 < LOG2_W'(NFFT_MIN_LOG2)) ||
        (wc_i.nfft_log2 > LOG2_W'(FWD_MAX_LOG2)) || (log2_span > (LOG2_W + 1)'(INV_MAX_LOG2));

    // Keep the shifts in range even for a size that fails, so the later stages
    // see no wrapped values.
    nfft_d = size_bad_d ? SUM_W'(NFFT_MIN) : SUM_W'(1) << wc_i.nfft_log2;
    span_d = size_bad_d ? SUM_W'(NFFT_MIN) : SUM_W'(1) << log2_span;

    // F = ceil((L_u - 1) / U) = (L_u + U - 2) >> u, for L_u >= 1
    round_d = (SUM_W'(1) << wc_i.u_log2) - SUM_W'(2);
    fill_d = (SUM_W'(wc_i.l_u) + round_d) >> wc_i.u_log2;

    keep_d = SUM_W'(rs_i.n_rec) - SUM_W'(rs_i.m);
    blank_up_d = SUM_W'(rs_i.m) << wc_i.u_log2;
  end

  always_ff @(posedge clk_i) begin
    size_bad_q <= size_bad_d;
    nfft_q <= nfft_d;
    span_q <= span_d;
    fill_q <= fill_d;
    keep_q <= keep_d;
    blank_up_q <= blank_up_d;
    l_u_q <= SUM_W'(wc_i.l_u);
    n_rec_q <= SUM_W'(rs_i.n_rec);
    m_q <= SUM_W'(rs_i.m);
    zmf_q <= rs_i.zmf;
    real_q <= rs_i.real_mode;
    mask_bad_q <= rs_i.ch_mask == '0;
  end

  // Stage 2: sums and compares
  logic             range_bad_d;
  logic [SUM_W-1:0] left_d;
  logic [SUM_W-1:0] right_d;
  logic             fill_keep_bad_d;

  logic             range_bad_q;
  logic [SUM_W-1:0] left_q;
  logic [SUM_W-1:0] right_q;
  logic             fill_keep_bad_q;
  logic             fill_exempt_q;
  logic             zmf2_q;
  logic             mask_bad2_q;

  always_comb begin
    range_bad_d = size_bad_q || real_q || (n_rec_q == '0) || (n_rec_q > nfft_q) ||
        (m_q >= n_rec_q) || (l_u_q == '0) || (l_u_q > span_q) ||
        (blank_up_q > SUM_W'(UM_MAX));
    left_d = n_rec_q + fill_q;
    right_d = nfft_q + m_q;
    fill_keep_bad_d = fill_q > keep_q;
  end

  always_ff @(posedge clk_i) begin
    range_bad_q <= range_bad_d;
    left_q <= left_d;
    right_q <= right_d;
    fill_keep_bad_q <= fill_keep_bad_d;
    fill_exempt_q <= (m_q == '0) && (n_rec_q == nfft_q);
    zmf2_q <= zmf_q;
    mask_bad2_q <= mask_bad_q;
  end

  // Stage 3: cause in table order
  logic   fill_bad;
  cause_e cause_d;
  cause_e cause_q;

  always_comb begin
    if (zmf2_q) begin
      fill_bad = left_q > right_q;
    end else begin
      fill_bad = !fill_exempt_q && ((left_q > right_q) || fill_keep_bad_q);
    end

    if (range_bad_q) begin
      cause_d = CAUSE_RANGE;
    end else if (fill_bad) begin
      cause_d = CAUSE_FILL;
    end else if (mask_bad2_q) begin
      cause_d = CAUSE_MASK;
    end else begin
      cause_d = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    cause_q <= cause_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], start_i};
    end
  end

  assign done_o  = valid_q[2];
  assign cause_o = cause_q;

  // Assertions
  `FBK_ASSERT(StartSpacedA, start_i |-> valid_q == '0)
  `FBK_ASSERT_KNOWN(DoneKnownA, done_o)
  `FBK_ASSERT_KNOWN(CauseKnownA, done_o ? cause_o : CAUSE_NONE)

endmodule
