// FIR engine of the adaptive engine. Jobs are taken in order through a
// one-entry register: a matched-filter job streams its channel's record
// through the integer lanes, and a lag-sum job fetches rho and y and then
// fills a D-window slot through the floating-point lanes. The record port
// serves one job at a time, but a job starts while the one before it still
// drains, so the matched filter of one channel can run beside the lag sums
// of another.
`include "fbk_assert.svh"

module fbk_apc_fir
  import fbk_apc_pkg::*;
  import fbk_apc_fir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apc_set_t  [1:0] set_i,
    input apc_taps_t [1:0] taps_i,

    // Jobs
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  fir_job_t job_i,

    // Record bank
    output logic                      rec_rd_o,
    output logic                      rec_bank_o,
    output logic     [REC_ADDR_W-1:0] rec_addr_o,
    input  csample_t [    NUM_CH-1:0] rec_data_i,

    // Previous-stage rho
    output logic             rho_rd_o,
    output logic             rho_bank_o,
    output logic [CTX_W-1:0] rho_ctx_o,
    output logic [  K_W-1:0] rho_stage_o,
    output logic [EXT_W-1:0] rho_pos_o,
    input  fp_t              rho_data_i,

    // Matched-filter results
    output logic    mf_valid_o,
    input  logic    mf_ready_i,
    output mf_res_t mf_o,

    // D window
    output logic [DWIN_SLOTS-1:0] dwin_full_o,
    input  logic [DWIN_SLOTS-1:0] dwin_release_i,
    input  logic                  dwin_rd_i,
    input  logic                  dwin_slot_i,
    input  logic [DWIN_ROW_W-1:0] dwin_row_i,
    input  logic [     TAP_W-1:0] dwin_off_i,
    output cfp_t [     LANES-1:0] dwin_data_o,

    output logic lag_sat_o,
    output logic idle_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(1)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Job register and dispatch
  logic     pend_q;
  fir_job_t pend_job_q;
  logic     mf_busy;
  logic     mf_idle;
  logic     lag_busy;
  logic     lag_fetch;
  logic     lag_idle;
  logic     start_mf;
  logic     start_lag;
  logic     dispatch;
  logic     accept;

  assign start_mf = pend_q && pend_job_q.kind == FIR_MF && !mf_busy && !lag_fetch;
  assign start_lag   = pend_q && pend_job_q.kind == FIR_LAG && !mf_busy && !lag_busy &&
                       !dwin_full_o[pend_job_q.slot];
  assign dispatch = start_mf || start_lag;
  assign job_ready_o = !pend_q || dispatch;
  assign accept = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) pend_q <= 1'b0;
    else if (accept) pend_q <= 1'b1;
    else if (dispatch) pend_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (accept) pend_job_q <= job_i;
  end

  // Matched filter
  logic                  mf_rec_rd;
  logic                  mf_rec_bank;
  logic [REC_ADDR_W-1:0] mf_rec_addr;

  fbk_apc_fir_mf u_mf (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .set_i     (set_i),
      .taps_i    (taps_i),
      .start_i   (start_mf),
      .tag_i     (pend_job_q.tag),
      .busy_o    (mf_busy),
      .idle_o    (mf_idle),
      .rec_rd_o  (mf_rec_rd),
      .rec_bank_o(mf_rec_bank),
      .rec_addr_o(mf_rec_addr),
      .rec_data_i(rec_data_i),
      .mf_valid_o(mf_valid_o),
      .mf_ready_i(mf_ready_i),
      .mf_o      (mf_o)
  );

  // Lag sums
  logic                          lag_rec_rd;
  logic                          lag_rec_bank;
  logic         [REC_ADDR_W-1:0] lag_rec_addr;
  dwin_col_wr_t                  col_wr;
  dwin_blk_wr_t                  blk_wr;
  logic                          lag_done;
  logic                          lag_done_slot;

  fbk_apc_fir_lag u_lag (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .set_i      (set_i),
      .taps_i     (taps_i),
      .start_i    (start_lag),
      .tag_i      (pend_job_q.tag),
      .slot_i     (pend_job_q.slot),
      .busy_o     (lag_busy),
      .fetch_o    (lag_fetch),
      .idle_o     (lag_idle),
      .rec_rd_o   (lag_rec_rd),
      .rec_bank_o (lag_rec_bank),
      .rec_addr_o (lag_rec_addr),
      .rec_data_i (rec_data_i),
      .rho_rd_o   (rho_rd_o),
      .rho_bank_o (rho_bank_o),
      .rho_ctx_o  (rho_ctx_o),
      .rho_stage_o(rho_stage_o),
      .rho_pos_o  (rho_pos_o),
      .rho_data_i (rho_data_i),
      .col_wr_o   (col_wr),
      .blk_wr_o   (blk_wr),
      .done_o     (lag_done),
      .done_slot_o(lag_done_slot),
      .lag_sat_o  (lag_sat_o)
  );

  // Record port, used by one job at a time
  assign rec_rd_o   = mf_rec_rd || lag_rec_rd;
  assign rec_bank_o = mf_busy ? mf_rec_bank : lag_rec_bank;
  assign rec_addr_o = mf_busy ? mf_rec_addr : lag_rec_addr;

  // D window
  fbk_apc_fir_dwin u_dwin (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .col_wr_i   (col_wr),
      .blk_wr_i   (blk_wr),
      .done_i     (lag_done),
      .done_slot_i(lag_done_slot),
      .full_o     (dwin_full_o),
      .release_i  (dwin_release_i),
      .rd_i       (dwin_rd_i),
      .rd_slot_i  (dwin_slot_i),
      .rd_row_i   (dwin_row_i),
      .rd_off_i   (dwin_off_i),
      .rd_data_o  (dwin_data_o)
  );

  assign idle_o = !pend_q && mf_idle && lag_idle;

  // Assertions
  `FBK_ASSERT_HOLD(a_mf_hold, mf_valid_o, mf_ready_i, mf_o)
  `FBK_ASSERT(a_one_reader, !(mf_rec_rd && lag_rec_rd))
  `FBK_ASSERT(a_lag_slot_free, start_lag |-> !dwin_full_o[pend_job_q.slot])
  `FBK_ASSERT(a_dwin_read_full, dwin_rd_i |-> dwin_full_o[dwin_slot_i])
  `FBK_ASSERT(a_release_full, (dwin_release_i & ~dwin_full_o) == '0)
  `FBK_ASSERT_KNOWN(a_known_ready, job_ready_o)
  `FBK_ASSERT_KNOWN(a_known_mf_valid, mf_valid_o)
  `FBK_ASSERT_KNOWN(a_known_full, dwin_full_o)
  `FBK_ASSERT_KNOWN(a_known_rec_rd, rec_rd_o)
  `FBK_ASSERT_KNOWN(a_known_rho_rd, rho_rd_o)
  `FBK_ASSERT_KNOWN(a_known_sat, lag_sat_o)
  `FBK_ASSERT_KNOWN(a_known_idle, idle_o)
  `FBK_ASSERT_KNOWN(a_known_job_valid, job_valid_i)
  `FBK_COVER(c_job_back_to_back, accept && (mf_busy || lag_busy))
  `FBK_COVER(c_mf_and_lag, mf_busy && lag_busy)
  `FBK_COVER(c_mf_stall, mf_valid_o && !mf_ready_i)
  `FBK_COVER(c_lag_waits_full, pend_q && pend_job_q.kind == FIR_LAG && dwin_full_o[pend_job_q.slot])

endmodule
