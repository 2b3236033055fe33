// Scheduler of the adaptive engine. It takes closed record banks in order and
// walks one PRI at a time through its work: the matched filter of each
// channel, then the lag-sum jobs of every stage, channel and batch, each
// followed by its solver command. A lag-sum job is held until the update unit
// has reported the batches whose rho it reads, and the bank is released after
// the done pulse of the PRI's last item. The compute-budget calculator sits
// beside the walker and shares nothing with it.
`include "fbk_assert.svh"

module fbk_apc_sched
  import fbk_apc_pkg::*;
  import fbk_apc_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // K, L and the channel mask are read
    input apc_set_t [1:0] set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Closed banks and their release
    input  logic       close_valid_i,
    input  logic       close_bank_i,
    output logic [1:0] bank_release_o,
    output logic       processing_o,

    // FIR jobs
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output fir_job_t job_o,

    // Solver commands
    output logic       cmd_valid_o,
    input  logic       cmd_ready_i,
    output solve_cmd_t cmd_o,

    // Update unit
    input logic     done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the context is the channel
    input apc_tag_t done_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Compute budget
    input  logic            budget_req_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  apc_set_t        budget_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            budget_done_o,
    output logic     [23:0] budget_need_o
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

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_LOAD  = 2'd1,
    ST_ISSUE = 2'd2,
    ST_WAIT  = 2'd3
  } state_e;

  // Closed banks
  logic close_empty;
  logic close_full;
  logic close_head;
  logic close_pop;
  logic [$clog2(CLOSE_DEPTH + 1)-1:0] close_level;

  fbk_fifo #(
      .WIDTH(1),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (close_valid_i),
      .wdata_i(close_bank_i),
      .pop_i  (close_pop),
      .rdata_o(close_head),
      .empty_o(close_empty),
      .full_o (close_full),
      .level_o(close_level)
  );

  // PRI in processing
  state_e state_q;
  logic bank_q;
  logic [K_W-1:0] k_q;
  logic [BATCH_W-1:0] last_batch_q;
  logic [LANE_W:0] last_lanes_q;
  logic [NUM_CH-1:0] mask_q;
  logic [CH_W-1:0] first_ch_q;
  logic [CH_W-1:0] last_ch_q;
  /* verilator lint_off UNUSEDSIGNAL */  // K, L and the channel mask are read
  apc_set_t load_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [L_W-1:0] load_l_minus1;
  logic [CH_W-1:0] load_first;
  logic [CH_W-1:0] load_last;

  // Walker: the next job to issue
  logic w_mf_q;
  logic [K_W-1:0] w_stage_q;
  logic [CH_W-1:0] w_ch_q;
  logic [BATCH_W-1:0] w_batch_q;
  logic slot_q;
  logic [CH_W-1:0] next_ch;
  logic last_batch;
  logic last_ch;

  // Progress per channel: the last item reported done
  logic [NUM_CH-1:0] prog_any_q;
  logic [K_W-1:0] prog_stage_q[NUM_CH];
  logic [BATCH_W-1:0] prog_batch_q[NUM_CH];
  logic [K_W-1:0] dep_stage;
  logic [BATCH_W-1:0] dep_batch;
  logic dep_met;

  // Handshakes
  logic job_take;
  logic cmd_take;
  logic cmd_push;
  logic cmd_empty;
  logic cmd_full;
  solve_cmd_t cmd_new;
  logic last_done;
  logic [1:0] release_q;

  // Channels of the mask: first, last and the next one above the walker's
  always_comb begin
    load_first = '0;
    load_last  = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (load_set.chmask[c]) load_first = CH_W'(c);
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (load_set.chmask[c]) load_last = CH_W'(c);
    end
  end

  always_comb begin
    next_ch = w_ch_q;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (mask_q[c] && CH_W'(c) > w_ch_q) next_ch = CH_W'(c);
    end
  end

  assign load_set = set_i[bank_q];
  assign load_l_minus1 = load_set.l - 1'b1;
  assign last_batch = w_batch_q == last_batch_q;
  assign last_ch = w_ch_q == last_ch_q;

  // Barrier: stage k + 1 of batch b reads rho_k of batches up to b + 1
  assign dep_stage = w_stage_q - 1'b1;
  assign dep_batch = (dep_stage == '0) ? '0 : (last_batch ? last_batch_q : w_batch_q + 1'b1);
  assign dep_met = prog_any_q[w_ch_q] && (prog_stage_q[w_ch_q] > dep_stage ||
      (prog_stage_q[w_ch_q] == dep_stage && prog_batch_q[w_ch_q] >= dep_batch));

  // Job port
  assign job_valid_o = (state_q == ST_ISSUE) && (w_mf_q || (dep_met && !cmd_full));
  assign job_take = job_valid_o && job_ready_i;

  always_comb begin
    job_o = '0;
    job_o.kind = w_mf_q ? FIR_MF : FIR_LAG;
    job_o.tag.bank = bank_q;
    job_o.tag.ctx = CTX_W'(w_ch_q);
    job_o.tag.ch = w_ch_q;
    job_o.tag.stage = w_mf_q ? '0 : w_stage_q;
    job_o.tag.batch = w_mf_q ? '0 : w_batch_q;
    job_o.slot = w_mf_q ? 1'b0 : slot_q;
  end

  // Solver commands, queued in job order
  assign cmd_push = job_take && !w_mf_q;

  always_comb begin
    cmd_new = '0;
    cmd_new.tag = job_o.tag;
    cmd_new.slot = slot_q;
    cmd_new.lanes = last_batch ? last_lanes_q : (LANE_W + 1)'(LANES);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fbk_fifo #(
      .WIDTH($bits(solve_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (cmd_push),
      .wdata_i(cmd_new),
      .pop_i  (cmd_take),
      .rdata_o(cmd_o),
      .empty_o(cmd_empty),
      .full_o (cmd_full),
      .level_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign cmd_valid_o = !cmd_empty;
  assign cmd_take = cmd_valid_o && cmd_ready_i;

  // PRI and walker
  assign close_pop = (state_q == ST_IDLE) && !close_empty;
  assign last_done = done_valid_i && done_tag_i.ch == last_ch_q && done_tag_i.stage == k_q &&
      (k_q == '0 || done_tag_i.batch == last_batch_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      bank_q <= 1'b0;
      k_q <= '0;
      last_batch_q <= '0;
      last_lanes_q <= '0;
      mask_q <= '0;
      first_ch_q <= '0;
      last_ch_q <= '0;
      w_mf_q <= 1'b0;
      w_stage_q <= '0;
      w_ch_q <= '0;
      w_batch_q <= '0;
      slot_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (close_pop) begin
            bank_q  <= close_head;
            state_q <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          k_q <= load_set.k;
          last_batch_q <= BATCH_W'(load_l_minus1 >> LANE_W);
          last_lanes_q <= (LANE_W + 1)'(load_l_minus1[LANE_W-1:0]) + 1'b1;
          mask_q <= load_set.chmask;
          first_ch_q <= load_first;
          last_ch_q <= load_last;
          w_mf_q <= 1'b1;
          w_stage_q <= (load_set.k == '0) ? '0 : K_W'(1);
          w_ch_q <= load_first;
          w_batch_q <= '0;
          state_q <= ST_ISSUE;
        end

        ST_ISSUE: begin
          if (job_take) begin
            if (w_mf_q) begin
              // K = 0 runs the matched filters only
              if (k_q != '0) begin
                w_mf_q <= 1'b0;
              end else if (last_ch) begin
                state_q <= ST_WAIT;
              end else begin
                w_ch_q <= next_ch;
              end
            end else begin
              slot_q <= !slot_q;
              if (!last_batch) begin
                w_batch_q <= w_batch_q + 1'b1;
              end else begin
                w_batch_q <= '0;
                if (!last_ch) begin
                  w_ch_q <= next_ch;
                  w_mf_q <= w_stage_q == K_W'(1);
                end else if (w_stage_q == k_q) begin
                  state_q <= ST_WAIT;
                end else begin
                  w_stage_q <= w_stage_q + 1'b1;
                  w_ch_q <= first_ch_q;
                end
              end
            end
          end
        end

        ST_WAIT: begin
          if (last_done) state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Progress, cleared for every PRI
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prog_any_q <= '0;
      for (int c = 0; c < NUM_CH; c++) begin
        prog_stage_q[c] <= '0;
        prog_batch_q[c] <= '0;
      end
    end else if (state_q == ST_LOAD) begin
      prog_any_q <= '0;
    end else if (done_valid_i) begin
      prog_any_q[done_tag_i.ch]   <= 1'b1;
      prog_stage_q[done_tag_i.ch] <= done_tag_i.stage;
      prog_batch_q[done_tag_i.ch] <= done_tag_i.batch;
    end
  end

  // Bank release, one cycle after the last done
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else release_q <= (state_q == ST_WAIT && last_done) ? 2'(1) << bank_q : '0;
  end

  assign bank_release_o = release_q;
  assign processing_o   = state_q != ST_IDLE;

  // Compute budget
  fbk_apc_sched_budget u_budget (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (budget_req_i),
      .set_i (budget_set_i),
      .done_o(budget_done_o),
      .need_o(budget_need_o)
  );

  // Assertions
  `FBK_ASSERT_HOLD(a_job_hold, job_valid_o, job_ready_i, job_o, clk_i, rst_n)
  `FBK_ASSERT_HOLD(a_cmd_hold, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_n)
  `FBK_ASSERT(a_close_room, close_valid_i |-> !close_full, clk_i, rst_n)
  `FBK_ASSERT(a_cmd_lanes, cmd_valid_o |-> cmd_o.lanes != '0 && cmd_o.lanes <= (LANE_W + 1)'(LANES),
              clk_i, rst_n)
  `FBK_ASSERT(a_done_in_pri,
              done_valid_i |-> state_q inside {ST_ISSUE, ST_WAIT} && done_tag_i.bank == bank_q,
              clk_i, rst_n)
  `FBK_ASSERT(a_release_one_bank, $onehot0(bank_release_o), clk_i, rst_n)
  `FBK_ASSERT(
      a_close_not_owned,
      close_valid_i |-> !(processing_o && close_bank_i == bank_q) && !(!close_empty && close_bank_i == close_head),
      clk_i, rst_n)
  `FBK_ASSERT(a_close_in_order, close_level == 2'd2 |-> processing_o, clk_i, rst_n)
  `FBK_ASSERT(a_mf_stage, job_valid_o && w_mf_q |-> job_o.tag.stage == '0, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_job_valid, job_valid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_cmd_valid, cmd_valid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_release, bank_release_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_done, done_valid_i, clk_i, rst_n)

  `FBK_COVER(c_barrier_wait, state_q == ST_ISSUE && !w_mf_q && !dep_met, clk_i, rst_n)
  `FBK_COVER(c_cmd_queue_full, state_q == ST_ISSUE && !w_mf_q && dep_met && cmd_full, clk_i, rst_n)
  `FBK_COVER(c_two_banks_waiting, processing_o && close_level == 2'd1 && close_valid_i, clk_i,
             rst_n)
  `FBK_COVER(c_release, bank_release_o != '0, clk_i, rst_n)
  `FBK_COVER(c_k0_pri, state_q == ST_ISSUE && k_q == '0, clk_i, rst_n)

`ifdef FBK_ASSERTIONS_ON
  // Shadow count of the items of each channel and stage reported done, and
  // of the items issued and not yet done, kept apart from the walker
  logic [BATCH_W:0] seen_q[NUM_CH][K_MAX+1];
  int unsigned open_q;
  logic [BATCH_W:0] need_seen;
  logic [BATCH_W:0] nb_total;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s <= K_MAX; s++) seen_q[c][s] <= '0;
      end
    end else begin
      if (state_q == ST_LOAD) begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int s = 0; s <= K_MAX; s++) seen_q[c][s] <= '0;
        end
      end else if (done_valid_i) begin
        seen_q[done_tag_i.ch][done_tag_i.stage] <= seen_q[done_tag_i.ch][done_tag_i.stage] + 1'b1;
      end
      open_q <= open_q + (job_take ? 1 : 0) - (done_valid_i ? 1 : 0);
    end
  end

  assign nb_total = (BATCH_W + 1)'(last_batch_q) + 1'b1;
  assign need_seen = (job_o.tag.stage == K_W'(1)) ? (BATCH_W + 1)'(1)
      : ((BATCH_W + 1)'(job_o.tag.batch) + 2 < nb_total ? (BATCH_W + 1)'(job_o.tag.batch) + 2
      : nb_total);

  // No lag-sum job before the rho it reads is written
  `FBK_ASSERT(
      a_barrier,
      job_take && job_o.kind == FIR_LAG |-> seen_q[job_o.tag.ch][job_o.tag.stage-1'b1] >= need_seen,
      clk_i, rst_n)
  `FBK_ASSERT(a_done_issued, done_valid_i |-> open_q != 0, clk_i, rst_n)
  `FBK_ASSERT(a_release_all_done, state_q == ST_WAIT && last_done |-> open_q == 1, clk_i, rst_n)

  // Lag-sum jobs take the two slots in turn
  logic last_slot_q;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) last_slot_q <= 1'b1;
    else if (job_take && job_o.kind == FIR_LAG) last_slot_q <= job_o.slot;
  end
  `FBK_ASSERT(a_slot_alternates, job_take && job_o.kind == FIR_LAG |-> job_o.slot != last_slot_q,
              clk_i, rst_n)
`endif

endmodule
