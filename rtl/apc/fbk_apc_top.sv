// Adaptive pulse-compression engine. Ingress captures each accepted PRI into
// a record bank, and the scheduler then walks the bank's work through the FIR
// engine, the solver and the update unit, whose final estimates leave through
// egress. The waveform unit holds the sets and the register unit the APB
// port, the commit checks and the counters.
`include "fbk_assert.svh"

module fbk_apc_top
  import fbk_apc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input  logic [255:0] s_axis_tdata_i,
    input  logic         s_axis_tuser_i,
    input  logic         s_axis_tlast_i,
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,

    // Output stream
    output logic [63:0] m_axis_tdata_o,
    output logic [19:0] m_axis_tuser_o,
    output logic        m_axis_tlast_o,
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,

    // Control
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o
);

  import fbk_apc_regs_pkg::PRI_CYC_W;

  // The budget calculator models the solver's issue distances
  if (fbk_apc_sched_pkg::SOLVE_D_L != fbk_apc_solver_pkg::LOAD_TO_S ||
      fbk_apc_sched_pkg::SOLVE_D_P != fbk_apc_solver_pkg::PIVOT_TO_S ||
      fbk_apc_sched_pkg::SOLVE_D_S != fbk_apc_solver_pkg::S_TO_A) begin : g_budget_check
    $error("fbk_apc_top: the budget's solver distances differ from the solver's");
  end

  logic rst_n;

  // Sets
  logic nxt_valid;
  apc_set_t nxt_set;
  apc_set_t [1:0] bank_set;
  apc_taps_t [1:0] bank_taps;
  apc_set_t sh_set;
  logic [PRI_CYC_W-1:0] sh_pri_cycles;
  apc_set_t act_set;
  logic [PRI_CYC_W-1:0] act_pri_cycles;
  logic [ENERGY_W-1:0] act_es;

  // PRI acceptance and banks
  logic pri_start;
  logic pri_accept;
  logic pri_bank;
  logic [SEQ_W-1:0] pri_seq;
  logic [SEQ_W-1:0] seq;
  logic close_valid;
  logic close_bank;
  logic [POS_W:0] close_nrec;
  logic [1:0] bank_busy;
  logic [1:0] bank_release;
  logic processing;

  // Record bank reads
  logic rec_rd;
  logic rec_bank;
  logic [REC_ADDR_W-1:0] rec_addr;
  csample_t rec_data[NUM_CH];
  csample_t [NUM_CH-1:0] rec_data_packed;

  // Commit
  logic derive_req;
  logic derive_done;
  logic [ENERGY_W-1:0] derive_es;
  fp_t derive_inv;
  fp_t derive_sqrt;
  logic budget_req;
  logic budget_done;
  logic [PRI_CYC_W-1:0] budget_need;
  logic commit;
  logic abort;
  logic pending;
  logic active_valid;
  logic swap;

  // Shadow and active taps
  logic tap_we;
  logic [TAP_W-1:0] tap_addr;
  csample_t tap_wdata;
  csample_t tap_rdata;
  csample_t act_tap_rdata;

  // Work
  logic job_valid;
  logic job_ready;
  fir_job_t job;
  logic cmd_valid;
  logic cmd_ready;
  solve_cmd_t cmd;
  logic done_valid;
  apc_tag_t done_tag;

  // D window
  logic [DWIN_SLOTS-1:0] dwin_full;
  logic [DWIN_SLOTS-1:0] dwin_release;
  logic dwin_rd;
  logic dwin_slot;
  logic [DWIN_ROW_W-1:0] dwin_row;
  logic [TAP_W-1:0] dwin_off;
  cfp_t [LANES-1:0] dwin_data;

  // Estimate RAM reads
  logic rho_rd;
  logic rho_bank;
  logic [CTX_W-1:0] rho_ctx;
  logic [K_W-1:0] rho_stage;
  logic [EXT_W-1:0] rho_pos;
  fp_t rho_data;

  // Results
  logic mf_valid;
  logic mf_ready;
  mf_res_t mf;
  logic res_valid;
  logic res_ready;
  solve_res_t res;
  logic est_valid;
  logic est_ready;
  est_out_t est;

  // Events
  logic evt_drop_overrun;
  logic evt_drop_inactive;
  logic [3:0] evt_drop_count;
  logic evt_framing;
  logic evt_sat_beat;
  logic evt_record;
  logic lag_sat;
  logic [1:0] upd_sat_inc;
  logic upd_clamp_inc;
  logic [1:0] clamp_inc;
  logic [2:0] fpsat_inc;

  // Idle flags, read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fir_idle;
  logic solver_idle;
  logic update_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset synchronizer
  fbk_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Input stream and record banks
  fbk_apc_ingress u_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axis_tdata_i     (s_axis_tdata_i),
      .s_axis_tuser_i     (s_axis_tuser_i),
      .s_axis_tlast_i     (s_axis_tlast_i),
      .s_axis_tvalid_i    (s_axis_tvalid_i),
      .s_axis_tready_o    (s_axis_tready_o),
      .nxt_valid_i        (nxt_valid),
      .nxt_set_i          (nxt_set),
      .pri_start_o        (pri_start),
      .pri_accept_o       (pri_accept),
      .pri_bank_o         (pri_bank),
      .pri_seq_o          (pri_seq),
      .seq_o              (seq),
      .close_valid_o      (close_valid),
      .close_bank_o       (close_bank),
      .close_nrec_o       (close_nrec),
      .bank_busy_o        (bank_busy),
      .bank_release_i     (bank_release),
      .rec_rd_i           (rec_rd),
      .rec_bank_i         (rec_bank),
      .rec_addr_i         (rec_addr),
      .rec_data_o         (rec_data),
      .evt_drop_overrun_o (evt_drop_overrun),
      .evt_drop_inactive_o(evt_drop_inactive),
      .evt_drop_count_o   (evt_drop_count),
      .evt_framing_o      (evt_framing)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_rec_data
    assign rec_data_packed[c] = rec_data[c];
  end

  // Waveform, derived values and sets
  fbk_apc_wave u_wave (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tap_we_i        (tap_we),
      .tap_addr_i      (tap_addr),
      .tap_wdata_i     (tap_wdata),
      .tap_rdata_o     (tap_rdata),
      .act_tap_rdata_o (act_tap_rdata),
      .sh_set_i        (sh_set),
      .sh_pri_cycles_i (sh_pri_cycles),
      .derive_req_i    (derive_req),
      .derive_done_o   (derive_done),
      .derive_es_o     (derive_es),
      .derive_inv_o    (derive_inv),
      .derive_sqrt_o   (derive_sqrt),
      .commit_i        (commit),
      .abort_i         (abort),
      .pending_o       (pending),
      .active_valid_o  (active_valid),
      .swap_o          (swap),
      .nxt_valid_o     (nxt_valid),
      .nxt_set_o       (nxt_set),
      .pri_start_i     (pri_start),
      .pri_accept_i    (pri_accept),
      .pri_bank_i      (pri_bank),
      .pri_seq_i       (pri_seq),
      .close_valid_i   (close_valid),
      .close_bank_i    (close_bank),
      .close_nrec_i    (close_nrec),
      .set_o           (bank_set),
      .taps_o          (bank_taps),
      .act_set_o       (act_set),
      .act_pri_cycles_o(act_pri_cycles),
      .act_es_o        (act_es)
  );

  // Registers
  assign clamp_inc = {1'b0, upd_clamp_inc};
  assign fpsat_inc = {1'b0, upd_sat_inc} + {2'b00, lag_sat};

  fbk_apc_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .sh_set_o           (sh_set),
      .sh_pri_cycles_o    (sh_pri_cycles),
      .derive_req_o       (derive_req),
      .derive_done_i      (derive_done),
      .derive_es_i        (derive_es),
      .derive_inv_i       (derive_inv),
      .derive_sqrt_i      (derive_sqrt),
      .budget_req_o       (budget_req),
      .budget_done_i      (budget_done),
      .budget_need_i      (budget_need),
      .commit_o           (commit),
      .abort_o            (abort),
      .pending_i          (pending),
      .active_valid_i     (active_valid),
      .swap_i             (swap),
      .tap_we_o           (tap_we),
      .tap_addr_o         (tap_addr),
      .tap_wdata_o        (tap_wdata),
      .tap_rdata_i        (tap_rdata),
      .act_tap_rdata_i    (act_tap_rdata),
      .act_set_i          (act_set),
      .act_pri_cycles_i   (act_pri_cycles),
      .act_es_i           (act_es),
      .bank_busy_i        (bank_busy),
      .processing_i       (processing),
      .seq_i              (seq),
      .evt_drop_overrun_i (evt_drop_overrun),
      .evt_drop_inactive_i(evt_drop_inactive),
      .evt_drop_count_i   (evt_drop_count),
      .evt_framing_i      (evt_framing),
      .evt_sat_beat_i     (evt_sat_beat),
      .evt_record_i       (evt_record),
      .evt_clamp_inc_i    (clamp_inc),
      .evt_fpsat_inc_i    (fpsat_inc)
  );

  // Scheduler and compute budget
  fbk_apc_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .set_i         (bank_set),
      .close_valid_i (close_valid),
      .close_bank_i  (close_bank),
      .bank_release_o(bank_release),
      .processing_o  (processing),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_o         (job),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .done_valid_i  (done_valid),
      .done_tag_i    (done_tag),
      .budget_req_i  (budget_req),
      .budget_set_i  (sh_set),
      .budget_done_o (budget_done),
      .budget_need_o (budget_need)
  );

  // FIR engine
  fbk_apc_fir u_fir (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .set_i         (bank_set),
      .taps_i        (bank_taps),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .rec_rd_o      (rec_rd),
      .rec_bank_o    (rec_bank),
      .rec_addr_o    (rec_addr),
      .rec_data_i    (rec_data_packed),
      .rho_rd_o      (rho_rd),
      .rho_bank_o    (rho_bank),
      .rho_ctx_o     (rho_ctx),
      .rho_stage_o   (rho_stage),
      .rho_pos_o     (rho_pos),
      .rho_data_i    (rho_data),
      .mf_valid_o    (mf_valid),
      .mf_ready_i    (mf_ready),
      .mf_o          (mf),
      .dwin_full_o   (dwin_full),
      .dwin_release_i(dwin_release),
      .dwin_rd_i     (dwin_rd),
      .dwin_slot_i   (dwin_slot),
      .dwin_row_i    (dwin_row),
      .dwin_off_i    (dwin_off),
      .dwin_data_o   (dwin_data),
      .lag_sat_o     (lag_sat),
      .idle_o        (fir_idle)
  );

  // Solver
  fbk_apc_solver u_solver (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .set_i         (bank_set),
      .taps_i        (bank_taps),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .dwin_full_i   (dwin_full),
      .dwin_release_o(dwin_release),
      .dwin_rd_o     (dwin_rd),
      .dwin_slot_o   (dwin_slot),
      .dwin_row_o    (dwin_row),
      .dwin_off_o    (dwin_off),
      .dwin_data_i   (dwin_data),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready),
      .res_o         (res),
      .idle_o        (solver_idle)
  );

  // Update unit and estimate RAM
  fbk_apc_update u_update (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .set_i       (bank_set),
      .mf_valid_i  (mf_valid),
      .mf_ready_o  (mf_ready),
      .mf_i        (mf),
      .res_valid_i (res_valid),
      .res_ready_o (res_ready),
      .res_i       (res),
      .rho_rd_i    (rho_rd),
      .rho_bank_i  (rho_bank),
      .rho_ctx_i   (rho_ctx),
      .rho_stage_i (rho_stage),
      .rho_pos_i   (rho_pos),
      .rho_data_o  (rho_data),
      .out_valid_o (est_valid),
      .out_ready_i (est_ready),
      .out_o       (est),
      .done_valid_o(done_valid),
      .done_tag_o  (done_tag),
      .sat_inc_o   (upd_sat_inc),
      .clamp_inc_o (upd_clamp_inc),
      .idle_o      (update_idle)
  );

  // Output stream
  fbk_apc_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .set_i          (bank_set),
      .est_valid_i    (est_valid),
      .est_ready_o    (est_ready),
      .est_i          (est),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .evt_sat_beat_o (evt_sat_beat),
      .evt_record_o   (evt_record)
  );

  // Assertions across units
  `FBK_ASSERT(a_ready_in_reset_low, !rst_n |-> !s_axis_tready_o, clk_i, 1'b1)
  `FBK_ASSERT(a_release_processed, bank_release != '0 |-> fir_idle && solver_idle, clk_i, rst_n)
  `FBK_ASSERT(a_job_bank_busy, job_valid |-> bank_busy[job.tag.bank], clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_tvalid, m_axis_tvalid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_tready, s_axis_tready_o, clk_i, rst_n)
  `FBK_COVER(c_processing_and_capture, processing && bank_busy == 2'b11, clk_i, rst_n)

endmodule
