// Compute-budget calculator of the scheduler. It evaluates the closed formula
// of the compute need for the shadow set's N, K, L and channel mask in a
// fixed pipeline: every request is answered exactly BUDGET_LAT cycles later,
// and a new request may enter every cycle. The batch and lag-sum cycle counts
// come from a table that constant functions build from the recurrences of the
// specification at elaboration.
`include "fbk_assert.svh"

module fbk_apc_sched_budget
  import fbk_apc_pkg::*;
#(
    localparam int unsigned NEED_W = 24
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  req_i,
    /* verilator lint_off UNUSEDSIGNAL */  // N, K, L and the channel mask are read
    input  apc_set_t              set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  done_o,
    output logic     [NEED_W-1:0] need_o
);

  import fbk_apc_sched_pkg::*;

  // Widths of the terms
  localparam int unsigned CYC_W = 14;  // T_batch, T_lag, T_mf, R_mf: below 16,384
  localparam int unsigned CNT_W = 10;  // batches of a PRI, up to 768
  localparam int unsigned NCH_W = 4;
  localparam int unsigned GRP_W = 8;  // groups of eight positions, up to 136
  localparam int unsigned SUM_W = 26;
  localparam int unsigned PROD_W = CYC_W + CNT_W + 2;
  localparam int unsigned STAGES = 11;

  if (STAGES != BUDGET_LAT) begin : g_lat_check
    $error("fbk_apc_sched_budget: the pipeline differs from BUDGET_LAT");
  end

  typedef logic [CYC_W-1:0] cyc_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Cycle-count tables over every value of the N field, zero outside N_MIN .. N_MAX
  function automatic int unsigned batch_cycles(input int unsigned n);
    int unsigned m0;
    int unsigned m1;
    int unsigned n_load;
    int unsigned s1;
    int unsigned a;
    int unsigned r0;
    int unsigned e0;
    int unsigned u0;
    int unsigned step;
    m0 = n + 1;
    m1 = n;
    n_load = (n + 2) * (n + 3) / 2 - 3;
    a = SOLVE_D_L + ((m0 > SOLVE_D_S) ? m0 : SOLVE_D_S);
    s1 = a + SOLVE_D_P;
    r0 = (a + m0 > n_load) ? a + m0 : n_load;
    u0 = (m0 - 2) * (m0 + 1) / 2;
    if (r0 <= s1 && s1 < r0 + u0) e0 = r0 + u0 + m1;
    else if (s1 < r0 && r0 < s1 + m1) e0 = s1 + m1 + u0;
    else e0 = r0 + u0;
    a = (e0 > s1 + ((m1 > SOLVE_D_S) ? m1 : SOLVE_D_S)) ? e0
        : s1 + ((m1 > SOLVE_D_S) ? m1 : SOLVE_D_S);
    for (int unsigned j = 2; j < n; j++) begin
      step = (n + 2 - j) + (n - j) * (n + 3 - j) / 2 + (n + 1 - j);
      a = a + ((step > SOLVE_C) ? step : SOLVE_C);
    end
    return a + FP_CVT_LAT + 4;
  endfunction

  function automatic int unsigned lag_cycles(input int unsigned n);
    int unsigned issue;
    issue = 0;
    for (int unsigned d = 0; d < n; d++) begin
      issue += ((LANES - 1 + n - d + 7) / 8) * (n - d + ((d == 0) ? 1 : 0));
    end
    return 2 * n + 54 + issue;
  endfunction

  typedef cyc_t [2**N_W-1:0] table_t;

  function automatic table_t batch_table();
    table_t t;
    for (int unsigned n = 0; n < 2 ** N_W; n++) begin
      t[n] = (n < N_MIN || n > N_MAX) ? '0 : CYC_W'(batch_cycles(n));
    end
    return t;
  endfunction

  function automatic table_t lag_table();
    table_t t;
    for (int unsigned n = 0; n < 2 ** N_W; n++) begin
      t[n] = (n < N_MIN || n > N_MAX) ? '0 : CYC_W'(lag_cycles(n));
    end
    return t;
  endfunction

  localparam table_t T_BATCH = batch_table();
  localparam table_t T_LAG = lag_table();

  // Request register
  logic [STAGES-1:0] valid_q;
  logic [N_W-1:0] n_q;
  logic [K_W-1:0] k_q;
  logic [L_W-1:0] l_q;
  logic [NUM_CH-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], req_i};
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      n_q    <= set_i.n;
      k_q    <= set_i.k;
      l_q    <= set_i.l;
      mask_q <= set_i.chmask;
    end
  end

  // Stage 1: table, channel count, batches and groups
  cyc_t batch_1_q;
  cyc_t lag_1_q;
  logic [N_W-1:0] taps_1_q;  // max(N, 8)
  logic [N_W-1:0] extra_1_q;  // max(N, 8) - 8
  logic [GRP_W-1:0] groups_1_q;
  logic [NCH_W-1:0] nch_1_q;
  logic [NCH_W-1:0] nch_less_1_q;  // channels after the first
  logic [BATCH_W:0] batches_1_q;
  logic [LANE_W:0] lanes_1_q;
  logic multi_1_q;
  logic [N_W-1:0] n_1_q;
  logic [K_W-1:0] k_1_q;
  logic [K_W-1:0] k_less_1_q;  // stage changes, K - 1
  logic [L_W-1:0] l_1_q;
  logic [NCH_W-1:0] nch;
  logic [L_W:0] ext_plus;

  always_comb begin
    nch = '0;
    for (int c = 0; c < NUM_CH; c++) nch += NCH_W'(mask_q[c]);
  end

  // ceil(E / 8) with E = L + 2 (N - 1)
  assign ext_plus = (L_W + 1)'(l_q) + (L_W + 1)'({n_q, 1'b0}) + (L_W + 1)'(5);

  always_ff @(posedge clk_i) begin
    batch_1_q    <= T_BATCH[n_q];
    lag_1_q      <= T_LAG[n_q];
    taps_1_q     <= (n_q > N_W'(8)) ? n_q : N_W'(8);
    extra_1_q    <= (n_q > N_W'(8)) ? n_q - N_W'(8) : '0;
    groups_1_q   <= GRP_W'(ext_plus >> 3);
    nch_1_q      <= nch;
    nch_less_1_q <= nch - 1'b1;
    batches_1_q  <= (BATCH_W + 1)'(((L_W + 1)'(l_q) + (L_W + 1)'(LANES - 1)) >> LANE_W);
    lanes_1_q    <= (LANE_W + 1)'(LANE_W'(l_q - 1'b1)) + 1'b1;
    multi_1_q    <= l_q > L_W'(LANES);
    n_1_q        <= n_q;
    k_1_q        <= k_q;
    k_less_1_q   <= k_q - 1'b1;
    l_1_q        <= l_q;
  end

  // Channels after the first and stage changes, carried to stages 3 and 7
  logic [NCH_W-1:0] nch_less_q[2:7];
  logic [  K_W-1:0] k_less_q  [2:7];

  always_ff @(posedge clk_i) begin
    nch_less_q[2] <= nch_less_1_q;
    k_less_q[2]   <= k_less_1_q;
    for (int s = 3; s <= 7; s++) begin
      nch_less_q[s] <= nch_less_q[s-1];
      k_less_q[s]   <= k_less_q[s-1];
    end
  end

  // Stage 2: small products
  logic [CYC_W-1:0] mf_extra_2_q;  // (max(N, 8) - 8) ceil(E / 8)
  logic [CYC_W-1:0] mf_reads_2_q;  // max(N, 8) ceil(E / 8)
  logic [CNT_W-1:0] chan_batches_2_q;
  cyc_t batch_2_q;
  cyc_t lag_2_q;
  logic [NCH_W-1:0] nch_2_q;
  logic [LANE_W:0] lanes_2_q;
  logic multi_2_q;
  logic [N_W-1:0] n_2_q;
  logic [K_W-1:0] k_2_q;
  logic [L_W-1:0] l_2_q;

  always_ff @(posedge clk_i) begin
    mf_extra_2_q     <= CYC_W'(extra_1_q * groups_1_q);
    mf_reads_2_q     <= CYC_W'(taps_1_q * groups_1_q);
    chan_batches_2_q <= CNT_W'(nch_1_q * batches_1_q);
    batch_2_q        <= batch_1_q;
    lag_2_q          <= lag_1_q;
    nch_2_q          <= nch_1_q;
    lanes_2_q        <= lanes_1_q;
    multi_2_q        <= multi_1_q;
    n_2_q            <= n_1_q;
    k_2_q            <= k_1_q;
    l_2_q            <= l_1_q;
  end

  // Stage 3: matched-filter counts, batches of the PRI, barrier distance
  cyc_t mf_3_q;
  cyc_t mf_interval_3_q;
  logic [CNT_W-1:0] total_3_q;
  logic [CNT_W-1:0] distance_3_q;
  cyc_t batch_3_q;
  cyc_t lag_3_q;
  logic [LANE_W:0] lanes_3_q;
  logic multi_3_q;
  logic [N_W-1:0] n_3_q;
  logic [K_W-1:0] k_3_q;

  always_ff @(posedge clk_i) begin
    mf_3_q <= mf_extra_2_q + CYC_W'(l_2_q) + CYC_W'({n_2_q, 1'b0}) + CYC_W'(MF_FIXED);
    mf_interval_3_q <= mf_reads_2_q + CYC_W'(MF_READ_FIXED);
    total_3_q <= CNT_W'(k_2_q * chan_batches_2_q);
    distance_3_q <= multi_2_q ? chan_batches_2_q - 1'b1 : CNT_W'(nch_2_q);
    batch_3_q <= batch_2_q;
    lag_3_q <= lag_2_q;
    lanes_3_q <= lanes_2_q;
    multi_3_q <= multi_2_q;
    n_3_q <= n_2_q;
    k_3_q <= k_2_q;
  end

  // Stages 4 to 6: the two wide products through the shared multiplier, and
  // beside them the matched-filter terms
  // The products stay far below the sum width, whose top bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] solve_prod;
  logic signed [PROD_W-1:0] dist_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_mul #(
      .A_W   (CYC_W + 1),
      .B_W   (CNT_W + 1),
      .STAGES(3)
  ) u_solve_mul (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  ($signed({1'b0, batch_3_q})),
      .b_i  ($signed({1'b0, total_3_q})),
      .p_o  (solve_prod)
  );

  fbk_mul #(
      .A_W   (CYC_W + 1),
      .B_W   (CNT_W + 1),
      .STAGES(3)
  ) u_dist_mul (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  ($signed({1'b0, batch_3_q})),
      .b_i  ($signed({1'b0, distance_3_q})),
      .p_o  (dist_prod)
  );

  // Matched-filter wait per channel change, before its clamp at zero:
  // 2N + T_mf + T_lag + 78 - 2 T_batch with several batches a channel,
  // 2N + T_mf + 78 - T_batch with one
  sum_t mf_over_4;
  sum_t mf_budget_4;
  sum_t k0_4;
  sum_t k1_4;
  sum_t barrier_4;
  sum_t mf_over_4_q;
  sum_t mf_budget_4_q;
  sum_t k0_4_q;
  sum_t k1_4_q;
  sum_t barrier_4_q;
  logic [K_W-1:0] k_4_q;

  assign mf_over_4 = SUM_W'({n_3_q, 1'b0}) + SUM_W'(mf_3_q) + SUM_W'(MF_WAIT_FIXED) +
      (multi_3_q ? SUM_W'(lag_3_q) : '0);
  assign mf_budget_4 = multi_3_q ? SUM_W'({batch_3_q, 1'b0}) : SUM_W'(batch_3_q);
  assign k0_4 = SUM_W'(nch_less_q[3] * mf_interval_3_q) + SUM_W'(mf_3_q) + SUM_W'(NEED_FIXED_K0);
  assign k1_4 = SUM_W'(mf_3_q) + SUM_W'(lag_3_q) + SUM_W'(lanes_3_q) + SUM_W'(NEED_FIXED);
  assign barrier_4 = SUM_W'(batch_3_q) + SUM_W'(lag_3_q) + SUM_W'(BARRIER_FIXED);

  always_ff @(posedge clk_i) begin
    mf_over_4_q   <= mf_over_4;
    mf_budget_4_q <= mf_budget_4;
    k0_4_q        <= k0_4;
    k1_4_q        <= k1_4;
    barrier_4_q   <= barrier_4;
    k_4_q         <= k_3_q;
  end

  sum_t mf_over_5_q;
  sum_t mf_budget_5_q;
  sum_t k0_5_q;
  sum_t k1_5_q;
  sum_t barrier_5_q;
  logic [K_W-1:0] k_5_q;
  sum_t mf_over_6_q;
  sum_t mf_budget_6_q;
  sum_t k0_6_q;
  sum_t k1_6_q;
  sum_t barrier_6_q;
  logic [K_W-1:0] k_6_q;

  always_ff @(posedge clk_i) begin
    mf_over_5_q   <= mf_over_4_q;
    mf_budget_5_q <= mf_budget_4_q;
    k0_5_q        <= k0_4_q;
    k1_5_q        <= k1_4_q;
    barrier_5_q   <= barrier_4_q;
    k_5_q         <= k_4_q;
    mf_over_6_q   <= mf_over_5_q;
    mf_budget_6_q <= mf_budget_5_q;
    k0_6_q        <= k0_5_q;
    k1_6_q        <= k1_5_q;
    barrier_6_q   <= barrier_5_q;
    k_6_q         <= k_5_q;
  end

  // Stage 7: the waits clamped at zero and the solver term
  sum_t solve_term;
  sum_t dist_term;
  sum_t mf_wait_7_q;
  sum_t stage_wait_7_q;
  sum_t k0_7_q;
  sum_t k1_7_q;
  logic [K_W-1:0] k_7_q;

  assign solve_term = SUM_W'(solve_prod);
  assign dist_term  = SUM_W'(dist_prod);

  always_ff @(posedge clk_i) begin
    mf_wait_7_q    <= (mf_over_6_q > mf_budget_6_q) ? mf_over_6_q - mf_budget_6_q : '0;
    stage_wait_7_q <= (barrier_6_q > dist_term) ? barrier_6_q - dist_term : '0;
    k0_7_q         <= k0_6_q;
    k1_7_q         <= k1_6_q + solve_term;
    k_7_q          <= k_6_q;
  end

  // Stage 8: one wait per channel change and per stage change
  sum_t mf_waits_8_q;
  sum_t stage_waits_8_q;
  sum_t k0_8_q;
  sum_t k1_8_q;
  logic k_zero_8_q;

  always_ff @(posedge clk_i) begin
    mf_waits_8_q    <= SUM_W'(nch_less_q[7] * mf_wait_7_q);
    stage_waits_8_q <= (k_7_q == '0) ? '0 : SUM_W'(k_less_q[7] * stage_wait_7_q);
    k0_8_q          <= k0_7_q;
    k1_8_q          <= k1_7_q;
    k_zero_8_q      <= k_7_q == '0;
  end

  // Stage 9: total
  sum_t total_9_q;

  always_ff @(posedge clk_i) begin
    total_9_q <= k_zero_8_q ? k0_8_q : k1_8_q + mf_waits_8_q + stage_waits_8_q;
  end

  // Result, saturated to the register width
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_o <= '0;
    end else if (valid_q[STAGES-2]) begin
      need_o <= (total_9_q[SUM_W-1:NEED_W] != '0) ? '1 : total_9_q[NEED_W-1:0];
    end
  end

  assign done_o = valid_q[STAGES-1];

  `FBK_ASSERT_KNOWN(a_known_done, done_o)
  `FBK_ASSERT(a_known_set, req_i |-> !$isunknown({set_i.n, set_i.k, set_i.l, set_i.chmask}))
  `FBK_COVER(c_back_to_back, req_i && valid_q[0])
  `FBK_COVER(c_saturated, valid_q[STAGES-2] && total_9_q[SUM_W-1:NEED_W] != '0)

endmodule
