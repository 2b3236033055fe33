// Spectral multiplier. A channel spectrum is taken as soon as the planner is
// free, and its scaling plan is worked out while the previous frame streams.
// At every frame boundary the arbiter starts the next channel frame or the
// waveform frame, and the streamer reads one bit-reversed index per adv cycle
// into a fixed pipeline: stored spectrum rounding, complex product, gain and
// mantissa rounding. The waveform frame uses the same pipeline with Y = 2^6.
`include "fbk_assert.svh"

module fbk_specmul
  import fbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic adv_i,

    // Spectrum hand-over
    input  logic                        spec_valid_i,
    input  desc_t                       spec_desc_i,
    input  stats_t                      spec_stats_i,
    output logic                        spec_take_o,
    output logic                        spec_done_o,
    output logic                        spec_rd_en_o,
    output logic     [FWD_MAX_LOG2-1:0] spec_rd_addr_o,
    input  cpx_fwd_t                    spec_rd_data_i,

    // Replica read and slot values
    output logic                          rep_rd_en_o,
    output logic                          rep_rd_slot_o,
    output logic       [INV_MAX_LOG2-1:0] rep_rd_addr_o,
    input  cpx_inv_t                      rep_rd_data_i,
    input  slot_info_t                    slot_info_i  [2],

    // Waveform frame
    input  logic              wf_req_i,
    input  logic              wf_slot_i,
    input  logic [PEAK_W-1:0] wf_pb_i,
    input  logic [  L1_W-1:0] wf_sb_i,
    output logic              wf_start_o,

    // Inverse input
    output logic       inv_valid_o,
    output logic       inv_sof_o,
    output cpx_inv_t   inv_data_o,
    output inv_frame_t inv_frame_o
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

  // Stall leaves, one register level behind the root in egress. Each copy
  // drives one group of pipeline enables, and keep stops synthesis from
  // merging the copies back into one flop that drives them all.
  localparam int unsigned ADV_CTRL = 0;
  localparam int unsigned ADV_READ = 1;
  localparam int unsigned ADV_CMUL = 2;
  localparam int unsigned ADV_GAIN_RE = 3;
  localparam int unsigned ADV_GAIN_IM = 4;
  localparam int unsigned ADV_OUT = 5;
  localparam int unsigned ADV_PLAN = 6;
  localparam int unsigned ADV_LEAVES = 7;

  logic [ADV_LEAVES-1:0] adv_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) adv_q <= '0;
    else adv_q <= {ADV_LEAVES{adv_i}};
  end

  localparam int unsigned SH_W = 7;
  localparam int unsigned AMT_W = 7;
  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned GM_STAGES = 4;
  localparam int unsigned CMUL_LAT = MUL_STAGES + 2;
  localparam int unsigned PEND_W = 2;

  // Word widths along the pipeline
  localparam int unsigned REP_W = INV_W;
  localparam int unsigned V_W = MANT_W + 2;
  localparam int unsigned AST_W = MANT_W;
  localparam int unsigned CP_W = FWD_W + AST_W + 1;
  localparam int unsigned GMOP_W = GM_W + 1;
  localparam int unsigned PROD_W = CP_W + GMOP_W;

  // Pipeline stages, counted in adv cycles after the read
  localparam int unsigned ST_RAM = 3;
  localparam int unsigned ST_A1 = ST_RAM + 1;
  localparam int unsigned ST_A2 = ST_A1 + 1;
  localparam int unsigned ST_CP = ST_A2 + CMUL_LAT;
  localparam int unsigned ST_GM = ST_CP + GM_STAGES;
  localparam int unsigned ST_P1 = ST_GM + 1;
  localparam int unsigned ST_P2 = ST_P1 + 1;
  localparam int unsigned LAT = ST_P2;

  localparam logic signed [FWD_W-1:0] WF_SCALE = FWD_W'(1 << WF_SHIFT);
  localparam int unsigned WAIT_W = PRI_CYC_W + 1;

  // Channel planner
  logic                           ch_busy;
  logic                           ch_done;
  logic        [        SH_W-1:0] ch_sh;
  logic        [      LOG2_W-1:0] ch_k;
  logic        [INV_MAX_LOG2-1:0] ch_shift;
  logic                           ch_idle;
  // Only the gain and spectrum fields of the slot are read here
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t                     take_info;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                          ch_desc_q;
  logic        [        GM_W-1:0] ch_gm_q;
  exp_t                           ch_eg_q;
  exp_t                           ch_ea_q;
  logic signed [             6:0] ch_sa_q;
  logic        [   PRI_CYC_W-1:0] pri_cyc_q;

  // Waveform planner
  logic                           wf_busy;
  logic                           wf_done;
  logic        [        SH_W-1:0] wf_sh;
  logic        [      LOG2_W-1:0] wf_k;
  logic        [INV_MAX_LOG2-1:0] wf_shift;
  logic                           wf_plan_start;
  logic                           wf_plan_clear;
  logic                           wf_taken_q;
  logic                           wf_slot_q;
  wavecfg_t                       wf_cfg_q;
  wavecfg_t                       wf_req_cfg;
  logic        [      WAIT_W-1:0] wf_wait_q;
  logic                           urgent_q;
  logic                           last_lip_q;

  // Arbiter
  logic                           boundary;
  logic                           ch_pending;
  logic                           wave_window;
  logic                           pick_wave;
  logic                           pick_ch;
  logic                           start_frame;

  // Streamer
  logic                           active_q;
  logic                           wave_q;
  logic                           slot_q;
  logic                           id_q;
  logic        [      LOG2_W-1:0] nlog_q;
  logic        [INV_MAX_LOG2-1:0] last_w_q;
  logic        [INV_MAX_LOG2-1:0] w_q;
  logic        [INV_MAX_LOG2-1:0] j_q;
  logic        [FWD_MAX_LOG2-1:0] spec_mask_q;
  logic        [       IDX_W-1:0] lu_q;
  logic                           issue;
  logic                           last_word;

  // Per-frame parameters, two banks because frames overlap in the pipeline
  logic                           prm_wave_q    [    2];
  logic                           prm_sa_left_q [    2];
  logic        [       AMT_W-1:0] prm_sa_amt_q  [    2];
  logic        [        GM_W-1:0] prm_gm_q      [    2];
  logic                           prm_sh_left_q [    2];
  logic        [       AMT_W-1:0] prm_sh_amt_q  [    2];
  inv_frame_t                     hdr_q         [    2];

  // Word tags along the pipeline
  logic                           vld_q         [1:LAT];
  logic                           sof_q         [1:LAT];
  logic                           tag_q         [1:LAT];
  logic        [        ST_RAM:1] zero_q;

  // Channel planning
  assign ch_idle     = !ch_busy && !ch_done;
  assign spec_take_o = adv_q[ADV_CTRL] && spec_valid_i && ch_idle;
  assign take_info   = slot_info_i[spec_desc_i.slot];

  fbk_scale_plan #(
      .SH_W(SH_W)
  ) u_plan_ch (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .en_i     (adv_q[ADV_PLAN]),
      .start_i  (spec_take_o),
      .clear_i  (start_frame && pick_ch),
      .peak_i   (spec_stats_i.peak),
      .sum_i    (spec_stats_i.l1),
      .gm_i     (take_info.g_mant),
      .sh_zero_i(1'b0),
      .n_log2_i (spec_desc_i.wc.nfft_log2 + LOG2_W'(spec_desc_i.wc.u_log2)),
      .busy_o   (ch_busy),
      .done_o   (ch_done),
      .sh_o     (ch_sh),
      .k_o      (ch_k),
      .shift_o  (ch_shift)
  );

  always_ff @(posedge clk_i) begin
    if (spec_take_o) begin
      ch_desc_q <= spec_desc_i;
      ch_gm_q   <= take_info.g_mant;
      ch_eg_q   <= take_info.g_exp;
      ch_ea_q   <= take_info.spec_exp;
      ch_sa_q   <= take_info.spec_shift;
    end
  end

  // Waveform planning. A dropped request clears the plan in any cycle, so a
  // later request never finds a stale one.
  assign wf_req_cfg    = slot_info_i[wf_slot_i].cfg;
  assign wf_plan_start = adv_q[ADV_CTRL] && wf_req_i && !wf_taken_q && !wf_busy && !wf_done;
  assign wf_plan_clear = !wf_req_i || (start_frame && pick_wave);

  fbk_scale_plan #(
      .SH_W(SH_W)
  ) u_plan_wf (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .en_i     (adv_q[ADV_PLAN]),
      .start_i  (wf_plan_start),
      .clear_i  (wf_plan_clear),
      .peak_i   (wf_pb_i),
      .sum_i    (L1_W'(wf_sb_i)),
      .gm_i     (GM_W'(1)),
      .sh_zero_i(1'b1),
      .n_log2_i (wf_req_cfg.nfft_log2 + LOG2_W'(wf_req_cfg.u_log2)),
      .busy_o   (wf_busy),
      .done_o   (wf_done),
      .sh_o     (wf_sh),
      .k_o      (wf_k),
      .shift_o  (wf_shift)
  );

  always_ff @(posedge clk_i) begin
    if (wf_plan_start) begin
      wf_slot_q <= wf_slot_i;
      wf_cfg_q  <= wf_req_cfg;
    end
  end

  // Waiting time of the waveform frame, in adv cycles
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wf_taken_q <= 1'b0;
      wf_wait_q  <= '0;
      urgent_q   <= 1'b0;
      pri_cyc_q  <= '0;
      last_lip_q <= 1'b0;
    end else begin
      if (!wf_req_i) begin
        wf_taken_q <= 1'b0;
        wf_wait_q  <= '0;
        urgent_q   <= 1'b0;
      end else if (adv_q[ADV_CTRL]) begin
        if (start_frame && pick_wave) wf_taken_q <= 1'b1;
        if (!wf_taken_q && wf_wait_q != '1) wf_wait_q <= wf_wait_q + 1'b1;
        urgent_q <= wf_wait_q >= {pri_cyc_q, 1'b0};
      end
      if (spec_take_o) pri_cyc_q <= spec_desc_i.rs.pri_cycles;
      if (adv_q[ADV_CTRL] && start_frame && pick_ch) last_lip_q <= ch_desc_q.last_in_pri;
    end
  end

  // Frame arbitration at the boundary
  assign boundary = !active_q || last_word;
  assign ch_pending = spec_valid_i || !ch_idle;
  // The waveform frame may only follow a PRI's last channel frame back to back,
  // where the latency side of the budget accounts for it. A frame in the idle
  // gap could start just before the next PRI's first frame and delay it whole.
  assign wave_window = last_word && !wave_q && last_lip_q;
  assign pick_wave  = wf_done && wf_req_i && (urgent_q || (!ch_pending && wave_window));
  assign pick_ch = ch_done && !pick_wave;
  assign start_frame = adv_q[ADV_CTRL] && boundary && (pick_wave || pick_ch);
  assign wf_start_o = start_frame && pick_wave;

  // Frame header and parameters of the next frame
  logic signed [11:0] ch_exp;
  inv_frame_t         ch_hdr;
  inv_frame_t         wf_hdr;

  always_comb begin
    ch_exp = 12'(ch_ea_q) + 12'(ch_eg_q) + 12'(ch_sh) + 12'(ch_k) - 12'sd12
             - 12'(ch_desc_q.wc.u_log2) - 12'(ch_desc_q.in_shift);
    ch_hdr = '0;
    ch_hdr.wave = 1'b0;
    ch_hdr.desc = ch_desc_q;
    ch_hdr.exp = EXP_W'(ch_exp);
    ch_hdr.n_log2 = ch_desc_q.wc.nfft_log2 + LOG2_W'(ch_desc_q.wc.u_log2);
    ch_hdr.shift = ch_shift;
    wf_hdr = '0;
    wf_hdr.wave = 1'b1;
    wf_hdr.desc.slot = wf_slot_q;
    wf_hdr.desc.wc = wf_cfg_q;
    wf_hdr.exp = EXP_W'(wf_k);
    wf_hdr.n_log2 = wf_cfg_q.nfft_log2 + LOG2_W'(wf_cfg_q.u_log2);
    wf_hdr.shift = wf_shift;
  end

  always_ff @(posedge clk_i) begin
    if (start_frame) begin
      if (pick_wave) begin
        prm_wave_q[!id_q]    <= 1'b1;
        prm_sa_left_q[!id_q] <= 1'b1;
        prm_sa_amt_q[!id_q]  <= AMT_W'(1);
        prm_gm_q[!id_q]      <= GM_W'(1);
        prm_sh_left_q[!id_q] <= 1'b1;
        prm_sh_amt_q[!id_q]  <= '0;
      end else begin
        // Stored spectrum shift: left by 1 - sa or right by sa - 1, then
        // the common round step
        prm_wave_q[!id_q]    <= 1'b0;
        prm_sa_left_q[!id_q] <= (ch_sa_q <= 0);
        prm_sa_amt_q[!id_q]  <= (ch_sa_q <= 0) ? AMT_W'(7'sd1 - ch_sa_q) : AMT_W'(ch_sa_q - 7'sd1);
        prm_gm_q[!id_q]      <= ch_gm_q;
        prm_sh_left_q[!id_q] <= (ch_sh == '0);
        prm_sh_amt_q[!id_q]  <= AMT_W'(ch_sh - 1'b1);
      end
    end
  end

  // The inverse reads its size from the header, so the header is reset
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q[0] <= '0;
      hdr_q[1] <= '0;
    end else if (start_frame) begin
      hdr_q[!id_q] <= pick_wave ? wf_hdr : ch_hdr;
    end
  end

  // Streamer
  assign last_word = active_q && (w_q == last_w_q);
  assign issue     = adv_q[ADV_CTRL] && active_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      wave_q      <= 1'b0;
      slot_q      <= 1'b0;
      id_q        <= 1'b0;
      nlog_q      <= '0;
      last_w_q    <= '0;
      w_q         <= '0;
      j_q         <= '0;
      spec_mask_q <= '0;
      lu_q        <= '0;
    end else if (adv_q[ADV_CTRL]) begin
      if (start_frame) begin
        active_q <= 1'b1;
        id_q     <= !id_q;
        w_q      <= '0;
        j_q      <= '0;
        if (pick_wave) begin
          wave_q      <= 1'b1;
          slot_q      <= wf_slot_q;
          nlog_q      <= wf_hdr.n_log2;
          last_w_q    <= INV_MAX_LOG2'((1 << wf_hdr.n_log2) - 1);
          spec_mask_q <= '0;
          lu_q        <= wf_cfg_q.l_u;
        end else begin
          wave_q      <= 1'b0;
          slot_q      <= ch_desc_q.slot;
          nlog_q      <= ch_hdr.n_log2;
          last_w_q    <= INV_MAX_LOG2'((1 << ch_hdr.n_log2) - 1);
          spec_mask_q <= FWD_MAX_LOG2'((1 << ch_desc_q.wc.nfft_log2) - 1);
          lu_q        <= '0;
        end
      end else if (last_word) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        w_q <= w_q + 1'b1;
        j_q <= INV_MAX_LOG2'(bitrev(IDX_W'(w_q + 1'b1), nlog_q));
      end
    end
  end

  assign spec_rd_en_o   = issue && !wave_q;
  assign spec_rd_addr_o = FWD_MAX_LOG2'(j_q) & spec_mask_q;
  assign rep_rd_en_o    = issue;
  assign rep_rd_slot_o  = slot_q;
  assign rep_rd_addr_o  = j_q;
  assign spec_done_o    = issue && !wave_q && last_word;

  // Word tags
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAT; s++) begin
        vld_q[s] <= 1'b0;
        sof_q[s] <= 1'b0;
        tag_q[s] <= 1'b0;
      end
      for (int s = 1; s <= ST_RAM; s++) zero_q[s] <= 1'b0;
    end else if (adv_q[ADV_CTRL]) begin
      vld_q[1]  <= active_q;
      sof_q[1]  <= active_q && (w_q == '0);
      tag_q[1]  <= id_q;
      zero_q[1] <= wave_q && (IDX_W'(j_q) >= lu_q);
      for (int s = 2; s <= LAT; s++) begin
        vld_q[s] <= vld_q[s-1];
        sof_q[s] <= sof_q[s-1];
        tag_q[s] <= tag_q[s-1];
      end
      for (int s = 2; s <= ST_RAM; s++) zero_q[s] <= zero_q[s-1];
    end
  end

  // Read catch. The replica returns three cycles after the issue and the
  // spectrum two, whatever adv does in between, so both are caught in a
  // buffer and taken out at ST_RAM, the third adv cycle after the issue. At
  // most ST_RAM words can have returned and not yet been taken. The spectrum
  // word waits one cycle first, so that both halves of an entry arrive
  // together. The buffer is bypassed when it is empty, which is the case
  // while adv stays high.
  localparam int unsigned CATCH_DEPTH = ST_RAM;
  localparam int unsigned CATCH_PTR_W = $clog2(CATCH_DEPTH);
  localparam int unsigned CATCH_CNT_W = $clog2(CATCH_DEPTH + 1);

  typedef struct packed {
    cpx_inv_t rep;
    cpx_fwd_t spec;
  } catch_t;

  logic     [     ST_RAM-1:0] rd_wait_q;
  cpx_fwd_t                   spec_late_q;
  catch_t                     catch_q       [CATCH_DEPTH];
  logic     [CATCH_PTR_W-1:0] catch_wr_q;
  logic     [CATCH_PTR_W-1:0] catch_rd_q;
  logic     [CATCH_CNT_W-1:0] catch_count_q;
  logic                       catch_push;
  logic                       catch_pop;
  catch_t                     catch_in;
  catch_t                     catch_head;

  function automatic logic [CATCH_PTR_W-1:0] catch_next(input logic [CATCH_PTR_W-1:0] ptr);
    return (32'(ptr) == CATCH_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign catch_push = rd_wait_q[ST_RAM-1];
  assign catch_pop  = adv_q[ADV_READ] && vld_q[ST_RAM];
  assign catch_in   = '{rep: rep_rd_data_i, spec: spec_late_q};
  // The read pointer never reaches 3, so the head mux decodes it to the
  // three entries rather than index past the array
  always_comb begin
    catch_head = catch_q[0];
    for (int unsigned e = 1; e < CATCH_DEPTH; e++) begin
      if (32'(catch_rd_q) == e) catch_head = catch_q[e];
    end
    if (catch_count_q == '0) catch_head = catch_in;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q     <= '0;
      catch_wr_q    <= '0;
      catch_rd_q    <= '0;
      catch_count_q <= '0;
    end else begin
      rd_wait_q     <= {rd_wait_q[ST_RAM-2:0], issue};
      catch_count_q <= catch_count_q + CATCH_CNT_W'(catch_push) - CATCH_CNT_W'(catch_pop);
      if (catch_push) catch_wr_q <= catch_next(catch_wr_q);
      if (catch_pop) catch_rd_q <= catch_next(catch_rd_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_wait_q[ST_RAM-2]) spec_late_q <= spec_rd_data_i;
    if (catch_push) catch_q[catch_wr_q] <= catch_in;
  end

  `FBK_ASSERT(a_catch_room, 32'(catch_count_q) + 32'(catch_push) <= CATCH_DEPTH + 32'(catch_pop),
              clk_i, rst_n)
  `FBK_ASSERT(a_catch_data, catch_pop |-> catch_count_q != '0 || catch_push, clk_i, rst_n)
  `FBK_ASSERT(a_catch_order,
              catch_count_q != '0 |-> catch_rd_q != catch_wr_q || 32'(catch_count_q) == CATCH_DEPTH,
              clk_i, rst_n)
  `FBK_ASSERT(a_catch_ptr_range, 32'(catch_rd_q) < CATCH_DEPTH && 32'(catch_wr_q) < CATCH_DEPTH,
              clk_i, rst_n)
  `FBK_ASSERT(a_catch_empty_bypass, catch_count_q == '0 |-> catch_rd_q == catch_wr_q, clk_i, rst_n)

  // Stage A1: stored spectrum shift, and the frame input Y
  logic                    a1_wave;
  logic                    a1_left;
  logic        [AMT_W-1:0] a1_amt;
  logic signed [REP_W-1:0] rep_re;
  logic signed [REP_W-1:0] rep_im;
  logic signed [  V_W-1:0] a1_re_q;
  logic signed [  V_W-1:0] a1_im_q;
  logic signed [FWD_W-1:0] y1_re_q;
  logic signed [FWD_W-1:0] y1_im_q;

  assign a1_wave = prm_wave_q[tag_q[ST_RAM]];
  assign a1_left = prm_sa_left_q[tag_q[ST_RAM]];
  assign a1_amt  = prm_sa_amt_q[tag_q[ST_RAM]];
  assign rep_re  = catch_head.rep.re;
  assign rep_im  = catch_head.rep.im;

  always_ff @(posedge clk_i) begin
    if (adv_q[ADV_READ]) begin
      a1_re_q <= a1_left ? V_W'(rep_re <<< a1_amt) : V_W'(rep_re >>> a1_amt);
      a1_im_q <= a1_left ? V_W'(rep_im <<< a1_amt) : V_W'(rep_im >>> a1_amt);
      if (a1_wave) begin
        y1_re_q <= zero_q[ST_RAM] ? '0 : WF_SCALE;
        y1_im_q <= '0;
      end else begin
        y1_re_q <= catch_head.spec.re;
        y1_im_q <= catch_head.spec.im;
      end
    end
  end

  // Stage A2: round to the stored spectrum. The waveform frame takes the
  // conjugate here, -x being (~2x + 2) >>> 1.
  logic                    a2_conj;
  logic signed [    V_W:0] a2_re_sum;
  logic signed [    V_W:0] a2_im_sum;
  logic signed [AST_W-1:0] a2_re_q;
  logic signed [AST_W-1:0] a2_im_q;
  logic signed [FWD_W-1:0] y2_re_q;
  logic signed [FWD_W-1:0] y2_im_q;

  assign a2_conj = prm_wave_q[tag_q[ST_A1]];
  assign a2_re_sum = (V_W + 1)'(a1_re_q) + (V_W + 1)'(1);
  assign a2_im_sum = a2_conj ? (V_W + 1)'(~a1_im_q) + (V_W + 1)'(2)
                             : (V_W + 1)'(a1_im_q) + (V_W + 1)'(1);

  always_ff @(posedge clk_i) begin
    if (adv_q[ADV_READ]) begin
      a2_re_q <= AST_W'(a2_re_sum >>> 1);
      a2_im_q <= AST_W'(a2_im_sum >>> 1);
      y2_re_q <= y1_re_q;
      y2_im_q <= y1_im_q;
    end
  end

  // Complex product
  logic signed [CP_W-1:0] cp_re;
  logic signed [CP_W-1:0] cp_im;

  fbk_cmul #(
      .X_W       (FWD_W),
      .Y_W       (AST_W),
      .MUL_STAGES(MUL_STAGES)
  ) u_cmul (
      .clk_i (clk_i),
      .en_i  (adv_q[ADV_CMUL]),
      .x_re_i(y2_re_q),
      .x_im_i(y2_im_q),
      .y_re_i(a2_re_q),
      .y_im_i(a2_im_q),
      .p_re_o(cp_re),
      .p_im_o(cp_im)
  );

  // Gain
  logic signed [GMOP_W-1:0] gm_op;
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;

  assign gm_op = {1'b0, prm_gm_q[tag_q[ST_CP]]};

  fbk_mul #(
      .A_W   (CP_W),
      .B_W   (GMOP_W),
      .STAGES(GM_STAGES)
  ) u_mul_gm_re (
      .clk_i(clk_i),
      .en_i (adv_q[ADV_GAIN_RE]),
      .a_i  (cp_re),
      .b_i  (gm_op),
      .p_o  (prod_re)
  );

  fbk_mul #(
      .A_W   (CP_W),
      .B_W   (GMOP_W),
      .STAGES(GM_STAGES)
  ) u_mul_gm_im (
      .clk_i(clk_i),
      .en_i (adv_q[ADV_GAIN_IM]),
      .a_i  (cp_im),
      .b_i  (gm_op),
      .p_o  (prod_im)
  );

  // Stage P1: shift by sh - 1, or left by one for sh = 0, so that P2 is
  // the same round step for every sh
  logic                    p1_left;
  logic        [AMT_W-1:0] p1_amt;
  logic signed [  V_W-1:0] p1_re_q;
  logic signed [  V_W-1:0] p1_im_q;

  assign p1_left = prm_sh_left_q[tag_q[ST_GM]];
  assign p1_amt  = prm_sh_amt_q[tag_q[ST_GM]];

  always_ff @(posedge clk_i) begin
    if (adv_q[ADV_OUT]) begin
      p1_re_q <= p1_left ? V_W'(prod_re <<< 1) : V_W'(prod_re >>> p1_amt);
      p1_im_q <= p1_left ? V_W'(prod_im <<< 1) : V_W'(prod_im >>> p1_amt);
    end
  end

  // Stage P2: mantissa
  logic signed [V_W:0] pm_re_sum;
  logic signed [V_W:0] pm_im_sum;
  logic signed [V_W:0] pm_re;
  logic signed [V_W:0] pm_im;

  assign pm_re_sum = (V_W + 1)'(p1_re_q) + (V_W + 1)'(1);
  assign pm_im_sum = (V_W + 1)'(p1_im_q) + (V_W + 1)'(1);
  assign pm_re     = pm_re_sum >>> 1;
  assign pm_im     = pm_im_sum >>> 1;

  always_ff @(posedge clk_i) begin
    if (adv_q[ADV_OUT]) begin
      inv_data_o.re <= INV_W'(pm_re);
      inv_data_o.im <= INV_W'(pm_im);
    end
  end

  // Output header. The bank that a frame start writes is never the one of a
  // word in the pipeline, because every frame is longer than the pipeline, so
  // the header can be taken a stage early.
  inv_frame_t out_hdr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) out_hdr_q <= '0;
    else if (adv_q[ADV_OUT]) out_hdr_q <= hdr_q[tag_q[LAT-1]];
  end

  assign inv_valid_o = vld_q[LAT];
  assign inv_sof_o   = sof_q[LAT];
  assign inv_frame_o = out_hdr_q;

  // Assertions
`ifdef FBK_ASSERTIONS_ON
  logic [    PEND_W-1:0] taken_q;
  logic [INV_MAX_LOG2:0] left_q;
  localparam logic signed [V_W:0] PM_MAX = (V_W + 1)'(1 << MANT_PEAK_LOG2);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      left_q  <= '0;
    end else begin
      taken_q <= taken_q + PEND_W'(spec_take_o) - PEND_W'(spec_done_o);
      if (adv_q[ADV_CTRL] && inv_sof_o)
        left_q <= (INV_MAX_LOG2 + 1)'((1 << inv_frame_o.n_log2) - 1);
      else if (adv_q[ADV_CTRL] && inv_valid_o && left_q != '0) left_q <= left_q - 1'b1;
    end
  end

  `FBK_ASSERT(a_done_after_take, spec_done_o |-> taken_q != '0 || spec_take_o, clk_i, rst_n)
  `FBK_ASSERT(a_two_taken_at_most, taken_q <= 2, clk_i, rst_n)
  `FBK_ASSERT(a_frame_contiguous, adv_q[ADV_CTRL] && left_q != '0 |-> inv_valid_o && !inv_sof_o,
              clk_i, rst_n)
  `FBK_ASSERT(a_frame_starts, adv_q[ADV_CTRL] && inv_valid_o && left_q == '0 |-> inv_sof_o, clk_i,
              rst_n)
  `FBK_ASSERT(
      a_mant_range,
      adv_q[ADV_OUT] && vld_q[ST_P1] |-> pm_re <= PM_MAX && pm_re >= -PM_MAX && pm_im <= PM_MAX && pm_im >= -PM_MAX,
      clk_i, rst_n)
`endif
  `FBK_ASSERT(a_adv_leaves_agree, adv_q == {ADV_LEAVES{adv_q[0]}}, clk_i, rst_n)
  `FBK_ASSERT(a_adv_leaf_lag, adv_q[0] == $past(adv_i), clk_i, rst_n)
  `FBK_ASSERT(a_sof_valid, sof_q[LAT] |-> vld_q[LAT], clk_i, rst_n)
  `FBK_ASSERT(a_out_hdr, inv_frame_o == hdr_q[tag_q[LAT]], clk_i, rst_n)
  `FBK_ASSERT(a_take_when_valid, spec_take_o |-> spec_valid_i, clk_i, rst_n)
  `FBK_ASSERT(a_take_on_adv, spec_take_o |-> adv_q[ADV_CTRL], clk_i, rst_n)
  `FBK_ASSERT(a_reads_on_adv, spec_rd_en_o || rep_rd_en_o |-> adv_q[ADV_CTRL], clk_i, rst_n)
  `FBK_ASSERT(a_wf_start_req, wf_start_o |-> wf_req_i && wf_done, clk_i, rst_n)
  `FBK_ASSERT(a_one_pick, !(pick_wave && pick_ch), clk_i, rst_n)
  `FBK_ASSERT(a_wf_plan_sh, wf_done |-> wf_sh == '0, clk_i, rst_n)
  `FBK_ASSERT(a_exp_range, ch_done |-> ch_exp >= -12'sd256 && ch_exp <= 12'sd255, clk_i, rst_n)
  `FBK_ASSERT(a_spec_done_last, spec_done_o |-> active_q && !wave_q, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_valid, inv_valid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_take, spec_take_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_wf_start, wf_start_o, clk_i, rst_n)

endmodule
