// Formal wrapper of fbk_sched: slot life cycle, records in flight, one pending commit
module fv_sched
  import fbk_pkg::*;
(
    input logic                clk_i,
    input logic [        11:0] paddr_i,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [        31:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    input logic [         2:0] pprot_i,
    input logic                pri_start_i,
    input logic                pri_accept_i,
    input ing_event_t          ing_evt_i,
    input logic                rec_done_i,
    input logic                rec_done_slot_i,
    input logic                sat_evt_i,
    input logic                tbl_busy_i,
    input logic                tbl_refused_i,
    input logic                tbl_wlast_err_i,
    input logic [   IDX_W-1:0] loaded_len0_i,
    input logic [   IDX_W-1:0] loaded_len1_i,
    input logic [   IDX_W-1:0] gain_len0_i,
    input logic [   IDX_W-1:0] gain_len1_i,
    input logic                wc_done_i,
    input logic [         3:0] wc_result_i,
    input slot_info_t          slot_info0_i,
    input slot_info_t          slot_info1_i,
    input logic                noise_pub_i,
    input logic [    CH_W-1:0] noise_chan_i,
    input logic [ NOISE_W-1:0] noise_sum_i,
    input logic [   IDX_W-1:0] noise_cnt_i
);

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic nxt_valid;
  regset_t nxt_rs;
  wavecfg_t nxt_wc;
  logic nxt_slot;
  slot_state_e slot_state[2];
  logic shadow_slot;
  logic tbl_hold;
  logic [IDX_W-1:0] loaded_len[2];
  logic [IDX_W-1:0] gain_len[2];
  logic wc_start;
  logic wc_abort;
  wavecfg_t wc_cfg;
  slot_info_t slot_info[2];
  logic irq;

  assign loaded_len[0] = loaded_len0_i;
  assign loaded_len[1] = loaded_len1_i;
  assign gain_len[0]   = gain_len0_i;
  assign gain_len[1]   = gain_len1_i;
  assign slot_info[0]  = slot_info0_i;
  assign slot_info[1]  = slot_info1_i;

  fbk_sched u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr_i        (paddr_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .nxt_valid_o    (nxt_valid),
      .nxt_rs_o       (nxt_rs),
      .nxt_wc_o       (nxt_wc),
      .nxt_slot_o     (nxt_slot),
      .pri_start_i    (pri_start_i),
      .pri_accept_i   (pri_accept_i),
      .ing_evt_i      (ing_evt_i),
      .rec_done_i     (rec_done_i),
      .rec_done_slot_i(rec_done_slot_i),
      .sat_evt_i      (sat_evt_i),
      .slot_state_o   (slot_state),
      .shadow_slot_o  (shadow_slot),
      .tbl_hold_o     (tbl_hold),
      .tbl_busy_i     (tbl_busy_i),
      .tbl_refused_i  (tbl_refused_i),
      .tbl_wlast_err_i(tbl_wlast_err_i),
      .loaded_len_i   (loaded_len),
      .gain_len_i     (gain_len),
      .wc_start_o     (wc_start),
      .wc_abort_o     (wc_abort),
      .wc_cfg_o       (wc_cfg),
      .wc_done_i      (wc_done_i),
      .wc_result_i    (cause_e'(wc_result_i)),
      .slot_info_i    (slot_info),
      .noise_pub_i    (noise_pub_i),
      .noise_chan_i   (noise_chan_i),
      .noise_sum_i    (noise_sum_i),
      .noise_cnt_i    (noise_cnt_i),
      .irq_o          (irq)
  );

  // Records in flight per slot, counted from the ports
  logic [7:0] flight_q[2];
  logic computing_q;
  logic aborted_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_ni) flight_q[s] <= '0;
      else
        flight_q[s] <= flight_q[s] + ((pri_accept_i && nxt_slot == 1'(s)) ?
            8'($countones(nxt_rs.ch_mask)) : 8'd0) - 8'(rec_done_i && rec_done_slot_i == 1'(s));
    end
    if (!rst_ni || wc_done_i) computing_q <= 1'b0;
    else if (wc_start) computing_q <= 1'b1;
    if (!rst_ni || wc_done_i || wc_start) aborted_q <= 1'b0;
    else if (wc_abort) aborted_q <= 1'b1;
  end

  // Neighbours: a record starts only on a PRI start with a set to run, ends
  // only on a slot that has one in flight, and the waveform unit answers only
  // a started computation, with a refusal only for zero energy or an abort
  // asked for. In-flight records stay far below the counter range.
  always_comb begin
    if (rst_ni) begin
      assume (!pri_accept_i || (pri_start_i && nxt_valid));
      assume (!rec_done_i || flight_q[rec_done_slot_i] != '0);
      assume (flight_q[0] < 8'd64 && flight_q[1] < 8'd64);
      assume (!wc_done_i || (computing_q && !wc_start));
      assume (wc_result_i inside {4'(CAUSE_NONE), 4'(CAUSE_ZERO_ENERGY), 4'(CAUSE_ABORTED)});
      assume (!(wc_done_i && wc_result_i == 4'(CAUSE_ABORTED)) || aborted_q);
    end
  end

  logic [2:0] state_prev_q[2];

  always_ff @(posedge clk_i) begin
    state_prev_q[0] <= slot_state[0];
    state_prev_q[1] <= slot_state[1];
  end

  function automatic logic legal_move(input slot_state_e from, input slot_state_e to);
    case (from)
      SLOT_FREE: return to inside {SLOT_FREE, SLOT_COMPUTING};
      SLOT_COMPUTING: return to inside {SLOT_COMPUTING, SLOT_READY, SLOT_FREE};
      SLOT_READY: return to inside {SLOT_READY, SLOT_ACTIVE, SLOT_FREE};
      SLOT_ACTIVE: return to inside {SLOT_ACTIVE, SLOT_RETIRED};
      SLOT_RETIRED: return to inside {SLOT_RETIRED, SLOT_FREE};
      default: return 1'b0;
    endcase
  endfunction

  logic checked_q = 1'b0;

  always_ff @(posedge clk_i) checked_q <= rst_ni;

  always_comb begin
    if (rst_ni) begin
      a_state_range0 : assert (slot_state[0] <= SLOT_RETIRED);
      a_state_range1 : assert (slot_state[1] <= SLOT_RETIRED);
      a_one_active : assert (!(slot_state[0] == SLOT_ACTIVE && slot_state[1] == SLOT_ACTIVE));
      a_count0 : assert (u_dut.count_q[0] == flight_q[0]);
      a_count1 : assert (u_dut.count_q[1] == flight_q[1]);
      a_one_pending : assert (!u_dut.accept || !u_dut.pend_q);
    end
    if (rst_ni && checked_q) begin
      a_move0 : assert (legal_move(slot_state_e'(state_prev_q[0]), slot_state[0]));
      a_move1 : assert (legal_move(slot_state_e'(state_prev_q[1]), slot_state[1]));
    end
  end

  // Helper invariants for induction, the unit's own state rules
  for (genvar s = 0; s < 2; s++) begin : g_slot_helpers
    always_comb begin
      if (rst_ni) begin
        a_ready_pending : assert (u_dut.state_q[s] != SLOT_READY ||
            (u_dut.pend_q && u_dut.pend_wave_q && u_dut.shadow_q == 1'(s)));
        a_idle_empty : assert (!(u_dut.state_q[s] inside {SLOT_FREE, SLOT_COMPUTING, SLOT_READY}) ||
            u_dut.count_q[s] == '0);
        a_computing_shadow : assert (u_dut.state_q[s] != SLOT_COMPUTING || u_dut.shadow_q == 1'(s));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_active_slot : assert (!u_dut.act_valid_q || u_dut.state_q[u_dut.act_slot_q] == SLOT_ACTIVE);
      a_no_active_slot : assert (u_dut.act_valid_q ||
          (u_dut.state_q[0] != SLOT_ACTIVE && u_dut.state_q[1] != SLOT_ACTIVE));
      a_shadow : assert (u_dut.shadow_q == (u_dut.act_valid_q && !u_dut.act_slot_q));
      a_pending_wave : assert (!(u_dut.pend_q && u_dut.pend_wave_q) ||
          u_dut.state_q[u_dut.shadow_q] inside {SLOT_COMPUTING, SLOT_READY});
      a_live : assert (!u_dut.live_q || (u_dut.pend_q && u_dut.pend_wave_q &&
          u_dut.state_q[u_dut.shadow_q] == SLOT_COMPUTING));
      a_computing_flag : assert (!(computing_q || u_dut.wc_start_q) ||
          u_dut.state_q[u_dut.shadow_q] == SLOT_COMPUTING);
      a_next_swap : assert (u_dut.nxt_swap_q == (u_dut.pend_q && (!u_dut.pend_wave_q ||
          u_dut.state_q[u_dut.shadow_q] == SLOT_READY)));
      a_abort_computing : assert (!(u_dut.wc_abort_q || aborted_q) || computing_q);
      a_pending_live : assert (!(u_dut.pend_q && u_dut.pend_wave_q &&
          u_dut.state_q[u_dut.shadow_q] == SLOT_COMPUTING) || u_dut.live_q);
      a_live_started : assert (!u_dut.live_q || computing_q || u_dut.wc_start_q);
      a_decide_free : assert (!(u_dut.cmd_state_q == 2'd3 && u_dut.final_cause_q == CAUSE_NONE &&
          u_dut.is_wave) || u_dut.state_q[u_dut.shadow_q] == SLOT_FREE);
      a_abort_dead : assert (!(u_dut.wc_abort_q || aborted_q) || !u_dut.live_q);
      a_reg_pending : assert (!(u_dut.pend_q && !u_dut.pend_wave_q) || u_dut.act_valid_q);
      a_next_valid : assert (u_dut.nxt_valid_q == (u_dut.nxt_swap_q || u_dut.act_valid_q));
      a_next_slot : assert (u_dut.nxt_slot_q == ((u_dut.nxt_swap_q && u_dut.pend_wave_q) ?
          u_dut.shadow_q : u_dut.act_slot_q));
    end
  end

  // Command handshake with the register block
  always_comb begin
    if (rst_ni) begin
      a_cmd_valid : assert (u_dut.u_regs.cmd_valid_q == (u_dut.u_regs.state_q == 2'd2));
      a_cmd_one_hot : assert (!u_dut.u_regs.cmd_valid_q || u_dut.u_regs.cmd_q inside {3'd1, 3'd2, 3'd4});
      a_cmd_commit : assert (u_dut.cmd_state_q == 2'd0 ||
          (u_dut.u_regs.cmd_valid_q && !u_dut.u_regs.cmd_q[CMD_ABORT]));
      a_check_idle : assert (u_dut.u_check.valid_q == '0 || u_dut.cmd_state_q == 2'd2);
      a_check_one : assert (u_dut.cmd_state_q != 2'd2 ||
          (u_dut.u_check.valid_q != '0 &&
           (u_dut.u_check.valid_q & (u_dut.u_check.valid_q - 1'b1)) == '0));
      a_settled : assert (!u_dut.settled_q || u_dut.cmd_state_q inside {2'd1, 2'd2});
      a_decide_pending : assert (!(u_dut.cmd_state_q == 2'd3 && u_dut.final_cause_q == CAUSE_NONE) ||
          (!u_dut.pend_q && (u_dut.is_wave || u_dut.act_valid_q)));
    end
  end

  // A COMMIT is answered within COMMIT_BOUND cycles in which the table port
  // is idle. Cycles spent waiting for the table port's last burst are not
  // counted because the AXI master sets their number.
  localparam int unsigned COMMIT_BOUND = 10;

  logic [3:0] commit_wait_q;
  logic commit_open;

  assign commit_open = u_dut.u_regs.cmd_valid_q && !u_dut.cmd_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !commit_open) commit_wait_q <= '0;
    else if (!(u_dut.cmd_state_q == 2'd1 && tbl_busy_i) && commit_wait_q != 4'hf)
      commit_wait_q <= commit_wait_q + 4'd1;
  end

  always_comb begin
    if (rst_ni) begin
      a_commit_answered : assert (32'(commit_wait_q) < COMMIT_BOUND);
      a_commit_wait_idle : assert (u_dut.cmd_state_q != 2'd0 || commit_wait_q == '0);
      a_commit_wait_hold : assert (u_dut.cmd_state_q != 2'd1 || commit_wait_q <= 4'd2);
      a_commit_wait_settled : assert (!(u_dut.cmd_state_q == 2'd1 && !u_dut.settled_q) ||
          commit_wait_q <= 4'd1);
      a_commit_wait_check : assert (u_dut.cmd_state_q != 2'd2 ||
          u_dut.u_check.valid_q != '0 || commit_wait_q <= 4'd3);
    end
  end

  // A retired slot with no records in flight is FREE a cycle later, and a
  // record starts only on a slot that is ACTIVE or becomes ACTIVE at once
  logic [1:0] drained_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      drained_q[s] <= rst_ni && slot_state[s] == SLOT_RETIRED && flight_q[s] == '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_retired_freed0 : assert (!drained_q[0] || slot_state[0] == SLOT_FREE);
      a_retired_freed1 : assert (!drained_q[1] || slot_state[1] == SLOT_FREE);
      a_record_slot : assert (!pri_accept_i || slot_state[nxt_slot] == SLOT_ACTIVE ||
          (u_dut.swap && slot_state[nxt_slot] == SLOT_READY));
    end
  end

  // The slot being computed has no records in flight, and after an abort the
  // computation's end frees its slot instead of making it READY
  always_comb begin
    if (rst_ni) begin
      a_written_idle0 : assert (!(slot_state[0] inside {SLOT_FREE, SLOT_COMPUTING}) || flight_q[0] == '0);
      a_written_idle1 : assert (!(slot_state[1] inside {SLOT_FREE, SLOT_COMPUTING}) || flight_q[1] == '0);
      a_start_free : assert (!wc_start || slot_state[shadow_slot] == SLOT_COMPUTING);
      a_abort_frees : assert (!(wc_done_i && (aborted_q || wc_abort)) ||
          u_dut.state_d[u_dut.shadow_q] == SLOT_FREE);
    end
  end

  always_comb begin
    if (rst_ni) c_swap_retire : cover (slot_state[0] == SLOT_ACTIVE && slot_state[1] == SLOT_RETIRED);
  end

endmodule
