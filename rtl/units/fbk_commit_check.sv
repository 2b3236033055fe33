// Limit checks of a COMMIT on a register set and the waveform sizes it will
// run with. The inputs are sampled with start_i and the result comes out four
// cycles later: sizes, fill length and channel count first, then sums, then the
// budget products and the early causes, and last the budget compares. The gain
// table check is reported on its own because NOT_LOADED ranks between them.
`include "fbk_assert.svh"

module fbk_commit_check
  import fbk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The noise gate takes no part in these checks
    input  regset_t              rs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wavecfg_t             wc_i,
    input  logic     [IDX_W-1:0] gain_len_i,
    output logic                 done_o,
    output cause_e               cause_o,
    output logic                 gain_short_o
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned SUM_W = IDX_W + 1;
  localparam int unsigned NFFT_MIN = 1 << NFFT_MIN_LOG2;
  localparam int unsigned UM_MAX = GAIN_MAX_N;
  localparam int unsigned CHAN_W = $clog2(NUM_CH + 1);

  // Budget terms. 19*PRI_CYCLES is the widest of them, and a frame needs at
  // most 2*N_fft + U*N_fft + FWD_HOLD.
  localparam int unsigned BUDGET_W = PRI_CYC_W + 5;
  localparam int unsigned FRAME_W = SUM_W + 1;
  localparam int unsigned WF_RESERVE = INV_MAX_N;

  logic [   DEPTH-1:0] valid_q;

  // Stage 1: sizes, fill length, channel count
  logic                size_bad_d;
  logic [   SUM_W-1:0] nfft_d;
  logic [   SUM_W-1:0] span_d;
  logic [    LOG2_W:0] span_log2_d;
  logic [   SUM_W-1:0] fill_d;
  logic [   SUM_W-1:0] keep_d;
  logic [   SUM_W-1:0] blank_up_d;
  logic [   SUM_W-1:0] fill_by_u    [4];
  logic [    LOG2_W:0] log2_span;
  logic [BUDGET_W-1:0] pri_19_d;

  logic                size_bad_q;
  logic [   SUM_W-1:0] nfft_q;
  logic [   SUM_W-1:0] span_q;
  logic [    LOG2_W:0] span_log2_q;
  logic [   SUM_W-1:0] fill_q;
  logic [   SUM_W-1:0] keep_q;
  logic [   SUM_W-1:0] blank_up_q;
  logic [   SUM_W-1:0] l_u_q;
  logic [   SUM_W-1:0] n_rec_q;
  logic [   SUM_W-1:0] m_q;
  logic                zmf_q;
  logic                real_q;
  logic                mask_bad_q;
  logic [  CHAN_W-1:0] chans_q;
  logic [BUDGET_W-1:0] pri_19_q;
  logic [BUDGET_W-1:0] pri_2_q;
  logic                gain_short_q;

  assign log2_span = {1'b0, wc_i.nfft_log2} + (LOG2_W + 1)'(wc_i.u_log2);

  always_comb begin
    size_bad_d = (wc_i.nfft_log2 < LOG2_W'(NFFT_MIN_LOG2)) ||
        (wc_i.nfft_log2 > LOG2_W'(FWD_MAX_LOG2)) || (log2_span > (LOG2_W + 1)'(INV_MAX_LOG2));

    // Keep the shifts in range even for a size that fails, so the later stages
    // see no wrapped values.
    nfft_d = size_bad_d ? SUM_W'(NFFT_MIN) : SUM_W'(1) << wc_i.nfft_log2;
    span_d = size_bad_d ? SUM_W'(NFFT_MIN) : SUM_W'(1) << log2_span;
    span_log2_d = size_bad_d ? (LOG2_W + 1)'(NFFT_MIN_LOG2) : log2_span;

    // F = ceil((L_u - 1) / U) = (L_u + U - 2) >> u, for L_u >= 1. The four
    // sums with a constant are formed side by side and u only selects.
    for (int unsigned u = 0; u < 4; u++) begin
      fill_by_u[u] = (SUM_W'(wc_i.l_u) + SUM_W'((1 << u) - 2)) >> u;
    end
    fill_d = fill_by_u[wc_i.u_log2];

    keep_d = SUM_W'(rs_i.n_rec) - SUM_W'(rs_i.m);
    blank_up_d = SUM_W'(rs_i.m) << wc_i.u_log2;

    pri_19_d = (BUDGET_W'(rs_i.pri_cycles) << 4) + (BUDGET_W'(rs_i.pri_cycles) << 1) +
        BUDGET_W'(rs_i.pri_cycles);
  end

  always_ff @(posedge clk_i) begin
    size_bad_q <= size_bad_d;
    nfft_q <= nfft_d;
    span_q <= span_d;
    span_log2_q <= span_log2_d;
    fill_q <= fill_d;
    keep_q <= keep_d;
    blank_up_q <= blank_up_d;
    l_u_q <= SUM_W'(wc_i.l_u);
    n_rec_q <= SUM_W'(rs_i.n_rec);
    m_q <= SUM_W'(rs_i.m);
    zmf_q <= rs_i.zmf;
    real_q <= rs_i.real_mode;
    mask_bad_q <= rs_i.ch_mask == '0;
    chans_q <= CHAN_W'($countones(rs_i.ch_mask));
    pri_19_q <= pri_19_d;
    pri_2_q <= BUDGET_W'(rs_i.pri_cycles) << 1;
    gain_short_q <= rs_i.zmf && (blank_up_d > SUM_W'(gain_len_i));
  end

  // Stage 2: sums and compares
  logic                range_bad_d;
  logic [   SUM_W-1:0] left_d;
  logic [   SUM_W-1:0] right_d;
  logic                fill_keep_bad_d;
  logic [BUDGET_W-1:0] inv_need_d;
  logic [ FRAME_W-1:0] fwd_frame_d;

  logic                range_bad_q;
  logic [   SUM_W-1:0] left_q;
  logic [   SUM_W-1:0] right_q;
  logic                fill_keep_bad_q;
  logic                fill_exempt_q;
  logic                zmf2_q;
  logic                mask_bad2_q;
  logic [BUDGET_W-1:0] inv_need_q;
  logic [ FRAME_W-1:0] fwd_frame_q;
  logic [  CHAN_W-1:0] chans2_q;
  logic [BUDGET_W-1:0] pri_19_2_q;
  logic [BUDGET_W-1:0] pri_2_2_q;
  logic                gain_short2_q;

  always_comb begin
    range_bad_d = size_bad_q || (n_rec_q == '0) || (n_rec_q > nfft_q) || (m_q >= n_rec_q) ||
        (l_u_q == '0) || (l_u_q > span_q) || (blank_up_q > SUM_W'(UM_MAX));
    left_d = n_rec_q + fill_q;
    right_d = nfft_q + m_q;
    fill_keep_bad_d = fill_q > keep_q;

    // C*U*N_fft plus one waveform frame, and the spectrum buffer hold per record
    inv_need_d = (BUDGET_W'(chans_q) << span_log2_q) + BUDGET_W'(WF_RESERVE);
    fwd_frame_d = (FRAME_W'(nfft_q) << real_q) + FRAME_W'(span_q) + FRAME_W'(FWD_HOLD);
  end

  always_ff @(posedge clk_i) begin
    range_bad_q <= range_bad_d;
    left_q <= left_d;
    right_q <= right_d;
    fill_keep_bad_q <= fill_keep_bad_d;
    fill_exempt_q <= (m_q == '0) && (n_rec_q == nfft_q);
    zmf2_q <= zmf_q;
    mask_bad2_q <= mask_bad_q;
    inv_need_q <= inv_need_d;
    fwd_frame_q <= fwd_frame_d;
    chans2_q <= chans_q;
    pri_19_2_q <= pri_19_q;
    pri_2_2_q <= pri_2_q;
    gain_short2_q <= gain_short_q;
  end

  // Stage 3: early causes and budget products
  logic                  fill_bad;
  cause_e                early_d;
  logic   [BUDGET_W-1:0] inv_use_d;
  logic   [BUDGET_W-1:0] fwd_use_d;

  cause_e                early_q;
  logic   [BUDGET_W-1:0] inv_use_q;
  logic   [BUDGET_W-1:0] fwd_use_q;
  logic   [BUDGET_W-1:0] pri_19_3_q;
  logic   [BUDGET_W-1:0] pri_2_3_q;
  logic                  gain_short3_q;

  always_comb begin
    if (zmf2_q) begin
      fill_bad = left_q > right_q;
    end else begin
      fill_bad = !fill_exempt_q && ((left_q > right_q) || fill_keep_bad_q);
    end

    if (range_bad_q) begin
      early_d = CAUSE_RANGE;
    end else if (fill_bad) begin
      early_d = CAUSE_FILL;
    end else if (mask_bad2_q) begin
      early_d = CAUSE_MASK;
    end else begin
      early_d = CAUSE_NONE;
    end

    // 20*x as 16*x + 4*x, and C*frame from the four bits of C
    inv_use_d = (inv_need_q << 4) + (inv_need_q << 2);
    fwd_use_d = '0;
    for (int b = 0; b < CHAN_W; b++) begin
      if (chans2_q[b]) begin
        fwd_use_d = fwd_use_d + (BUDGET_W'(fwd_frame_q) << b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    early_q <= early_d;
    inv_use_q <= inv_use_d;
    fwd_use_q <= fwd_use_d;
    pri_19_3_q <= pri_19_2_q;
    pri_2_3_q <= pri_2_2_q;
    gain_short3_q <= gain_short2_q;
  end

  // Stage 4: budget compares and the cause in table order
  logic   budget_bad;
  cause_e cause_d;
  cause_e cause_q;
  logic   gain_short4_q;

  assign budget_bad = (inv_use_q > pri_19_3_q) || (fwd_use_q > pri_2_3_q);

  always_comb begin
    if (early_q != CAUSE_NONE) begin
      cause_d = early_q;
    end else if (budget_bad) begin
      cause_d = CAUSE_BUDGET;
    end else begin
      cause_d = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    cause_q <= cause_d;
    gain_short4_q <= gain_short3_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], start_i};
    end
  end

  assign done_o       = valid_q[DEPTH-1];
  assign cause_o      = cause_q;
  assign gain_short_o = gain_short4_q;

  // Assertions
  `FBK_ASSERT(StartSpacedA, start_i |-> valid_q == '0)
  `FBK_ASSERT(
      CauseSetA,
      done_o |-> cause_o inside {CAUSE_NONE, CAUSE_RANGE, CAUSE_FILL, CAUSE_MASK, CAUSE_BUDGET})
  `FBK_ASSERT_KNOWN(DoneKnownA, done_o)
  `FBK_ASSERT_KNOWN(CauseKnownA, done_o ? cause_o : CAUSE_NONE)
  `FBK_ASSERT_KNOWN(GainShortKnownA, done_o ? gain_short_o : 1'b0)

endmodule
