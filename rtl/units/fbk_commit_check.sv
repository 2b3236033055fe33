// Limit checks of a COMMIT on a register set and the waveform sizes it will
// run with. The inputs are sampled with start_i and the result comes out six
// cycles later: sizes, fill length and channel count first, then sums, then the
// throughput products, the early causes and the latency terms, the throughput
// compares and the latency sums, and last the latency compares. The gain table
// check is reported on its own because NOT_LOADED ranks between them.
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

  localparam int unsigned DEPTH = 6;
  localparam int unsigned SUM_W = IDX_W + 1;
  localparam int unsigned NFFT_MIN = 1 << NFFT_MIN_LOG2;
  localparam int unsigned UM_MAX = GAIN_MAX_N;
  localparam int unsigned CHAN_W = $clog2(NUM_CH + 1);

  // Budget terms. 19*PRI_CYCLES is the widest of them, and a frame needs at
  // most 2*N_fft + U*N_fft + FWD_HOLD.
  localparam int unsigned BUDGET_W = PRI_CYC_W + 5;
  localparam int unsigned FRAME_W = SUM_W + 1;
  localparam int unsigned WF_RESERVE = INV_MAX_N;

  // Latency side: the first record's forward time less (1 + r)*N_fft, and the
  // inverse and egress time less U*N_rec
  localparam int unsigned FIRST_CYCLES = 4240;
  localparam int unsigned TAIL_CYCLES = 16464;
  localparam int unsigned LAT_HEAD = FIRST_CYCLES + TAIL_CYCLES;
  // One-time pause of a real record's split for a complex record of any size
  localparam int unsigned SWITCH_CYCLES = FWD_MAX_N;
  localparam int unsigned PAIR_W = 2;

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
  logic [BUDGET_W-1:0] emit_d;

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
  logic [BUDGET_W-1:0] pri_1_q;
  logic [BUDGET_W-1:0] emit_q;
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

    // U*N_rec bins up to the last one emitted
    emit_d = BUDGET_W'(rs_i.n_rec) << wc_i.u_log2;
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
    pri_1_q <= BUDGET_W'(rs_i.pri_cycles);
    emit_q <= emit_d;
    gain_short_q <= rs_i.zmf && (blank_up_d > SUM_W'(gain_len_i));
  end

  // Stage 2: sums and compares
  logic                range_bad_d;
  logic [   SUM_W-1:0] left_d;
  logic [   SUM_W-1:0] right_d;
  logic                fill_keep_bad_d;
  logic [BUDGET_W-1:0] inv_need_d;
  logic [ FRAME_W-1:0] fwd_frame_d;
  logic [BUDGET_W-1:0] first_d;
  logic [BUDGET_W-1:0] head_d;
  logic [BUDGET_W-1:0] head_wave_d;
  logic [BUDGET_W-1:0] nfft_sum_d;
  logic [BUDGET_W-1:0] frame_sum_d;
  logic [         2:0] later_d;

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
  logic [BUDGET_W-1:0] pri_1_2_q;
  logic [BUDGET_W-1:0] span2_q;
  logic [BUDGET_W-1:0] first_q;
  logic [BUDGET_W-1:0] head_q;
  logic [BUDGET_W-1:0] head_wave_q;
  logic [BUDGET_W-1:0] nfft_sum_q;
  logic [BUDGET_W-1:0] frame_sum_q;
  logic [  PAIR_W-1:0] pairs_q;
  logic                odd_q;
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

    // Latency terms: F, U*N_rec with the constants (and the waveform frame for
    // the second condition), the switch term plus (1 + r)*N_fft, the switch
    // term plus U*N_fft, and the C - 1
    // records after the first as pairs and one left over. For C = 8 the low
    // three bits of C - 1 are 7, as they must be.
    first_d = (BUDGET_W'(nfft_q) << real_q) + BUDGET_W'(FIRST_CYCLES);
    head_d = emit_q + BUDGET_W'(LAT_HEAD);
    head_wave_d = emit_q + BUDGET_W'(LAT_HEAD + WF_RESERVE);
    nfft_sum_d = BUDGET_W'(SWITCH_CYCLES) + (BUDGET_W'(nfft_q) << real_q);
    frame_sum_d = BUDGET_W'(SWITCH_CYCLES) + BUDGET_W'(span_q);
    later_d = chans_q[2:0] - 3'd1;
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
    pri_1_2_q <= pri_1_q;
    span2_q <= BUDGET_W'(span_q);
    first_q <= first_d;
    head_q <= head_d;
    head_wave_q <= head_wave_d;
    nfft_sum_q <= nfft_sum_d;
    frame_sum_q <= frame_sum_d;
    pairs_q <= later_d[2:1];
    odd_q <= later_d[0];
    gain_short2_q <= gain_short_q;
  end

  // Stage 3: early causes, throughput products and latency terms
  logic                  fill_bad;
  cause_e                early_d;
  logic   [BUDGET_W-1:0] inv_use_d;
  logic   [BUDGET_W-1:0] fwd_use_d;
  logic   [BUDGET_W-1:0] pair_d;
  logic   [BUDGET_W-1:0] base_d;
  logic   [BUDGET_W-1:0] base_wave_d;
  logic   [BUDGET_W-1:0] wave_extra_d;

  cause_e                early_q;
  logic   [BUDGET_W-1:0] inv_use_q;
  logic   [BUDGET_W-1:0] fwd_use_q;
  logic   [BUDGET_W-1:0] pri_19_3_q;
  logic   [BUDGET_W-1:0] pri_2_3_q;
  logic   [BUDGET_W-1:0] pri_1_3_q;
  logic   [BUDGET_W-1:0] span3_q;
  logic   [BUDGET_W-1:0] pair_q;
  logic   [BUDGET_W-1:0] base_q;
  logic   [BUDGET_W-1:0] base_wave_q;
  logic   [BUDGET_W-1:0] wave_extra_q;
  logic   [  PAIR_W-1:0] pairs3_q;
  logic                  odd3_q;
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

    // A record pair takes I + max(I, F). The compare and both sums are formed
    // side by side so that only a mux follows the adders.
    pair_d = (first_q > span2_q) ? span2_q + first_q : span2_q << 1;
    base_d = head_q + nfft_sum_q;
    base_wave_d = head_wave_q + nfft_sum_q;
    wave_extra_d = frame_sum_q + (odd_q ? span2_q << 1 : '0);
  end

  always_ff @(posedge clk_i) begin
    early_q <= early_d;
    inv_use_q <= inv_use_d;
    fwd_use_q <= fwd_use_d;
    pri_19_3_q <= pri_19_2_q;
    pri_2_3_q <= pri_2_2_q;
    pri_1_3_q <= pri_1_2_q;
    span3_q <= span2_q;
    pair_q <= pair_d;
    base_q <= base_d;
    base_wave_q <= base_wave_d;
    wave_extra_q <= wave_extra_d;
    pairs3_q <= pairs_q;
    odd3_q <= odd_q;
    gain_short3_q <= gain_short2_q;
  end

  // Stage 4: throughput compares and latency partial sums
  logic   [BUDGET_W-1:0] pairs_need_d;
  logic   [BUDGET_W-1:0] lat_part_d;
  logic   [BUDGET_W-1:0] wave_part_d;

  cause_e                early4_q;
  logic                  inv_bad_q;
  logic                  fwd_bad_q;
  logic   [BUDGET_W-1:0] pairs_need_q;
  logic   [BUDGET_W-1:0] lat_part_q;
  logic   [BUDGET_W-1:0] wave_part_q;
  logic   [BUDGET_W-1:0] pri_2_4_q;
  logic   [BUDGET_W-1:0] pri_1_4_q;
  logic                  gain_short4_q;

  always_comb begin
    pairs_need_d = (pairs3_q[1] ? pair_q << 1 : '0) + (pairs3_q[0] ? pair_q : '0);
    lat_part_d   = base_q + (odd3_q ? span3_q : '0);
    wave_part_d  = base_wave_q + wave_extra_q;
  end

  always_ff @(posedge clk_i) begin
    early4_q <= early_q;
    inv_bad_q <= inv_use_q > pri_19_3_q;
    fwd_bad_q <= fwd_use_q > pri_2_3_q;
    pairs_need_q <= pairs_need_d;
    lat_part_q <= lat_part_d;
    wave_part_q <= wave_part_d;
    pri_2_4_q <= pri_2_3_q;
    pri_1_4_q <= pri_1_3_q;
    gain_short4_q <= gain_short3_q;
  end

  // Stage 5: latency L, and L + G + N_fft + I + 16384 for the waveform frame
  cause_e                early5_q;
  logic                  inv_bad5_q;
  logic                  fwd_bad5_q;
  logic   [BUDGET_W-1:0] lat_q;
  logic   [BUDGET_W-1:0] lat_wave_q;
  logic   [BUDGET_W-1:0] pri_2_5_q;
  logic   [BUDGET_W-1:0] pri_1_5_q;
  logic                  gain_short5_q;

  always_ff @(posedge clk_i) begin
    early5_q <= early4_q;
    inv_bad5_q <= inv_bad_q;
    fwd_bad5_q <= fwd_bad_q;
    lat_q <= lat_part_q + pairs_need_q;
    lat_wave_q <= wave_part_q + (pairs_need_q << 1);
    pri_2_5_q <= pri_2_4_q;
    pri_1_5_q <= pri_1_4_q;
    gain_short5_q <= gain_short4_q;
  end

  // Stage 6: latency compares and the cause in table order
  logic   lat_bad;
  logic   budget_bad;
  cause_e cause_d;
  cause_e cause_q;
  logic   gain_short6_q;

  assign lat_bad = (lat_q > pri_1_5_q) || (lat_wave_q > pri_2_5_q);
  assign budget_bad = inv_bad5_q || fwd_bad5_q || lat_bad;

  always_comb begin
    if (early5_q != CAUSE_NONE) begin
      cause_d = early5_q;
    end else if (budget_bad) begin
      cause_d = CAUSE_BUDGET;
    end else begin
      cause_d = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    cause_q <= cause_d;
    gain_short6_q <= gain_short5_q;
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
  assign gain_short_o = gain_short6_q;

  // Assertions
  `FBK_ASSERT(StartSpacedA, start_i |-> valid_q == '0)
  `FBK_ASSERT(
      CauseSetA,
      done_o |-> cause_o inside {CAUSE_NONE, CAUSE_RANGE, CAUSE_FILL, CAUSE_MASK, CAUSE_BUDGET})
  `FBK_ASSERT_KNOWN(DoneKnownA, done_o)
  `FBK_ASSERT_KNOWN(CauseKnownA, done_o ? cause_o : CAUSE_NONE)
  `FBK_ASSERT_KNOWN(GainShortKnownA, done_o ? gain_short_o : 1'b0)

  // The latency side needs more than the forward side for every C, so a
  // configuration that meets it always meets the forward side as well
  `FBK_ASSERT(LatencyCoversForwardA, valid_q[DEPTH-2] && !lat_bad |-> !fwd_bad5_q)

endmodule
