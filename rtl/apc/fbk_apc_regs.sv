// APB4 slave of the adaptive engine with the shadow registers, COMMIT and
// ABORT, the commit checks, the event counters and the interrupt registers.
// As in the pulse-compression engine, PADDR is registered in the setup phase
// and decoded in the first access cycle, so a normal access has one wait
// state. COMMIT holds PREADY low while the wave unit derives E_s and its
// values and the scheduler answers the budget request, then checks the set.
module fbk_apc_regs
  import fbk_apc_pkg::*;
  import fbk_apc_regs_pkg::*;
#(
    parameter int unsigned RST_STAGES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [ADDR_W-1:0] paddr_i,
    input  logic              psel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // PENABLE is read by the assertions only, and PPROT is ignored
    input  logic              penable_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              pwrite_i,
    input  logic [DATA_W-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              pready_o,
    output logic [DATA_W-1:0] prdata_o,
    output logic              pslverr_o,
    output logic              irq_o,

    // Shadow set
    output apc_set_t                 sh_set_o,
    output logic     [PRI_CYC_W-1:0] sh_pri_cycles_o,

    // Derivation and budget for COMMIT
    output logic                 derive_req_o,
    input  logic                 derive_done_i,
    input  logic [ ENERGY_W-1:0] derive_es_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The wave unit keeps the derived values with the pending set
    input  fp_t                  derive_inv_i,
    input  fp_t                  derive_sqrt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 budget_req_o,
    input  logic                 budget_done_i,
    input  logic [PRI_CYC_W-1:0] budget_need_i,

    // Commands and set state
    output logic commit_o,
    output logic abort_o,
    input  logic pending_i,
    input  logic active_valid_i,
    input  logic swap_i,

    // Taps
    output logic                 tap_we_o,
    output logic     [TAP_W-1:0] tap_addr_o,
    output csample_t             tap_wdata_o,
    input  csample_t             tap_rdata_i,
    input  csample_t             act_tap_rdata_i,

    // Active set
    /* verilator lint_off UNUSEDSIGNAL */
    // n_rec and seq of the active set are not registers
    input apc_set_t                 act_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [PRI_CYC_W-1:0] act_pri_cycles_i,
    input logic     [ ENERGY_W-1:0] act_es_i,

    // Status
    input logic [      1:0] bank_busy_i,
    input logic             processing_i,
    input logic [SEQ_W-1:0] seq_i,

    // Events, increments of this cycle
    input logic       evt_drop_overrun_i,
    input logic       evt_drop_inactive_i,
    input logic [3:0] evt_drop_count_i,
    input logic       evt_framing_i,
    input logic       evt_sat_beat_i,
    input logic       evt_record_i,
    input logic [1:0] evt_clamp_inc_i,
    input logic [2:0] evt_fpsat_inc_i
);

  `include "fbk_assert.svh"

  localparam logic [3:0] STRB_ALL = 4'b1111;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam int unsigned FP_PAD_W = FP_W - SIGMA2_W;

  // Register fields
  localparam int unsigned R0_W = 12;
  localparam int unsigned M_W = 12;
  localparam int unsigned ES_HI_W = ENERGY_W - DATA_W;

  // Tap windows: SH_TAP at 0x100 and ACT_TAP at 0x180, 32 words each
  localparam int unsigned TAP_WIN_LSB = TAP_W + 2;

  if (FP_W < SIGMA2_W) begin : g_format_check
    $error("fbk_apc_regs takes a format of at least F = 24");
  end

  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef enum logic [2:0] {
    APB_IDLE   = 3'd0,
    APB_DECODE = 3'd1,
    APB_ACCESS = 3'd2,
    APB_COMMIT = 3'd3,
    APB_CHECK  = 3'd4
  } apb_state_e;

  // Shadow registers
  logic       [      N_W-1:0] sh_n_q;
  logic       [      K_W-1:0] sh_k_q;
  logic                       sh_alpha_half_q;
  logic                       sh_gc_q;
  logic       [ SIGMA2_W-1:0] sh_sigma2_q;
  logic       [     R0_W-1:0] sh_r0_q;
  logic       [      L_W-1:0] sh_l_q;
  logic       [      M_W-1:0] sh_m_q;
  logic       [   NUM_CH-1:0] sh_chmask_q;
  logic       [PRI_CYC_W-1:0] sh_pri_cycles_q;

  // Access sequencing
  apb_state_e                 state_q;
  apb_state_e                 state_d;
  logic       [   ADDR_W-1:0] addr_q;
  logic                       pready_q;
  logic                       pready_d;
  logic                       pslverr_q;
  logic                       pslverr_d;
  logic       [   DATA_W-1:0] prdata_q;
  logic       [   DATA_W-1:0] prdata_d;
  logic                       write_ok_q;
  logic                       write_ok_d;
  logic                       refused_q;
  logic                       refused_d;
  logic                       abort_q;
  logic                       abort_d;
  logic                       derive_req_q;
  logic                       derive_req_d;

  // COMMIT
  logic                       derive_seen_q;
  logic                       budget_seen_q;
  logic                       es_zero_q;
  logic                       over_budget_q;
  logic       [PRI_CYC_W-1:0] need_seen_q;
  logic                       range_bad_q;
  logic                       mask_bad_q;
  logic                       sigma2_bad_q;
  cause_e                     check_cause;
  logic                       commit_q;
  logic                       commit_ref_q;
  logic                       commit_end_d;
  cause_e                     commit_cause_q;
  cause_e                     cause_q;
  logic       [PRI_CYC_W-1:0] need_q;

  // Decode of the registered address
  logic                       setup;
  logic                       mapped;
  logic                       writable;
  logic                       is_cmd;
  logic                       sh_tap_hit;
  logic                       act_tap_hit;
  logic                       write_bad;
  logic       [   DATA_W-1:0] rd_data;
  logic       [    IRQ_W-1:0] irq_status_q;
  logic       [    IRQ_W-1:0] irq_enable_q;
  logic       [    CNT_W-1:0] cnt_q           [NUM_CNT];

  assign sh_tap_hit = addr_q[ADDR_W-1:TAP_WIN_LSB] == REG_SH_TAP0[ADDR_W-1:TAP_WIN_LSB] &&
      addr_q[1:0] == 2'b00;
  assign act_tap_hit = addr_q[ADDR_W-1:TAP_WIN_LSB] == REG_ACT_TAP0[ADDR_W-1:TAP_WIN_LSB] &&
      addr_q[1:0] == 2'b00;

  // PENABLE is not looked at, so that an access cut by our own reset is still
  // answered and the master does not hang.
  assign setup = (state_q == APB_IDLE) && psel_i;

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    is_cmd   = 1'b0;
    rd_data  = '0;

    unique case (addr_q)
      REG_ID: rd_data = ID_VALUE;
      REG_CMD: begin
        writable = 1'b1;
        is_cmd   = 1'b1;
      end
      REG_STATUS: begin
        rd_data[STATUS_ACT_VALID] = active_valid_i;
        rd_data[STATUS_PENDING] = pending_i;
        rd_data[STATUS_BANK0_BUSY+:2] = bank_busy_i;
        rd_data[STATUS_PROCESSING] = processing_i;
      end
      REG_IRQ_STATUS: begin
        writable = 1'b1;
        rd_data[IRQ_W-1:0] = irq_status_q;
      end
      REG_IRQ_ENABLE: begin
        writable = 1'b1;
        rd_data[IRQ_W-1:0] = irq_enable_q;
      end
      REG_CAUSE: rd_data[3:0] = cause_q;
      REG_NEED: rd_data[PRI_CYC_W-1:0] = need_q;

      // Shadow set
      REG_SH_N: begin
        writable = 1'b1;
        rd_data[N_W-1:0] = sh_n_q;
      end
      REG_SH_K: begin
        writable = 1'b1;
        rd_data[K_W-1:0] = sh_k_q;
      end
      REG_SH_MODE: begin
        writable = 1'b1;
        rd_data[1:0] = {sh_gc_q, sh_alpha_half_q};
      end
      REG_SH_SIGMA2: begin
        writable = 1'b1;
        rd_data  = sh_sigma2_q;
      end
      REG_SH_R0: begin
        writable = 1'b1;
        rd_data[R0_W-1:0] = sh_r0_q;
      end
      REG_SH_L: begin
        writable = 1'b1;
        rd_data[L_W-1:0] = sh_l_q;
      end
      REG_SH_M: begin
        writable = 1'b1;
        rd_data[M_W-1:0] = sh_m_q;
      end
      REG_SH_CHMASK: begin
        writable = 1'b1;
        rd_data[NUM_CH-1:0] = sh_chmask_q;
      end
      REG_SH_PRI_CYC: begin
        writable = 1'b1;
        rd_data[PRI_CYC_W-1:0] = sh_pri_cycles_q;
      end

      // Active set
      REG_ACT_N: rd_data[N_W-1:0] = act_set_i.n;
      REG_ACT_K: rd_data[K_W-1:0] = act_set_i.k;
      REG_ACT_MODE: rd_data[1:0] = {act_set_i.gc, act_set_i.alpha_half};
      REG_ACT_SIGMA2: rd_data = act_set_i.sigma2[FP_W-1-:SIGMA2_W];
      REG_ACT_R0: rd_data[R0_W-1:0] = act_set_i.r0[R0_W-1:0];
      REG_ACT_L: rd_data[L_W-1:0] = act_set_i.l;
      REG_ACT_M: rd_data[M_W-1:0] = act_set_i.m[M_W-1:0];
      REG_ACT_CHMASK: rd_data[NUM_CH-1:0] = act_set_i.chmask;
      REG_ACT_PRI_CYC: rd_data[PRI_CYC_W-1:0] = act_pri_cycles_i;
      REG_ES_LO: rd_data = act_es_i[DATA_W-1:0];
      REG_ES_HI: rd_data[ES_HI_W-1:0] = act_es_i[ENERGY_W-1:DATA_W];
      REG_INV_ES: rd_data = act_set_i.inv_es[FP_W-1-:SIGMA2_W];
      REG_SQRT_ES: rd_data = act_set_i.sqrt_es[FP_W-1-:SIGMA2_W];

      // Counters
      REG_CNT_OVERRUN: rd_data[CNT_W-1:0] = cnt_q[CNT_OVERRUN];
      REG_CNT_INACT: rd_data[CNT_W-1:0] = cnt_q[CNT_INACT];
      REG_CNT_FRAMING: rd_data[CNT_W-1:0] = cnt_q[CNT_FRAMING];
      REG_CNT_SAT: rd_data[CNT_W-1:0] = cnt_q[CNT_SAT];
      REG_CNT_REFUSED: rd_data[CNT_W-1:0] = cnt_q[CNT_REFUSED];
      REG_CNT_COMMIT_REF: rd_data[CNT_W-1:0] = cnt_q[CNT_COMMIT_REF];
      REG_CNT_RECORDS: rd_data[CNT_W-1:0] = cnt_q[CNT_RECORDS];
      REG_CNT_CLAMP: rd_data[CNT_W-1:0] = cnt_q[CNT_CLAMP];
      REG_CNT_FPSAT: rd_data[CNT_W-1:0] = cnt_q[CNT_FPSAT];
      REG_PRI_SEQ: rd_data[SEQ_W-1:0] = seq_i;

      // Taps: I in the low half, Q in the high half
      default: begin
        if (sh_tap_hit) begin
          writable = 1'b1;
          rd_data  = {tap_rdata_i.im, tap_rdata_i.re};
        end else if (act_tap_hit) begin
          rd_data = {act_tap_rdata_i.im, act_tap_rdata_i.re};
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign write_bad = !writable || (pstrb_i != STRB_ALL) ||
      (is_cmd && (pwdata_i != CMD_COMMIT) && (pwdata_i != CMD_ABORT));

  always_comb begin
    state_d = state_q;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;
    write_ok_d = 1'b0;
    refused_d = 1'b0;
    abort_d = 1'b0;
    derive_req_d = 1'b0;
    commit_end_d = 1'b0;

    unique case (state_q)
      APB_IDLE: begin
        if (setup) begin
          state_d = APB_DECODE;
        end
      end
      APB_DECODE: begin
        if (!mapped || (pwrite_i && write_bad)) begin
          state_d   = APB_ACCESS;
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          refused_d = 1'b1;
        end else if (pwrite_i && is_cmd && (pwdata_i == CMD_COMMIT)) begin
          state_d = APB_COMMIT;
          derive_req_d = 1'b1;
        end else begin
          state_d = APB_ACCESS;
          pready_d = 1'b1;
          write_ok_d = pwrite_i && !is_cmd;
          abort_d = pwrite_i && is_cmd;
          prdata_d = pwrite_i ? '0 : rd_data;
        end
      end
      APB_COMMIT: begin
        if ((derive_seen_q || derive_done_i) && (budget_seen_q || budget_done_i)) begin
          state_d = APB_CHECK;
        end
      end
      APB_CHECK: begin
        state_d = APB_ACCESS;
        pready_d = 1'b1;
        pslverr_d = check_cause != CAUSE_NONE;
        commit_end_d = 1'b1;
      end
      APB_ACCESS: begin
        state_d = APB_IDLE;
      end
      default: begin
        state_d = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= APB_IDLE;
      addr_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      write_ok_q <= 1'b0;
      refused_q <= 1'b0;
      abort_q <= 1'b0;
      derive_req_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (setup) addr_q <= paddr_i;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
      write_ok_q <= write_ok_d;
      refused_q <= refused_d;
      abort_q <= abort_d;
      derive_req_q <= derive_req_d;
    end
  end

  // Writes land in the last access cycle, with PWDATA still held
  logic write_fire;
  logic apb_refused;

  assign write_fire  = write_ok_q;
  assign apb_refused = refused_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sh_n_q <= '0;
      sh_k_q <= '0;
      sh_alpha_half_q <= 1'b0;
      sh_gc_q <= 1'b0;
      sh_sigma2_q <= '0;
      sh_r0_q <= '0;
      sh_l_q <= '0;
      sh_m_q <= '0;
      sh_chmask_q <= '0;
      sh_pri_cycles_q <= '0;
    end else if (write_fire) begin
      unique case (addr_q)
        REG_SH_N: sh_n_q <= pwdata_i[N_W-1:0];
        REG_SH_K: sh_k_q <= pwdata_i[K_W-1:0];
        REG_SH_MODE: begin
          sh_alpha_half_q <= pwdata_i[0];
          sh_gc_q <= pwdata_i[1];
        end
        REG_SH_SIGMA2: sh_sigma2_q <= pwdata_i;
        REG_SH_R0: sh_r0_q <= pwdata_i[R0_W-1:0];
        REG_SH_L: sh_l_q <= pwdata_i[L_W-1:0];
        REG_SH_M: sh_m_q <= pwdata_i[M_W-1:0];
        REG_SH_CHMASK: sh_chmask_q <= pwdata_i[NUM_CH-1:0];
        REG_SH_PRI_CYC: sh_pri_cycles_q <= pwdata_i[PRI_CYC_W-1:0];
        default: ;
      endcase
    end
  end

  assign tap_we_o = write_fire && sh_tap_hit;
  assign tap_addr_o = addr_q[TAP_WIN_LSB-1:2];
  assign tap_wdata_o.re = pwdata_i[SAMPLE_W-1:0];
  assign tap_wdata_o.im = pwdata_i[DATA_W-1:SAMPLE_W];

  // Shadow set toward the wave unit and the budget calculator
  always_comb begin
    sh_set_o = '0;
    sh_set_o.n = sh_n_q;
    sh_set_o.k = sh_k_q;
    sh_set_o.alpha_half = sh_alpha_half_q;
    sh_set_o.gc = sh_gc_q;
    sh_set_o.sigma2 = fp_t'({sh_sigma2_q, {FP_PAD_W{1'b0}}});
    sh_set_o.r0 = POS_W'(sh_r0_q);
    sh_set_o.l = sh_l_q;
    sh_set_o.m = POS_W'(sh_m_q);
    sh_set_o.chmask = sh_chmask_q;
  end

  assign sh_pri_cycles_o = sh_pri_cycles_q;

  // Checks of the shadow registers. They cannot change while COMMIT runs,
  // so they are registered every cycle and are settled long before the
  // derivation is done.
  logic [POS_W-1:0] window_end;

  assign window_end = POS_W'(sh_r0_q) + POS_W'(sh_l_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      range_bad_q  <= 1'b0;
      mask_bad_q   <= 1'b0;
      sigma2_bad_q <= 1'b0;
    end else begin
      range_bad_q <= (sh_n_q < N_W'(N_MIN)) || (sh_n_q > N_W'(N_MAX)) || (sh_l_q == '0) ||
          (sh_l_q > L_W'(L_MAX)) || (window_end > POS_W'(POS_MAX));
      mask_bad_q <= sh_chmask_q == '0;
      sigma2_bad_q <= sh_sigma2_q[SIGMA2_W-1] || (sh_sigma2_q[30:23] < SIGMA2_EXP_MIN) ||
          (sh_sigma2_q[30:23] > SIGMA2_EXP_MAX) ||
          ((sh_sigma2_q[30:23] == SIGMA2_EXP_MAX) && (sh_sigma2_q[22:0] != '0));
    end
  end

  // Answers of the wave unit and the budget calculator
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      derive_seen_q <= 1'b0;
      budget_seen_q <= 1'b0;
      es_zero_q <= 1'b0;
      over_budget_q <= 1'b0;
      need_seen_q <= '0;
    end else begin
      if (state_q == APB_CHECK) begin
        derive_seen_q <= 1'b0;
      end else if (derive_done_i) begin
        derive_seen_q <= 1'b1;
        es_zero_q <= derive_es_i == '0;
      end
      if (state_q == APB_CHECK) begin
        budget_seen_q <= 1'b0;
      end else if (budget_done_i) begin
        budget_seen_q <= 1'b1;
        need_seen_q   <= budget_need_i;
        over_budget_q <= budget_need_i > sh_pri_cycles_q;
      end
    end
  end

  // First failing check, in the order of the cause codes
  always_comb begin
    if (pending_i) check_cause = CAUSE_PENDING;
    else if (range_bad_q) check_cause = CAUSE_RANGE;
    else if (mask_bad_q) check_cause = CAUSE_MASK;
    else if (sigma2_bad_q) check_cause = CAUSE_SIGMA2;
    else if (es_zero_q) check_cause = CAUSE_ZERO_ENERGY;
    else if (over_budget_q) check_cause = CAUSE_BUDGET;
    else check_cause = CAUSE_NONE;
  end

  // Outcome, applied in the completion cycle
  logic commit_refused;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_ref_q <= 1'b0;
      commit_cause_q <= CAUSE_NONE;
      cause_q <= CAUSE_NONE;
      need_q <= '0;
    end else begin
      commit_q <= commit_end_d && (check_cause == CAUSE_NONE);
      commit_ref_q <= commit_end_d && (check_cause != CAUSE_NONE);
      if (commit_end_d) begin
        commit_cause_q <= check_cause;
      end
      if (commit_ref_q) begin
        cause_q <= commit_cause_q;
      end
      if ((commit_q || commit_ref_q) &&
          ((commit_cause_q == CAUSE_NONE) || (commit_cause_q == CAUSE_BUDGET))) begin
        need_q <= need_seen_q;
      end
    end
  end

  assign commit_refused = commit_ref_q;

  // Interrupts: an event wins over a clear in the same cycle
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;
  logic             irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DROP_OVERRUN] = evt_drop_overrun_i;
    irq_set[IRQ_DROP_INACTIVE] = evt_drop_inactive_i;
    irq_set[IRQ_FRAMING] = evt_framing_i;
    irq_set[IRQ_SATURATION] = evt_sat_beat_i;
    irq_set[IRQ_REFUSED_WRITE] = apb_refused;
    irq_set[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_set[IRQ_SWAP_DONE] = swap_i;
    irq_set[IRQ_PIVOT_CLAMP] = evt_clamp_inc_i != '0;
    irq_set[IRQ_FP_SATURATED] = evt_fpsat_inc_i != '0;

    irq_clear = '0;
    if (write_fire && (addr_q == REG_IRQ_STATUS)) begin
      irq_clear = pwdata_i[IRQ_W-1:0];
    end

    irq_enable_d = irq_enable_q;
    if (write_fire && (addr_q == REG_IRQ_ENABLE)) begin
      irq_enable_d = pwdata_i[IRQ_W-1:0];
    end

    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  // irq_q is the OR of the registers' next values, so irq_o follows
  // IRQ_STATUS and IRQ_ENABLE in the same cycle, from a flop.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  // Saturating counters
  logic [CNT_INC_W-1:0] cnt_inc[NUM_CNT];

  always_comb begin
    cnt_inc[CNT_OVERRUN] = evt_drop_overrun_i ? CNT_INC_W'(evt_drop_count_i) : '0;
    cnt_inc[CNT_INACT] = evt_drop_inactive_i ? CNT_INC_W'(evt_drop_count_i) : '0;
    cnt_inc[CNT_FRAMING] = CNT_INC_W'(evt_framing_i);
    cnt_inc[CNT_SAT] = CNT_INC_W'(evt_sat_beat_i);
    cnt_inc[CNT_REFUSED] = CNT_INC_W'(apb_refused);
    cnt_inc[CNT_COMMIT_REF] = CNT_INC_W'(commit_refused);
    cnt_inc[CNT_RECORDS] = CNT_INC_W'(evt_record_i);
    cnt_inc[CNT_CLAMP] = CNT_INC_W'(evt_clamp_inc_i);
    cnt_inc[CNT_FPSAT] = CNT_INC_W'(evt_fpsat_inc_i);
  end

  for (genvar i = 0; i < NUM_CNT; i++) begin : g_cnt
    logic [  CNT_W:0] sum;
    logic [CNT_W-1:0] count;

    assign count = cnt_q[i];
    assign sum   = {1'b0, count} + (CNT_W + 1)'(cnt_inc[i]);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[i] <= '0;
      end else if (sum[CNT_W]) begin
        cnt_q[i] <= CNT_MAX;
      end else begin
        cnt_q[i] <= sum[CNT_W-1:0];
      end
    end

    // Under Verilator a $past of a signal declared in a generate loop reads the
    // first iteration's history, so each counter keeps its own previous value
`ifdef FBK_ASSERTIONS_ON
    logic [CNT_W-1:0] past_count_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) past_count_q <= '0;
      else past_count_q <= count;
    end
`endif

    `FBK_ASSERT(a_cnt_no_wrap, count >= past_count_q, clk_i, rst_n)
    `FBK_COVER(c_cnt_saturated, count == CNT_MAX && cnt_inc[i] != '0, clk_i, rst_n)
  end

  // Outputs
  assign pready_o     = pready_q;
  assign pslverr_o    = pslverr_q;
  assign prdata_o     = prdata_q;
  assign irq_o        = irq_q;
  assign derive_req_o = derive_req_q;
  assign budget_req_o = derive_req_q;
  assign commit_o     = commit_q;
  assign abort_o      = abort_q;

  // Assertions
  `FBK_ASSERT(a_enable_in_select, penable_i |-> psel_i, clk_i, rst_n)
  `FBK_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_n)
  `FBK_ASSERT(a_access_held,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_n)
  `FBK_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i, clk_i, rst_n)
  `FBK_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_n)
  `FBK_ASSERT(a_derive_done_waited, derive_done_i |-> state_q == APB_COMMIT && !derive_seen_q,
              clk_i, rst_n)
  `FBK_ASSERT(a_budget_done_waited, budget_done_i |-> state_q == APB_COMMIT && !budget_seen_q,
              clk_i, rst_n)
  `FBK_ASSERT(a_one_command, $onehot0({commit_o, abort_o, derive_req_o}), clk_i, rst_n)
  `FBK_ASSERT(a_commit_completes, (commit_o || commit_refused) |-> pready_o, clk_i, rst_n)
  `FBK_ASSERT(a_commit_pending, commit_o |-> !pending_i ##1 pending_i, clk_i, rst_n)
  `FBK_ASSERT(a_one_drop, !(evt_drop_overrun_i && evt_drop_inactive_i), clk_i, rst_n)
  `FBK_ASSERT(a_pending_needs_commit, $rose(pending_i) |-> $past(commit_o), clk_i, rst_n)
  `FBK_ASSERT(a_swap_pending, swap_i |-> pending_i, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_ready_known, pready_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_error_known, pslverr_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_done_known, {derive_done_i, budget_done_i}, clk_i, rst_n)
  `FBK_COVER(c_access_after_reset, psel_i && penable_i && state_q == APB_IDLE, clk_i, rst_n)
  `FBK_COVER(c_budget_last, state_q == APB_COMMIT && derive_seen_q && budget_done_i, clk_i, rst_n)
  `FBK_COVER(c_done_together, derive_done_i && budget_done_i, clk_i, rst_n)
  `FBK_COVER(c_commit_accepted, commit_o, clk_i, rst_n)
  for (genvar cause = 1; cause <= int'(CAUSE_BUDGET); cause++) begin : g_cause_cover
    `FBK_COVER(c_refused, commit_refused && commit_cause_q == cause_e'(cause), clk_i, rst_n)
  end
  `FBK_COVER(c_abort_pending, abort_o && pending_i, clk_i, rst_n)
  `FBK_COVER(c_clear_race, (irq_clear & irq_set) != '0, clk_i, rst_n)

endmodule
