// Waveform unit: the table port, the two replica slots and the waveform
// computation. A commit runs the pre-pass for E_u and the frame bounds, the
// reciprocal square root, the waveform frame through the inverse transform
// (its output is written back over the replica) and the post-pass that builds
// the folded tables. The slot values are then published for the other units.
module fbk_wave
  import fbk_pkg::*;
(
    input  logic                           clk_i,
    // AWREADY is gated by the synchronized reset, so it is low in reset and
    // can be high in the first cycle after it
    input  logic                           rst_ni,
    // Table port
    input  logic        [             3:0] s_axi_awid_i,
    input  logic        [            31:0] s_axi_awaddr_i,
    input  logic        [             7:0] s_axi_awlen_i,
    input  logic        [             2:0] s_axi_awsize_i,
    input  logic        [             1:0] s_axi_awburst_i,
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic        [            63:0] s_axi_wdata_i,
    input  logic        [             7:0] s_axi_wstrb_i,
    input  logic                           s_axi_wlast_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    output logic        [             3:0] s_axi_bid_o,
    output logic        [             1:0] s_axi_bresp_o,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    // Scheduler
    input  slot_state_e                    slot_state_i   [2],
    input  logic                           shadow_slot_i,
    input  logic                           tbl_hold_i,
    output logic                           tbl_busy_o,
    output logic                           tbl_refused_o,
    output logic                           tbl_wlast_err_o,
    output logic        [       IDX_W-1:0] loaded_len_o   [2],
    output logic        [       IDX_W-1:0] gain_len_o     [2],
    input  logic                           wc_start_i,
    input  logic                           wc_abort_i,
    input  wavecfg_t                       wc_cfg_i,
    output logic                           wc_done_o,
    output cause_e                         wc_result_o,
    output slot_info_t                     slot_info_o    [2],
    // Folded table read
    input  logic                           fold_rd_en_i,
    input  logic                           fold_rd_slot_i,
    input  logic        [FWD_MAX_LOG2-1:0] fold_rd_addr_i,
    output fold_t                          fold_rd_data_o,
    // Gain table read
    input  logic                           gain_rd_en_i,
    input  logic                           gain_rd_slot_i,
    input  logic        [ GAIN_ADDR_W-1:0] gain_rd_addr_i,
    output logic        [      GAIN_W-1:0] gain_rd_data_o,
    // Replica read and waveform frame
    input  logic                           rep_rd_en_i,
    input  logic                           rep_rd_slot_i,
    input  logic        [INV_MAX_LOG2-1:0] rep_rd_addr_i,
    output cpx_inv_t                       rep_rd_data_o,
    output logic                           wf_req_o,
    output logic                           wf_slot_o,
    output logic        [      PEAK_W-1:0] wf_pb_o,
    output logic        [        L1_W-1:0] wf_sb_o,
    input  logic                           wf_start_i,
    // Inverse transform output
    input  logic                           adv_i,
    input  logic                           inv_valid_i,
    input  logic                           inv_sof_i,
    input  logic                           inv_eof_i,
    input  cpx_inv_t                       inv_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the wave flag and the exponent of the frame header are needed here
    input  inv_frame_t                     inv_frame_i
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Stall leaf, one register level behind the root in egress
  logic adv_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) adv_q <= 1'b0;
    else adv_q <= adv_i;
  end

  `include "fbk_assert.svh"

  localparam int unsigned PK_W = INV_W;
  localparam int unsigned PK_LEN_W = $clog2(PK_W + 1);
  localparam int unsigned SHIFT_W = 7;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRE,
    ST_ROOT,
    ST_REQ,
    ST_FRAME,
    ST_SCALE,
    ST_POST
  } state_e;

  function automatic logic [PK_W-1:0] magnitude(input inv_word_t value);
    logic signed [PK_W:0] wide;
    wide = (PK_W + 1)'(value);
    return PK_W'(wide[PK_W] ? -wide : wide);
  endfunction

  function automatic logic [PK_LEN_W-1:0] bit_length(input logic [PK_W-1:0] value);
    logic [PK_LEN_W-1:0] len;
    len = '0;
    for (int unsigned b = 0; b < PK_W; b++) begin
      if (value[b]) len = PK_LEN_W'(b + 1);
    end
    return len;
  endfunction

  // Table port
  logic tbl_wr_en;
  logic tbl_wr_slot;
  logic tbl_wr_gain;
  logic [INV_MAX_LOG2-1:0] tbl_wr_addr;
  logic [31:0] tbl_wr_data;

  fbk_tbl_port u_tbl_port (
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
      .slot_state_i   (slot_state_i),
      .shadow_slot_i  (shadow_slot_i),
      .tbl_hold_i     (tbl_hold_i),
      .tbl_busy_o     (tbl_busy_o),
      .tbl_refused_o  (tbl_refused_o),
      .tbl_wlast_err_o(tbl_wlast_err_o),
      .loaded_len_o   (loaded_len_o),
      .gain_len_o     (gain_len_o),
      .wr_en_o        (tbl_wr_en),
      .wr_slot_o      (tbl_wr_slot),
      .wr_gain_o      (tbl_wr_gain),
      .wr_addr_o      (tbl_wr_addr),
      .wr_data_o      (tbl_wr_data)
  );

  // Computation state
  state_e state_q;
  logic slot_q;
  wavecfg_t cfg_q;
  logic [IDX_W-1:0] size_q;
  logic pre_start_q;
  logic root_started_q;
  logic frame_abort_q;
  logic [1:0] scale_q;
  logic post_start_q;
  logic done_q;
  cause_e result_q;
  slot_info_t info_q[2];

  // Pre-pass
  logic pre_done;
  logic pre_abort;
  logic pre_ram_en;
  logic pre_ram_we;
  logic [INV_MAX_LOG2-1:0] pre_ram_addr;
  logic [ENERGY_W-1:0] energy;
  logic [PEAK_W-1:0] frame_peak;
  logic [L1_W-1:0] frame_l1;
  cpx_inv_t pass_rdata;

  assign pre_abort = wc_abort_i && (state_q == ST_PRE);

  fbk_wave_prepass u_prepass (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (pre_start_q),
      .abort_i    (pre_abort),
      .len_i      (cfg_q.l_u),
      .size_i     (size_q),
      .ram_en_o   (pre_ram_en),
      .ram_we_o   (pre_ram_we),
      .ram_addr_o (pre_ram_addr),
      .ram_rdata_i(pass_rdata),
      .done_o     (pre_done),
      .energy_o   (energy),
      .peak_o     (frame_peak),
      .l1_o       (frame_l1)
  );

  // Reciprocal square root
  logic root_start;
  logic root_busy;
  logic root_done;
  logic [GM_W-1:0] g_mant;
  exp_t g_exp;

  // A run left over from an aborted commit finishes first, so it is never
  // mistaken for the result of this one.
  assign root_start = (state_q == ST_ROOT) && !root_started_q && !root_busy && !wc_abort_i;

  fbk_rsqrt u_rsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (root_start),
      .energy_i(energy),
      .u_log2_i(cfg_q.u_log2),
      .busy_o  (root_busy),
      .done_o  (root_done),
      .g_mant_o(g_mant),
      .g_exp_o (g_exp)
  );

  // Write-back of the waveform frame and its peak component
  logic wb_fire;
  logic wb_we;
  logic [IDX_W-1:0] wb_addr;
  logic [IDX_W-1:0] wb_count_q;
  logic mag_valid_q;
  logic [PK_W-1:0] mag_q;
  logic [PK_W-1:0] pk_q;
  exp_t kw_q;
  logic signed [SHIFT_W-1:0] sa_q;
  logic [PK_W-1:0] mag_re;
  logic [PK_W-1:0] mag_im;

  assign wb_fire = (state_q == ST_FRAME) && inv_valid_i && adv_q && inv_frame_i.wave;
  assign wb_we   = wb_fire && !frame_abort_q && !wc_abort_i;
  assign wb_addr = inv_sof_i ? '0 : wb_count_q;
  assign mag_re  = magnitude(inv_data_i.re);
  assign mag_im  = magnitude(inv_data_i.im);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wb_count_q <= '0;
      mag_valid_q <= 1'b0;
      pk_q <= '0;
      kw_q <= '0;
      sa_q <= '0;
    end else begin
      mag_valid_q <= wb_fire;
      if (wf_start_i) pk_q <= '0;
      else if (mag_valid_q && mag_q > pk_q) pk_q <= mag_q;
      if (wb_fire) begin
        wb_count_q <= wb_addr + IDX_W'(1);
        kw_q <= inv_frame_i.exp;
      end
      if (state_q == ST_SCALE && scale_q == 2'd1) begin
        sa_q <= SHIFT_W'(bit_length(pk_q)) - SHIFT_W'(MANT_PEAK_LOG2);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_fire) mag_q <= (mag_re > mag_im) ? mag_re : mag_im;
  end

  // Post-pass
  logic post_abort;
  logic post_done;
  logic post_ram_en;
  logic [INV_MAX_LOG2-1:0] post_ram_addr;
  logic fold_we;
  logic [FWD_MAX_LOG2-1:0] fold_waddr;
  fold_t fold_wdata;

  assign post_abort = wc_abort_i && (state_q == ST_POST);

  fbk_wave_postpass u_postpass (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (post_start_q),
      .abort_i     (post_abort),
      .nfft_log2_i (cfg_q.nfft_log2),
      .u_log2_i    (cfg_q.u_log2),
      .shift_i     (sa_q),
      .ram_en_o    (post_ram_en),
      .ram_addr_o  (post_ram_addr),
      .ram_rdata_i (pass_rdata),
      .fold_we_o   (fold_we),
      .fold_addr_o (fold_waddr),
      .fold_wdata_o(fold_wdata),
      .done_o      (post_done)
  );

  // Sequence
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      slot_q <= 1'b0;
      cfg_q <= '0;
      size_q <= '0;
      pre_start_q <= 1'b0;
      root_started_q <= 1'b0;
      frame_abort_q <= 1'b0;
      scale_q <= '0;
      post_start_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= CAUSE_NONE;
      info_q[0] <= '0;
      info_q[1] <= '0;
    end else begin
      pre_start_q <= 1'b0;
      post_start_q <= 1'b0;
      done_q <= 1'b0;

      unique case (state_q)
        ST_IDLE: begin
          if (wc_start_i) begin
            state_q <= ST_PRE;
            slot_q <= shadow_slot_i;
            cfg_q <= wc_cfg_i;
            size_q <= IDX_W'(1) << (wc_cfg_i.nfft_log2 + LOG2_W'(wc_cfg_i.u_log2));
            pre_start_q <= 1'b1;
            info_q[shadow_slot_i].cfg <= wc_cfg_i;
          end
        end

        ST_PRE: begin
          if (wc_abort_i) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            result_q <= CAUSE_ABORTED;
          end else if (pre_done && energy == '0) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            result_q <= CAUSE_ZERO_ENERGY;
          end else if (pre_done) begin
            state_q <= ST_ROOT;
          end
        end

        ST_ROOT: begin
          if (wc_abort_i) begin
            state_q <= ST_IDLE;
            root_started_q <= 1'b0;
            done_q <= 1'b1;
            result_q <= CAUSE_ABORTED;
          end else if (root_start) begin
            root_started_q <= 1'b1;
          end else if (root_started_q && root_done) begin
            state_q <= ST_REQ;
            root_started_q <= 1'b0;
          end
        end

        ST_REQ: begin
          if (wf_start_i) begin
            state_q <= ST_FRAME;
            frame_abort_q <= wc_abort_i;
          end else if (wc_abort_i) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            result_q <= CAUSE_ABORTED;
          end
        end

        // An aborted frame is drained to its last word without write-back
        ST_FRAME: begin
          if (wc_abort_i) frame_abort_q <= 1'b1;
          if (wb_fire && inv_eof_i) begin
            if (frame_abort_q || wc_abort_i) begin
              state_q  <= ST_IDLE;
              done_q   <= 1'b1;
              result_q <= CAUSE_ABORTED;
            end else begin
              state_q <= ST_SCALE;
              scale_q <= '0;
            end
          end
        end

        ST_SCALE: begin
          scale_q <= scale_q + 2'd1;
          if (wc_abort_i) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            result_q <= CAUSE_ABORTED;
          end else if (scale_q == 2'd2) begin
            state_q <= ST_POST;
            post_start_q <= 1'b1;
          end
        end

        default: begin
          if (wc_abort_i) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            result_q <= CAUSE_ABORTED;
          end else if (post_done) begin
            state_q <= ST_IDLE;
            done_q <= 1'b1;
            result_q <= CAUSE_NONE;
            info_q[slot_q].energy <= energy;
            info_q[slot_q].g_mant <= g_mant;
            info_q[slot_q].g_exp <= g_exp;
            info_q[slot_q].spec_exp <= exp_t'(sa_q) + kw_q - exp_t'(WF_SHIFT);
            info_q[slot_q].spec_shift <= sa_q;
          end
        end
      endcase
    end
  end

  assign wc_done_o = done_q;
  assign wc_result_o = result_q;
  assign slot_info_o = info_q;
  assign wf_req_o = state_q == ST_REQ;
  assign wf_slot_o = slot_q;
  assign wf_pb_o = frame_peak;
  assign wf_sb_o = frame_l1;

  // Slot RAMs
  logic pass_en;
  logic pass_we;
  logic [INV_MAX_LOG2-1:0] pass_addr;
  cpx_inv_t pass_wdata;
  cpx_inv_t rep_rdata[2];
  fold_t fold_rdata[2];
  logic [GAIN_W-1:0] gain_rdata[2];
  logic rep_sel_q;
  logic fold_sel_q;
  logic gain_sel_q;
  logic rep_rd_q;
  logic rep_rd_slot_q;
  logic gain_rd_q;
  logic gain_rd_slot_q;
  logic rep_back_q;
  logic gain_back_q;
  cpx_inv_t rep_out_q;
  logic [GAIN_W-1:0] gain_out_q;

  always_comb begin
    pass_en = pre_ram_en || wb_we || post_ram_en;
    pass_we = pre_ram_we || wb_we;
    pass_addr = post_ram_addr;
    pass_wdata = '0;
    if (pre_ram_en) begin
      pass_addr = pre_ram_addr;
    end else if (wb_we) begin
      pass_addr  = wb_addr[INV_MAX_LOG2-1:0];
      pass_wdata = inv_data_i;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    fbk_wave_slot u_slot (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .state_i       (slot_state_i[s]),
        .tbl_en_i      (tbl_wr_en && (tbl_wr_slot == 1'(s))),
        .tbl_gain_i    (tbl_wr_gain),
        .tbl_addr_i    (tbl_wr_addr),
        .tbl_data_i    (tbl_wr_data),
        .pass_en_i     (pass_en && (slot_q == 1'(s))),
        .pass_we_i     (pass_we),
        .pass_addr_i   (pass_addr),
        .pass_wdata_i  (pass_wdata),
        .fold_we_i     (fold_we && (slot_q == 1'(s))),
        .fold_waddr_i  (fold_waddr),
        .fold_wdata_i  (fold_wdata),
        .rep_rd_en_i   (rep_rd_en_i && (rep_rd_slot_i == 1'(s))),
        .rep_rd_addr_i (rep_rd_addr_i),
        .fold_rd_en_i  (fold_rd_en_i && (fold_rd_slot_i == 1'(s))),
        .fold_rd_addr_i(fold_rd_addr_i),
        .gain_rd_en_i  (gain_rd_en_i && (gain_rd_slot_i == 1'(s))),
        .gain_rd_addr_i(gain_rd_addr_i),
        .rep_rdata_o   (rep_rdata[s]),
        .fold_rdata_o  (fold_rdata[s]),
        .gain_rdata_o  (gain_rdata[s])
    );
  end

  // Read selects follow the enables, a cycle later for the two-cycle RAMs
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rep_sel_q <= 1'b0;
      fold_sel_q <= 1'b0;
      gain_sel_q <= 1'b0;
      rep_rd_q <= 1'b0;
      rep_rd_slot_q <= 1'b0;
      gain_rd_q <= 1'b0;
      gain_rd_slot_q <= 1'b0;
      rep_back_q <= 1'b0;
      gain_back_q <= 1'b0;
    end else begin
      rep_rd_q <= rep_rd_en_i;
      rep_rd_slot_q <= rep_rd_slot_i;
      gain_rd_q <= gain_rd_en_i;
      gain_rd_slot_q <= gain_rd_slot_i;
      rep_back_q <= rep_rd_q;
      gain_back_q <= gain_rd_q;
      if (rep_rd_q) rep_sel_q <= rep_rd_slot_q;
      if (fold_rd_en_i) fold_sel_q <= fold_rd_slot_i;
      if (gain_rd_q) gain_sel_q <= gain_rd_slot_q;
    end
  end

  // Replica and gain read data leave from a register, loaded when a read
  // returns from the slots. The slot mux behind the macros is too slow to
  // drive the other unit directly.
  always_ff @(posedge clk_i) begin
    if (rep_back_q) rep_out_q <= rep_rdata[rep_sel_q];
    if (gain_back_q) gain_out_q <= gain_rdata[gain_sel_q];
  end

  assign rep_rd_data_o  = rep_out_q;
  assign gain_rd_data_o = gain_out_q;

  // Folded table read data leaves from a register too, two cycles after the
  // enable
  logic fold_rd_q;
  fold_t fold_rd_data_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fold_rd_q <= 1'b0;
    end else begin
      fold_rd_q <= fold_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_rd_q) fold_rd_data_q <= fold_rdata[fold_sel_q];
  end

  assign fold_rd_data_o = fold_rd_data_q;
  assign pass_rdata = rep_rdata[slot_q];

  // Assertions
  `FBK_ASSERT(a_start_idle, wc_start_i |-> state_q == ST_IDLE, clk_i, rst_n)
  `FBK_ASSERT(a_one_done, wc_done_o |-> state_q == ST_IDLE && $past(state_q) != ST_IDLE, clk_i, rst_n)
  `FBK_ASSERT(a_req_computing, wf_req_o |-> slot_state_i[wf_slot_o] == SLOT_COMPUTING, clk_i, rst_n)
  `FBK_ASSERT(a_wf_start_on_req, wf_start_i |-> wf_req_o, clk_i, rst_n)
  `FBK_ASSERT(a_req_hold, wf_req_o && !wf_start_i && !wc_abort_i |=> wf_req_o && $stable
                          ({wf_slot_o, wf_pb_o, wf_sb_o}), clk_i, rst_n)
  `FBK_ASSERT(a_wave_word_in_frame,
              inv_valid_i && adv_q && inv_frame_i.wave |-> state_q == ST_FRAME, clk_i, rst_n)
  `FBK_ASSERT(a_wb_in_range, wb_fire |-> wb_addr < size_q, clk_i, rst_n)
  `FBK_ASSERT(a_pass_single, $onehot0({pre_ram_en, wb_we, post_ram_en}), clk_i, rst_n)
  `FBK_ASSERT(a_pass_computing, pass_en |-> slot_state_i[slot_q] == SLOT_COMPUTING, clk_i, rst_n)
  `FBK_ASSERT(a_rep_read_holds, !rep_back_q |=> $stable(rep_rd_data_o), clk_i, rst_n)
  `FBK_ASSERT(a_gain_read_holds, !gain_back_q |=> $stable(gain_rd_data_o), clk_i, rst_n)
  `FBK_ASSERT(a_gain_read_no_write,
              gain_rd_en_i |-> !(tbl_wr_en && tbl_wr_gain && tbl_wr_slot == gain_rd_slot_i), clk_i, rst_n)
  `FBK_ASSERT(a_result_cause,
              wc_done_o |-> wc_result_o inside {CAUSE_NONE, CAUSE_ZERO_ENERGY, CAUSE_ABORTED}, clk_i, rst_n)

  // Published values hold while a slot is in use. The check is written once per slot rather than in a
  // generate loop because Verilator keeps one history register for a $past inside such a loop, shared
  // by its iterations, so every slot would be compared with the first slot's history.
`ifdef FBK_ASSERTIONS_ON
  logic [1:0] info_in_use;
  slot_info_t [1:0] info_now;

  for (genvar s = 0; s < 2; s++) begin : g_info_check
    assign info_in_use[s] = slot_state_i[s] inside {SLOT_READY, SLOT_ACTIVE, SLOT_RETIRED};
    assign info_now[s] = slot_info_o[s];
  end

  `FBK_ASSERT(a_info_stable_0, info_in_use[0] && $past(info_in_use[0]) |-> $stable(info_now[0]), clk_i, rst_n)
  `FBK_ASSERT(a_info_stable_1, info_in_use[1] && $past(info_in_use[1]) |-> $stable(info_now[1]), clk_i, rst_n)
`endif

  `FBK_ASSERT_KNOWN(a_known, {wc_done_o, wf_req_o, s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o}, clk_i, rst_n)
  `FBK_COVER(c_abort_in_frame, state_q == ST_FRAME && wc_abort_i, clk_i, rst_n)
  `FBK_COVER(c_abort_in_post, state_q == ST_POST && wc_abort_i, clk_i, rst_n)
  `FBK_ASSERT(a_pre_done_in_phase, pre_done |-> state_q == ST_PRE, clk_i, rst_n)
  `FBK_ASSERT(a_post_done_in_phase, post_done |-> state_q == ST_POST, clk_i, rst_n)
  `FBK_COVER(c_zero_energy, wc_done_o && wc_result_o == CAUSE_ZERO_ENERGY, clk_i, rst_n)

  // Slot writes of a computation
  `FBK_ASSERT(a_fold_computing, fold_we |-> slot_state_i[slot_q] == SLOT_COMPUTING, clk_i, rst_n)

`ifdef FBK_ASSERTIONS_ON
  // Nothing is written to the slot once its computation is aborted
  logic abort_seen_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
    end else if (wc_start_i) begin
      abort_seen_q <= 1'b0;
    end else if (wc_abort_i && state_q != ST_IDLE) begin
      abort_seen_q <= 1'b1;
    end
  end

  `FBK_ASSERT(a_no_write_after_abort, abort_seen_q |-> !(pass_en && pass_we) && !fold_we, clk_i, rst_n)
`endif

endmodule
