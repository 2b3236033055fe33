// Scheduler: register sets, commits and the life cycle of the two waveform
// slots. A COMMIT holds the table port, waits for the last table burst, runs
// the limit checks and then either refuses with a cause or makes its set (and
// slot) pending. A PRI start swaps a pending set in, and every slot counts the
// records it still has in flight so that a retired slot is freed after its last.
`include "fbk_assert.svh"

module fbk_sched
  import fbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // PPROT is ignored, every access is treated alike
    input  logic [ 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Next active configuration
    output logic     nxt_valid_o,
    output regset_t  nxt_rs_o,
    output wavecfg_t nxt_wc_o,
    output logic     nxt_slot_o,

    // Ingress and egress events
    input logic       pri_start_i,
    input logic       pri_accept_i,
    input ing_event_t ing_evt_i,
    input logic       rec_done_i,
    input logic       rec_done_slot_i,
    input logic       sat_evt_i,

    // Waveform unit
    output slot_state_e             slot_state_o   [2],
    output logic                    shadow_slot_o,
    output logic                    tbl_hold_o,
    input  logic                    tbl_busy_i,
    input  logic                    tbl_refused_i,
    input  logic                    tbl_wlast_err_i,
    input  logic        [IDX_W-1:0] loaded_len_i   [2],
    input  logic        [IDX_W-1:0] gain_len_i     [2],
    output logic                    wc_start_o,
    output logic                    wc_abort_o,
    output wavecfg_t                wc_cfg_o,
    input  logic                    wc_done_i,
    input  cause_e                  wc_result_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only E_u and g are shown in registers, the rest goes to the multiplier
    input  slot_info_t              slot_info_i    [2],
    /* verilator lint_on UNUSEDSIGNAL */

    // Noise estimates from egress
    input logic               noise_pub_i,
    input logic [   CH_W-1:0] noise_chan_i,
    input logic [NOISE_W-1:0] noise_sum_i,
    input logic [  IDX_W-1:0] noise_cnt_i,

    output logic irq_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CMD_W = 3;
  // Records in flight are bounded by the two record banks and the few frames
  // downstream of them, far below 256.
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned POP_W = $clog2(NUM_CH + 1);

  typedef enum logic [1:0] {
    CMD_IDLE   = 2'd0,
    CMD_HOLD   = 2'd1,
    CMD_CHECK  = 2'd2,
    CMD_DECIDE = 2'd3
  } cmd_state_e;

  // Register block
  regset_t                    sh_rs;
  wavecfg_t                   sh_wc;
  logic                       cmd_valid;
  logic        [   CMD_W-1:0] cmd;
  logic                       cmd_done;
  logic                       cmd_err;
  logic                       commit_refused;
  logic                       swap_done;
  logic                       shadow_ready;
  logic                       shadow_free;

  logic        [ENERGY_W-1:0] slot_energy     [2];
  logic        [    GM_W-1:0] slot_g_mant     [2];
  exp_t                       slot_g_exp      [2];

  // Scheduler state
  cmd_state_e                 cmd_state_q;
  cmd_state_e                 cmd_state_d;
  logic                       hold_q;
  logic                       hold_d;
  logic                       settled_q;
  logic                       pend_at_start_q;
  cause_e                     final_cause_q;
  cause_e                     final_cause_d;
  cause_e                     cause_q;
  cause_e                     cause_d;

  slot_state_e                state_q         [2];
  slot_state_e                state_d         [2];
  logic        [ COUNT_W-1:0] count_q         [2];
  logic        [ COUNT_W-1:0] count_d         [2];
  logic                       act_valid_q;
  logic                       act_valid_d;
  logic                       act_slot_q;
  logic                       act_slot_d;
  regset_t                    act_rs_q;
  regset_t                    act_rs_d;
  wavecfg_t                   act_wc_q;
  wavecfg_t                   act_wc_d;
  logic                       pend_q;
  logic                       pend_d;
  logic                       pend_wave_q;
  logic                       pend_wave_d;
  regset_t                    pend_rs_q;
  regset_t                    pend_rs_d;
  wavecfg_t                   pend_wc_q;
  wavecfg_t                   pend_wc_d;
  logic                       live_q;
  logic                       live_d;
  logic                       shadow_q;
  logic                       shadow_d;
  logic                       wc_start_q;
  logic                       wc_start_d;
  logic                       wc_abort_q;
  logic                       wc_abort_d;

  logic                       nxt_valid_q;
  logic                       nxt_valid_d;
  logic                       nxt_swap_q;
  logic                       nxt_swap_d;
  regset_t                    nxt_rs_q;
  regset_t                    nxt_rs_d;
  wavecfg_t                   nxt_wc_q;
  wavecfg_t                   nxt_wc_d;
  logic                       nxt_slot_q;
  logic                       nxt_slot_d;

  assign shadow_free = state_q[shadow_q] == SLOT_FREE;

  for (genvar s = 0; s < 2; s++) begin : g_slot_info
    assign slot_energy[s] = slot_info_i[s].energy;
    assign slot_g_mant[s] = slot_info_i[s].g_mant;
    assign slot_g_exp[s]  = slot_info_i[s].g_exp;
  end

  fbk_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .sh_rs_o         (sh_rs),
      .sh_wc_o         (sh_wc),
      .shadow_free_i   (shadow_free),
      .cmd_valid_o     (cmd_valid),
      .cmd_o           (cmd),
      .cmd_done_i      (cmd_done),
      .cmd_err_i       (cmd_err),
      .act_valid_i     (act_valid_q),
      .pending_i       (pend_q),
      .act_slot_i      (act_slot_q),
      .slot_state_i    (state_q),
      .shadow_slot_i   (shadow_q),
      .act_rs_i        (act_rs_q),
      .act_wc_i        (act_wc_q),
      .cause_i         (cause_q),
      .energy_i        (slot_energy),
      .g_mant_i        (slot_g_mant),
      .g_exp_i         (slot_g_exp),
      .ing_evt_i       (ing_evt_i),
      .sat_evt_i       (sat_evt_i),
      .tbl_refused_i   (tbl_refused_i),
      .tbl_wlast_err_i (tbl_wlast_err_i),
      .rec_done_i      (rec_done_i),
      .pri_start_i     (pri_start_i),
      .commit_refused_i(commit_refused),
      .swap_done_i     (swap_done),
      .shadow_ready_i  (shadow_ready),
      .noise_pub_i     (noise_pub_i),
      .noise_chan_i    (noise_chan_i),
      .noise_sum_i     (noise_sum_i),
      .noise_cnt_i     (noise_cnt_i),
      .irq_o           (irq_o)
  );

  // Command decode
  logic is_abort;
  logic is_wave;
  wavecfg_t check_wc;
  logic check_start;
  logic check_done;
  cause_e check_cause;
  logic check_gain_short;
  logic [IDX_W-1:0] check_gain_len;

  assign is_abort = cmd[CMD_ABORT];
  assign is_wave = cmd[CMD_WAVE_COMMIT];

  // A register commit is checked with the sizes and gain table of the active
  // slot, which keeps its loaded lengths until it is FREE again
  assign check_wc = is_wave ? sh_wc : act_wc_q;
  assign check_gain_len = is_wave ? gain_len_i[shadow_q] : gain_len_i[act_slot_q];

  fbk_commit_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (check_start),
      .rs_i        (sh_rs),
      .wc_i        (check_wc),
      .gain_len_i  (check_gain_len),
      .done_o      (check_done),
      .cause_o     (check_cause),
      .gain_short_o(check_gain_short)
  );

  // Commit sequencing
  logic loaded;

  assign loaded = loaded_len_i[shadow_q] >= sh_wc.l_u;

  // We trust tbl_busy_i only from the second cycle of tbl_hold_o, so that a
  // burst the table port took as the hold rose is still waited for.
  assign check_start = (cmd_state_q == CMD_HOLD) && settled_q && !tbl_busy_i;

  always_comb begin
    cmd_state_d = cmd_state_q;
    hold_d = hold_q;
    cmd_done = 1'b0;
    cmd_err = 1'b0;

    unique case (cmd_state_q)
      CMD_IDLE: begin
        if (cmd_valid && is_abort) begin
          cmd_done = 1'b1;
        end else if (cmd_valid && (cmd[CMD_REG_COMMIT] || is_wave)) begin
          cmd_state_d = CMD_HOLD;
          hold_d = 1'b1;
        end
      end
      CMD_HOLD: begin
        if (check_start) begin
          cmd_state_d = CMD_CHECK;
        end
      end
      CMD_CHECK: begin
        if (check_done) begin
          cmd_state_d = CMD_DECIDE;
        end
      end
      CMD_DECIDE: begin
        cmd_state_d = CMD_IDLE;
        hold_d = 1'b0;
        cmd_done = 1'b1;
        cmd_err = final_cause_q != CAUSE_NONE;
      end
      default: begin
        cmd_state_d = CMD_IDLE;
        hold_d = 1'b0;
      end
    endcase
  end

  // Engine state first, then the limit checks, the replica length and the gain
  // table length. The state is sampled with the check result and acted on a
  // cycle later. In between a slot can only move towards FREE, which cannot
  // turn a refusal into a wrong acceptance.
  always_comb begin
    if (pend_at_start_q || pend_q) begin
      final_cause_d = CAUSE_PENDING;
    end else if (!is_wave && !act_valid_q) begin
      final_cause_d = CAUSE_NO_ACTIVE;
    end else if (is_wave && !shadow_free) begin
      final_cause_d = CAUSE_SLOT_BUSY;
    end else if (check_cause != CAUSE_NONE) begin
      final_cause_d = check_cause;
    end else if (is_wave && !loaded) begin
      final_cause_d = CAUSE_NOT_LOADED;
    end else if (check_gain_short) begin
      final_cause_d = CAUSE_GAIN_LEN;
    end else begin
      final_cause_d = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
      hold_q <= 1'b0;
      settled_q <= 1'b0;
      pend_at_start_q <= 1'b0;
      final_cause_q <= CAUSE_NONE;
    end else begin
      cmd_state_q <= cmd_state_d;
      hold_q <= hold_d;
      settled_q <= cmd_state_q == CMD_HOLD;
      if (check_start) begin
        pend_at_start_q <= pend_q;
      end
      if (check_done) begin
        final_cause_q <= final_cause_d;
      end
    end
  end

  // Slot states, sets and counts
  logic             swap;
  logic             abort_now;
  logic             live_now;
  logic             accept;
  logic [POP_W-1:0] enabled;

  assign swap      = pri_start_i && nxt_swap_q;
  assign abort_now = (cmd_state_q == CMD_IDLE) && cmd_valid && is_abort && !swap;
  assign live_now  = live_q && !abort_now;
  assign accept    = (cmd_state_q == CMD_DECIDE) && (final_cause_q == CAUSE_NONE);
  assign enabled   = POP_W'($countones(nxt_rs_q.ch_mask));

  always_comb begin
    state_d = state_q;
    act_valid_d = act_valid_q;
    act_slot_d = act_slot_q;
    act_rs_d = act_rs_q;
    act_wc_d = act_wc_q;
    pend_d = pend_q;
    pend_wave_d = pend_wave_q;
    pend_rs_d = pend_rs_q;
    pend_wc_d = pend_wc_q;
    live_d = live_q;
    wc_start_d = 1'b0;
    wc_abort_d = 1'b0;
    cause_d = cause_q;
    commit_refused = 1'b0;
    swap_done = 1'b0;
    shadow_ready = 1'b0;

    // Drained retired slots
    for (int s = 0; s < 2; s++) begin
      if ((state_q[s] == SLOT_RETIRED) && (count_q[s] == '0)) begin
        state_d[s] = SLOT_FREE;
      end
    end

    // Swap at a PRI start
    if (swap) begin
      act_valid_d = 1'b1;
      act_slot_d = nxt_slot_q;
      act_rs_d = nxt_rs_q;
      act_wc_d = nxt_wc_q;
      pend_d = 1'b0;
      swap_done = 1'b1;
      if (pend_wave_q) begin
        state_d[nxt_slot_q] = SLOT_ACTIVE;
        if (act_valid_q) begin
          state_d[act_slot_q] = SLOT_RETIRED;
        end
      end
    end

    // Accepted commit
    if (accept) begin
      pend_d = 1'b1;
      pend_wave_d = is_wave;
      pend_rs_d = sh_rs;
      if (is_wave) begin
        pend_wc_d = sh_wc;
        state_d[shadow_q] = SLOT_COMPUTING;
        live_d = 1'b1;
        wc_start_d = 1'b1;
      end
    end

    // Refused commit
    if ((cmd_state_q == CMD_DECIDE) && !accept) begin
      cause_d = final_cause_q;
      commit_refused = 1'b1;
    end

    // Abort of a pending commit
    if (abort_now && pend_q) begin
      pend_d = 1'b0;
      if (pend_wave_q) begin
        live_d = 1'b0;
        if (state_q[shadow_q] == SLOT_READY) begin
          state_d[shadow_q] = SLOT_FREE;
        end else begin
          wc_abort_d = !wc_done_i;
        end
      end
    end

    // End of a waveform computation; an aborted one always frees the slot
    if (wc_done_i) begin
      live_d = 1'b0;
      if ((wc_result_i == CAUSE_NONE) && live_now) begin
        state_d[shadow_q] = SLOT_READY;
        shadow_ready = 1'b1;
      end else begin
        state_d[shadow_q] = SLOT_FREE;
        if ((wc_result_i == CAUSE_ZERO_ENERGY) && live_now) begin
          pend_d = 1'b0;
          commit_refused = 1'b1;
          if (cmd_state_q != CMD_DECIDE) begin
            cause_d = CAUSE_ZERO_ENERGY;
          end
        end
      end
    end
  end

  // Records in flight per slot
  for (genvar s = 0; s < 2; s++) begin : g_count
    logic [COUNT_W-1:0] up;
    logic [COUNT_W-1:0] down;

    assign up = (pri_accept_i && (nxt_slot_q == s)) ? COUNT_W'(enabled) : '0;
    assign down = (rec_done_i && (rec_done_slot_i == s)) ? COUNT_W'(1) : '0;
    assign count_d[s] = count_q[s] + up - down;

    `FBK_ASSERT(CountUnderflowA, rec_done_i && (rec_done_slot_i == s) |-> count_q[s] != '0, clk_i, rst_n)
    `FBK_ASSERT(
        CountOverflowA,
        pri_accept_i && (nxt_slot_q == s) |-> count_q[s] < COUNT_W'((1 << COUNT_W) - NUM_CH), clk_i, rst_n)
    `FBK_ASSERT(
        DoneSlotInUseA,
        rec_done_i && (rec_done_slot_i == s) |-> state_q[s] inside {SLOT_ACTIVE, SLOT_RETIRED}, clk_i, rst_n)
    `FBK_ASSERT(FreeLegalA,
                state_q[s] == SLOT_FREE |=> state_q[s] inside {SLOT_FREE, SLOT_COMPUTING}, clk_i, rst_n)
    `FBK_ASSERT(
        ComputingLegalA,
        state_q[s] == SLOT_COMPUTING |=> state_q[s] inside {SLOT_COMPUTING, SLOT_READY, SLOT_FREE}, clk_i, rst_n)
    `FBK_ASSERT(ReadyLegalA,
                state_q[s] == SLOT_READY |=> state_q[s] inside {SLOT_READY, SLOT_ACTIVE, SLOT_FREE}, clk_i, rst_n)
    `FBK_ASSERT(ActiveLegalA,
                state_q[s] == SLOT_ACTIVE |=> state_q[s] inside {SLOT_ACTIVE, SLOT_RETIRED}, clk_i, rst_n)
    `FBK_ASSERT(RetiredLegalA,
                state_q[s] == SLOT_RETIRED |=> state_q[s] inside {SLOT_RETIRED, SLOT_FREE}, clk_i, rst_n)
    `FBK_ASSERT(ReadyPendingA,
                state_q[s] == SLOT_READY |-> pend_q && pend_wave_q && (shadow_q == s), clk_i, rst_n)
    `FBK_ASSERT(IdleSlotEmptyA,
                state_q[s] inside {SLOT_FREE, SLOT_COMPUTING, SLOT_READY} |-> count_q[s] == '0, clk_i, rst_n)
    `FBK_ASSERT(StateKnownA, !$isunknown(state_q[s]), clk_i, rst_n)
  end

  // Next active configuration, registered for the ingress
  logic use_pend;

  always_comb begin
    shadow_d = act_valid_d ? !act_slot_d : 1'b0;
    use_pend = pend_d && (!pend_wave_d || (state_d[shadow_d] == SLOT_READY));
    nxt_swap_d = use_pend;
    nxt_valid_d = use_pend || act_valid_d;
    nxt_rs_d = use_pend ? pend_rs_d : act_rs_d;
    nxt_wc_d = (use_pend && pend_wave_d) ? pend_wc_d : act_wc_d;
    nxt_slot_d = (use_pend && pend_wave_d) ? shadow_d : act_slot_d;
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: SLOT_FREE};
      count_q <= '{default: '0};
      act_valid_q <= 1'b0;
      act_slot_q <= 1'b0;
      act_rs_q <= '0;
      act_wc_q <= '0;
      pend_q <= 1'b0;
      pend_wave_q <= 1'b0;
      pend_rs_q <= '0;
      pend_wc_q <= '0;
      live_q <= 1'b0;
      shadow_q <= 1'b0;
      wc_start_q <= 1'b0;
      wc_abort_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      nxt_valid_q <= 1'b0;
      nxt_swap_q <= 1'b0;
      nxt_rs_q <= '0;
      nxt_wc_q <= '0;
      nxt_slot_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      act_valid_q <= act_valid_d;
      act_slot_q <= act_slot_d;
      act_rs_q <= act_rs_d;
      act_wc_q <= act_wc_d;
      pend_q <= pend_d;
      pend_wave_q <= pend_wave_d;
      pend_rs_q <= pend_rs_d;
      pend_wc_q <= pend_wc_d;
      live_q <= live_d;
      shadow_q <= shadow_d;
      wc_start_q <= wc_start_d;
      wc_abort_q <= wc_abort_d;
      cause_q <= cause_d;
      nxt_valid_q <= nxt_valid_d;
      nxt_swap_q <= nxt_swap_d;
      nxt_rs_q <= nxt_rs_d;
      nxt_wc_q <= nxt_wc_d;
      nxt_slot_q <= nxt_slot_d;
    end
  end

  // Outputs
  assign nxt_valid_o   = nxt_valid_q;
  assign nxt_rs_o      = nxt_rs_q;
  assign nxt_wc_o      = nxt_wc_q;
  assign nxt_slot_o    = nxt_slot_q;
  assign slot_state_o  = state_q;
  assign shadow_slot_o = shadow_q;
  assign tbl_hold_o    = hold_q;
  assign wc_start_o    = wc_start_q;
  assign wc_abort_o    = wc_abort_q;
  assign wc_cfg_o      = pend_wc_q;

  // Assertions
  `FBK_ASSERT(AcceptNeedsActiveA, pri_accept_i |-> pri_start_i && nxt_valid_o, clk_i, rst_n)
  `FBK_ASSERT(OnePendingA, accept |-> !pend_q, clk_i, rst_n)
  `FBK_ASSERT(NotBothActiveA, !((state_q[0] == SLOT_ACTIVE) && (state_q[1] == SLOT_ACTIVE)), clk_i, rst_n)
  `FBK_ASSERT(ActiveSlotA, act_valid_q |-> state_q[act_slot_q] == SLOT_ACTIVE, clk_i, rst_n)
  `FBK_ASSERT(NoActiveSlotA,
              !act_valid_q |-> (state_q[0] != SLOT_ACTIVE) && (state_q[1] != SLOT_ACTIVE), clk_i, rst_n)
  `FBK_ASSERT(ShadowSlotA, shadow_q == (act_valid_q && !act_slot_q), clk_i, rst_n)
  `FBK_ASSERT(PendingWaveA,
              pend_q && pend_wave_q |-> state_q[shadow_q] inside {SLOT_COMPUTING, SLOT_READY}, clk_i, rst_n)
  `FBK_ASSERT(LiveComputingA,
              live_q |-> pend_q && pend_wave_q && (state_q[shadow_q] == SLOT_COMPUTING), clk_i, rst_n)
  `FBK_ASSERT(WaveDoneComputingA, wc_done_i |-> state_q[shadow_q] == SLOT_COMPUTING, clk_i, rst_n)
  `FBK_ASSERT(NextStableA, !pri_start_i && !cmd_done && !wc_done_i |=> $stable
                           ({nxt_valid_o, nxt_rs_o, nxt_wc_o, nxt_slot_o}), clk_i, rst_n)
  `FBK_ASSERT(HoldDuringCommitA, cmd_state_q inside {CMD_HOLD, CMD_CHECK, CMD_DECIDE} |-> hold_q, clk_i, rst_n)
  `FBK_ASSERT(HoldOnlyInCommitA, hold_q |-> cmd_state_q != CMD_IDLE, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(NextValidKnownA, nxt_valid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(HoldKnownA, tbl_hold_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(StartKnownA, wc_start_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(AbortKnownA, wc_abort_o, clk_i, rst_n)
  `FBK_COVER(SwapWaveC, swap && pend_wave_q && act_valid_q, clk_i, rst_n)
  `FBK_COVER(AbortComputingC, wc_abort_o, clk_i, rst_n)
  `FBK_COVER(AbortRaceC, abort_now && pend_q && wc_done_i, clk_i, rst_n)
  `FBK_COVER(CountBothC, pri_accept_i && rec_done_i && (nxt_slot_q == rec_done_slot_i), clk_i, rst_n)

  // Slot ownership and progress
  `FBK_ASSERT(
      RecordSlotA,
      pri_accept_i |-> state_q[nxt_slot_q] == SLOT_ACTIVE || (swap && state_q[nxt_slot_q] == SLOT_READY), clk_i, rst_n)
  `FBK_ASSERT(StartFreeSlotA,
              wc_start_q |-> state_q[shadow_q] == SLOT_COMPUTING && count_q[shadow_q] == '0, clk_i, rst_n)

  for (genvar s = 0; s < 2; s++) begin : g_progress
    `FBK_ASSERT(RetiredFreedA,
                state_q[s] == SLOT_RETIRED && count_q[s] == '0 |=> state_q[s] == SLOT_FREE, clk_i, rst_n)
  end

`ifdef FBK_ASSERTIONS_ON
  // A COMMIT is answered within COMMIT_BOUND cycles in which the table port is
  // idle. The wait for the last table burst is not counted.
  localparam int unsigned COMMIT_BOUND = 10;

  logic [3:0] commit_wait_q;
  logic wave_aborted_q;
  logic aborted_end;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      commit_wait_q <= '0;
    end else if (!cmd_valid || cmd_done) begin
      commit_wait_q <= '0;
    end else if (!(cmd_state_q == CMD_HOLD && tbl_busy_i) && commit_wait_q != '1) begin
      commit_wait_q <= commit_wait_q + 4'd1;
    end
  end

  // An aborted computation never makes its slot READY
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wave_aborted_q <= 1'b0;
    end else if (wc_start_q || wc_done_i) begin
      wave_aborted_q <= 1'b0;
    end else if (wc_abort_q) begin
      wave_aborted_q <= 1'b1;
    end
  end

  `FBK_ASSERT(CommitAnsweredA, 32'(commit_wait_q) < COMMIT_BOUND, clk_i, rst_n)
  assign aborted_end = wc_done_i && (wave_aborted_q || wc_abort_q);

  `FBK_ASSERT(AbortFreesA, aborted_end |=> state_q[$past(shadow_q)] == SLOT_FREE, clk_i, rst_n)
`endif

endmodule
