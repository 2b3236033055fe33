// Eight-channel pulse-compression engine. Records flow from the ingress framer
// through the forward transform, the spectral multiplier and the inverse
// transform to egress. The waveform unit owns the replica slots and borrows
// the inverse transform for its waveform frame. The scheduler holds the
// registers, commits and slot states.
`include "fbk_assert.svh"

module fbk_top
  import fbk_pkg::*;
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

    // Table port
    input  logic [ 3:0] s_axi_awid_i,
    input  logic [31:0] s_axi_awaddr_i,
    input  logic [ 7:0] s_axi_awlen_i,
    input  logic [ 2:0] s_axi_awsize_i,
    input  logic [ 1:0] s_axi_awburst_i,
    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [63:0] s_axi_wdata_i,
    input  logic [ 7:0] s_axi_wstrb_i,
    input  logic        s_axi_wlast_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    output logic [ 3:0] s_axi_bid_o,
    output logic [ 1:0] s_axi_bresp_o,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,

    output logic irq_o
);

  logic                           rst_n;

  // Next active configuration, offered at a PRI start
  logic                           nxt_valid;
  regset_t                        nxt_rs;
  wavecfg_t                       nxt_wc;
  logic                           nxt_slot;

  // PRI acceptance
  logic                           pri_start;
  logic                           pri_accept;
  ing_event_t                     ing_evt;

  // Record stream into the forward transform
  logic                           fwd_ready;
  logic                           rd_valid;
  logic                           rd_sof;
  logic                           rd_eof;
  cpx16_t                         rd_data;
  desc_t                          rd_desc;

  // Spectrum hand-over
  logic                           spec_valid;
  desc_t                          spec_desc;
  stats_t                         spec_stats;
  logic                           spec_take;
  logic                           spec_done;
  logic                           spec_rd_en;
  logic        [FWD_MAX_LOG2-1:0] spec_rd_addr;
  cpx_fwd_t                       spec_rd_data;
  logic                           fwd_idle;

  // Folded tables
  logic                           fold_rd_en;
  logic                           fold_rd_slot;
  logic        [FWD_MAX_LOG2-1:0] fold_rd_addr;
  fold_t                          fold_rd_data;

  // Replica read and waveform frame
  logic                           rep_rd_en;
  logic                           rep_rd_slot;
  logic        [INV_MAX_LOG2-1:0] rep_rd_addr;
  cpx_inv_t                       rep_rd_data;
  slot_info_t                     slot_info     [2];
  logic                           wf_req;
  logic                           wf_slot;
  logic        [      PEAK_W-1:0] wf_pb;
  logic        [        L1_W-1:0] wf_sb;
  logic                           wf_start;

  // Inverse transform
  logic                           adv;
  logic                           inv_in_valid;
  logic                           inv_in_sof;
  cpx_inv_t                       inv_in_data;
  inv_frame_t                     inv_in_frame;
  logic                           inv_out_valid;
  logic                           inv_out_sof;
  logic                           inv_out_eof;
  cpx_inv_t                       inv_out_data;
  inv_frame_t                     inv_out_frame;

  // Gain table read
  logic                           gain_rd_en;
  logic                           gain_rd_slot;
  logic        [ GAIN_ADDR_W-1:0] gain_rd_addr;
  logic        [      GAIN_W-1:0] gain_rd_data;

  // Egress events and noise estimate
  logic                           rec_done;
  logic                           rec_done_slot;
  logic                           sat_evt;
  logic                           noise_pub;
  logic        [        CH_W-1:0] noise_chan;
  logic        [     NOISE_W-1:0] noise_sum;
  logic        [       IDX_W-1:0] noise_cnt;

  // Waveform commit
  slot_state_e                    slot_state    [2];
  logic                           shadow_slot;
  logic                           wc_start;
  logic                           wc_abort;
  wavecfg_t                       wc_cfg;
  logic                           wc_done;
  cause_e                         wc_result;
  logic        [       IDX_W-1:0] loaded_len    [2];
  logic        [       IDX_W-1:0] gain_len      [2];
  logic                           tbl_hold;
  logic                           tbl_busy;
  logic                           tbl_refused;
  logic                           tbl_wlast_err;

  fbk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  fbk_ingress u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .nxt_valid_i    (nxt_valid),
      .nxt_rs_i       (nxt_rs),
      .nxt_wc_i       (nxt_wc),
      .nxt_slot_i     (nxt_slot),
      .pri_start_o    (pri_start),
      .pri_accept_o   (pri_accept),
      .evt_o          (ing_evt),
      .fwd_ready_i    (fwd_ready),
      .rd_valid_o     (rd_valid),
      .rd_sof_o       (rd_sof),
      .rd_eof_o       (rd_eof),
      .rd_data_o      (rd_data),
      .rd_desc_o      (rd_desc)
  );

  fbk_fwd u_fwd (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .fwd_ready_o   (fwd_ready),
      .rd_valid_i    (rd_valid),
      .rd_sof_i      (rd_sof),
      .rd_eof_i      (rd_eof),
      .rd_data_i     (rd_data),
      .rd_desc_i     (rd_desc),
      .fold_rd_en_o  (fold_rd_en),
      .fold_rd_slot_o(fold_rd_slot),
      .fold_rd_addr_o(fold_rd_addr),
      .fold_rd_data_i(fold_rd_data),
      .spec_valid_o  (spec_valid),
      .spec_desc_o   (spec_desc),
      .spec_stats_o  (spec_stats),
      .spec_take_i   (spec_take),
      .spec_done_i   (spec_done),
      .spec_rd_en_i  (spec_rd_en),
      .spec_rd_addr_i(spec_rd_addr),
      .spec_rd_data_o(spec_rd_data),
      .idle_o        (fwd_idle)
  );

  fbk_specmul u_specmul (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .adv_i          (adv),
      .spec_valid_i   (spec_valid),
      .spec_desc_i    (spec_desc),
      .spec_stats_i   (spec_stats),
      .spec_take_o    (spec_take),
      .spec_done_o    (spec_done),
      .spec_rd_en_o   (spec_rd_en),
      .spec_rd_addr_o (spec_rd_addr),
      .spec_rd_data_i (spec_rd_data),
      .rep_rd_en_o    (rep_rd_en),
      .rep_rd_slot_o  (rep_rd_slot),
      .rep_rd_addr_o  (rep_rd_addr),
      .rep_rd_data_i  (rep_rd_data),
      .slot_info_i    (slot_info),
      .wf_req_i       (wf_req),
      .wf_slot_i      (wf_slot),
      .wf_pb_i        (wf_pb),
      .wf_sb_i        (wf_sb),
      .wf_start_o     (wf_start),
      .inv_valid_o    (inv_in_valid),
      .inv_sof_o      (inv_in_sof),
      .inv_data_o     (inv_in_data),
      .inv_frame_o    (inv_in_frame)
  );

  fbk_inv u_inv (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .adv_i      (adv),
      .in_valid_i (inv_in_valid),
      .in_sof_i   (inv_in_sof),
      .in_data_i  (inv_in_data),
      .in_frame_i (inv_in_frame),
      .out_valid_o(inv_out_valid),
      .out_sof_o  (inv_out_sof),
      .out_eof_o  (inv_out_eof),
      .out_data_o (inv_out_data),
      .out_frame_o(inv_out_frame)
  );

  fbk_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .adv_o          (adv),
      .in_valid_i     (inv_out_valid),
      .in_sof_i       (inv_out_sof),
      .in_eof_i       (inv_out_eof),
      .in_data_i      (inv_out_data),
      .in_frame_i     (inv_out_frame),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .gain_rd_en_o   (gain_rd_en),
      .gain_rd_slot_o (gain_rd_slot),
      .gain_rd_addr_o (gain_rd_addr),
      .gain_rd_data_i (gain_rd_data),
      .noise_pub_o    (noise_pub),
      .noise_chan_o   (noise_chan),
      .noise_sum_o    (noise_sum),
      .noise_cnt_o    (noise_cnt),
      .rec_done_o     (rec_done),
      .rec_done_slot_o(rec_done_slot),
      .sat_evt_o      (sat_evt)
  );

  fbk_wave u_wave (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .slot_state_i   (slot_state),
      .shadow_slot_i  (shadow_slot),
      .tbl_hold_i     (tbl_hold),
      .tbl_busy_o     (tbl_busy),
      .tbl_refused_o  (tbl_refused),
      .tbl_wlast_err_o(tbl_wlast_err),
      .loaded_len_o   (loaded_len),
      .gain_len_o     (gain_len),
      .wc_start_i     (wc_start),
      .wc_abort_i     (wc_abort),
      .wc_cfg_i       (wc_cfg),
      .wc_done_o      (wc_done),
      .wc_result_o    (wc_result),
      .slot_info_o    (slot_info),
      .fold_rd_en_i   (fold_rd_en),
      .fold_rd_slot_i (fold_rd_slot),
      .fold_rd_addr_i (fold_rd_addr),
      .fold_rd_data_o (fold_rd_data),
      .gain_rd_en_i   (gain_rd_en),
      .gain_rd_slot_i (gain_rd_slot),
      .gain_rd_addr_i (gain_rd_addr),
      .gain_rd_data_o (gain_rd_data),
      .rep_rd_en_i    (rep_rd_en),
      .rep_rd_slot_i  (rep_rd_slot),
      .rep_rd_addr_i  (rep_rd_addr),
      .rep_rd_data_o  (rep_rd_data),
      .wf_req_o       (wf_req),
      .wf_slot_o      (wf_slot),
      .wf_pb_o        (wf_pb),
      .wf_sb_o        (wf_sb),
      .wf_start_i     (wf_start),
      .adv_i          (adv),
      .inv_valid_i    (inv_out_valid),
      .inv_sof_i      (inv_out_sof),
      .inv_eof_i      (inv_out_eof),
      .inv_data_i     (inv_out_data),
      .inv_frame_i    (inv_out_frame)
  );

  fbk_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .paddr_i        (paddr_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .nxt_valid_o    (nxt_valid),
      .nxt_rs_o       (nxt_rs),
      .nxt_wc_o       (nxt_wc),
      .nxt_slot_o     (nxt_slot),
      .pri_start_i    (pri_start),
      .pri_accept_i   (pri_accept),
      .ing_evt_i      (ing_evt),
      .rec_done_i     (rec_done),
      .rec_done_slot_i(rec_done_slot),
      .sat_evt_i      (sat_evt),
      .noise_pub_i    (noise_pub),
      .noise_chan_i   (noise_chan),
      .noise_sum_i    (noise_sum),
      .noise_cnt_i    (noise_cnt),
      .slot_state_o   (slot_state),
      .shadow_slot_o  (shadow_slot),
      .tbl_hold_o     (tbl_hold),
      .tbl_busy_i     (tbl_busy),
      .tbl_refused_i  (tbl_refused),
      .tbl_wlast_err_i(tbl_wlast_err),
      .loaded_len_i   (loaded_len),
      .gain_len_i     (gain_len),
      .wc_start_o     (wc_start),
      .wc_abort_o     (wc_abort),
      .wc_cfg_o       (wc_cfg),
      .wc_done_i      (wc_done),
      .wc_result_i    (wc_result),
      .slot_info_i    (slot_info),
      .irq_o          (irq_o)
  );

  // Assertions
  `FBK_ASSERT(a_idle_holds_no_spectrum, fwd_idle |-> !spec_valid, clk_i, rst_n)
  `FBK_ASSERT(a_wave_start_on_request, wf_start |-> wf_req, clk_i, rst_n)

endmodule
