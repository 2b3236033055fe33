// Lag-sum engine of the FIR engine. A job first fetches the batch's rho of
// the previous stage into a local buffer and writes the y row, then issues
// one block of eight columns of one row per cycle, row by row, with the
// blocks of a row interleaved so that each accumulator sees its steps in
// increasing m and at least five cycles apart. The lag product of a step is
// formed on the fly from the taps, once per issue, and shared by the lanes.
// The last step of a block writes its eight columns into the D window.
`include "fbk_assert.svh"

module fbk_apc_fir_lag
  import fbk_apc_pkg::*;
  import fbk_apc_fir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apc_set_t  [1:0] set_i,
    input apc_taps_t [1:0] taps_i,

    // Job
    input  logic     start_i,
    input  apc_tag_t tag_i,
    input  logic     slot_i,
    output logic     busy_o,
    output logic     fetch_o,
    output logic     idle_o,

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

    // D window
    output dwin_col_wr_t col_wr_o,
    output dwin_blk_wr_t blk_wr_o,
    output logic         done_o,
    output logic         done_slot_o,

    output logic lag_sat_o
);

  localparam int unsigned BND_W = POS_W + 3;
  localparam int unsigned LEN_W = POS_W;
  localparam int unsigned STEP_W = N_W;
  localparam int unsigned FETCH_DATA = RHO_RD_LAT;
  localparam int unsigned FETCH_Y = REC_RD_LAT;
  localparam int unsigned FETCH_ST = (FETCH_DATA > FETCH_Y ? FETCH_DATA : FETCH_Y) + 1;
  localparam int unsigned SETTLE = RHO_RD_LAT;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef logic signed [BND_W-1:0] bound_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_FETCH,
    S_SETTLE,
    S_ISSUE,
    S_DRAIN
  } state_e;

  // Job registers. Only some fields of the set, the tag and the side bands
  // are read at each stage.
  /* verilator lint_off UNUSEDSIGNAL */
  apc_set_t                 set;
  apc_tag_t                 tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     slot_q;
  logic     [      N_W-1:0] n_q;
  logic     [    EXT_W-1:0] first_pos_q;
  logic     [    EXT_W-1:0] ext_q;
  logic     [RHO_IDX_W-1:0] fetch_last_q;
  logic     [    TAP_W-1:0] last_cell_q;
  bound_t                   lo_q;
  bound_t                   hi_q;
  logic     [    LEN_W-1:0] cap_q;
  logic     [    EXT_W-1:0] window_left;

  assign set         = set_i[tag_i.bank];
  assign window_left = EXT_W'(set.l) - 1'b1 - (EXT_W'(tag_i.batch) << LANE_W);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tag_q        <= tag_i;
      slot_q       <= slot_i;
      n_q          <= set.n;
      first_pos_q  <= EXT_W'(tag_i.batch) << LANE_W;
      ext_q        <= EXT_W'(set.l) + (EXT_W'(set.n) << 1) - EXT_W'(2);
      fetch_last_q <= (RHO_IDX_W'(set.n) << 1) + RHO_IDX_W'(LANES - 3);
      last_cell_q  <= (window_left > EXT_W'(LANES - 1)) ? TAP_W'(LANES - 1) : TAP_W'(window_left);
      lo_q         <= bound_t'(set.m) + bound_t'(set.n) - bound_t'(1) - bound_t'(set.r0);
      hi_q         <= bound_t'(set.n_rec) + bound_t'(set.n) - bound_t'(1) - bound_t'(set.r0);
      cap_q        <= LEN_W'(set.l) + LEN_W'(set.n) * 3 - LEN_W'(3);
    end
  end

  // Sequencer
  state_e                 state_q;
  logic   [RHO_IDX_W-1:0] fetch_q;
  logic   [ SETTLE_W-1:0] settle_q;
  logic   [    TAP_W-1:0] row_q;
  logic   [   STEP_W-1:0] step_q;
  logic   [  BLOCK_W-1:0] block_q;
  logic   [    BLOCK_W:0] blocks_q;
  logic   [   STEP_W-1:0] steps_q;
  logic   [    BLOCK_W:0] next_blocks;
  logic   [   STEP_W-1:0] next_steps;
  logic                   issue;
  logic                   row_end;
  logic                   job_end;
  logic                   done_q;

  // Blocks of row d: ceil((31 + N - d) / 8); steps: N - d, and sigma^2 on row 0
  assign next_blocks = (BLOCK_W + 1)'(((N_W + 1)'(n_q) + (N_W + 1)'(LANES + 5) - (N_W + 1)'(row_q)) >>
                                      BLOCK_W);
  assign next_steps = STEP_W'(n_q) - STEP_W'(row_q) - 1'b1;
  assign issue = state_q == S_ISSUE;
  assign row_end = block_q == BLOCK_W'(blocks_q - 1'b1) && step_q == steps_q - 1'b1;
  assign job_end = row_end && N_W'(row_q) == n_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= S_IDLE;
      fetch_q  <= '0;
      settle_q <= '0;
      row_q    <= '0;
      step_q   <= '0;
      block_q  <= '0;
      blocks_q <= '0;
      steps_q  <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start_i) begin
            state_q <= S_FETCH;
            fetch_q <= '0;
          end
        end
        S_FETCH: begin
          fetch_q <= fetch_q + 1'b1;
          if (fetch_q == fetch_last_q) begin
            state_q  <= S_SETTLE;
            settle_q <= SETTLE_W'(SETTLE - 1);
          end
        end
        S_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == '0) begin
            state_q  <= S_ISSUE;
            row_q    <= '0;
            step_q   <= '0;
            block_q  <= '0;
            blocks_q <= (BLOCK_W + 1)'(((N_W + 1)'(n_q) + (N_W + 1)'(LANES + 6)) >> BLOCK_W);
            steps_q  <= STEP_W'(n_q) + 1'b1;
          end
        end
        S_ISSUE: begin
          if (block_q != BLOCK_W'(blocks_q - 1'b1)) begin
            block_q <= block_q + 1'b1;
          end else begin
            block_q <= '0;
            if (step_q != steps_q - 1'b1) begin
              step_q <= step_q + 1'b1;
            end else begin
              step_q   <= '0;
              row_q    <= row_q + 1'b1;
              blocks_q <= next_blocks;
              steps_q  <= next_steps;
              if (job_end) state_q <= S_DRAIN;
            end
          end
        end
        S_DRAIN: begin
          if (done_q) state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy_o  = state_q != S_IDLE;
  assign fetch_o = state_q == S_FETCH;

  // Fetch: rho of the batch's 2 N + 30 positions and the y row's N + 31 samples
  typedef struct packed {
    logic                 rho_zero;
    logic                 y_on;
    logic                 y_zero;
    logic [RHO_IDX_W-1:0] idx;
    logic [CH_W-1:0]      ch;
  } fetch_t;

  logic               fetching;
  logic   [EXT_W-1:0] rho_pos;
  logic   [LEN_W-1:0] rec_addr;
  logic               rho_in_window;
  logic               y_on;
  logic               y_in_record;
  fetch_t             fetch;
  logic               fetch_valid_q [1:FETCH_ST];
  fetch_t             fetch_q_s     [1:FETCH_ST];

  assign fetching       = state_q == S_FETCH;
  assign rho_pos        = first_pos_q + EXT_W'(fetch_q);
  assign rec_addr       = LEN_W'(first_pos_q) + LEN_W'(fetch_q) + LEN_W'(n_q) - 1'b1;
  assign rho_in_window  = rho_pos < ext_q;
  assign y_on           = RHO_IDX_W'(fetch_q) <= RHO_IDX_W'(n_q) + RHO_IDX_W'(LANES - 2);
  // Masked lanes of a short batch reach past the samples the bank keeps,
  // and those read as zero rather than as whatever the bank holds there
  assign y_in_record    = rec_addr < cap_q && bound_t'(rec_addr) >= lo_q && bound_t'(rec_addr) < hi_q;

  assign fetch.rho_zero = !rho_in_window;
  assign fetch.y_on     = y_on;
  assign fetch.y_zero   = !y_in_record;
  assign fetch.idx      = fetch_q;
  assign fetch.ch       = tag_q.ch;

  assign rho_rd_o       = fetching && rho_in_window;
  assign rho_bank_o     = tag_q.bank;
  assign rho_ctx_o      = tag_q.ctx;
  assign rho_stage_o    = tag_q.stage - 1'b1;
  assign rho_pos_o      = rho_pos;
  assign rec_rd_o       = fetching && y_on && y_in_record;
  assign rec_bank_o     = tag_q.bank;
  assign rec_addr_o     = REC_ADDR_W'(rec_addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s <= FETCH_ST; s++) fetch_valid_q[s] <= 1'b0;
    end else begin
      fetch_valid_q[1] <= fetching;
      for (int unsigned s = 2; s <= FETCH_ST; s++) fetch_valid_q[s] <= fetch_valid_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_q_s[1] <= fetch;
    for (int unsigned s = 2; s <= FETCH_ST; s++) fetch_q_s[s] <= fetch_q_s[s-1];
  end

  // Rho buffer, banked by index mod 8, and the rho row
  fp_t                    rho_buf_q    [RHO_BANKS] [RHO_ENTRIES];
  fp_t                    rho_row_q    [    LANES];
  fp_t                    rho_in_q;
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_t                 rho_fetch;
  fetch_t                 rho_wr_fetch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rho_wr;
  logic   [RHO_IDX_W-1:0] rho_row_idx;

  assign rho_fetch    = fetch_q_s[FETCH_DATA];
  assign rho_wr_fetch = fetch_q_s[FETCH_DATA+1];
  assign rho_wr       = fetch_valid_q[FETCH_DATA+1];
  assign rho_row_idx  = rho_wr_fetch.idx - RHO_IDX_W'(n_q) + 1'b1;

  always_ff @(posedge clk_i) begin
    rho_in_q <= rho_fetch.rho_zero ? FP_ZERO : rho_data_i;
    if (rho_wr) begin
      rho_buf_q[rho_wr_fetch.idx[2:0]][rho_wr_fetch.idx[RHO_IDX_W-1:3]] <= rho_in_q;
      if (rho_wr_fetch.idx >= RHO_IDX_W'(n_q) - 1'b1 && rho_row_idx < RHO_IDX_W'(LANES)) begin
        rho_row_q[TAP_W'(rho_row_idx)] <= rho_in_q;
      end
    end
  end

  // Y row: conversion of the samples, then one column a cycle
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_t   y_fetch;
  fetch_t   y_out_fetch;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_t   y_cvt_fetch;
  csample_t y_q;
  logic     y_cvt_valid;
  logic     y_valid_re;
  logic     y_valid_im;
  cfp_t     y_fp;
  logic     y_out_valid;

  assign y_fetch     = fetch_q_s[FETCH_Y];
  assign y_cvt_fetch = fetch_q_s[FETCH_Y+1];
  assign y_cvt_valid = fetch_valid_q[FETCH_Y+1] && y_cvt_fetch.y_on;

  always_ff @(posedge clk_i) begin
    y_q <= y_fetch.y_zero ? '0 : rec_data_i[y_fetch.ch];
  end

  fbk_fp_cvt #(
      .IN_W(SAMPLE_W)
  ) u_y_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(y_cvt_valid),
      .int_i  (y_q.re),
      .valid_o(y_valid_re),
      .r_o    (y_fp.re)
  );

  fbk_fp_cvt #(
      .IN_W(SAMPLE_W)
  ) u_y_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(y_cvt_valid),
      .int_i  (y_q.im),
      .valid_o(y_valid_im),
      .r_o    (y_fp.im)
  );

  fbk_apc_fir_delay #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(FP_CVT_LAT)
  ) u_y_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(y_cvt_valid),
      .data_i (y_cvt_fetch),
      .valid_o(y_out_valid),
      .data_o (y_out_fetch)
  );

  assign col_wr_o.valid = y_out_valid;
  assign col_wr_o.slot  = slot_q;
  assign col_wr_o.col   = COL_W'(y_out_fetch.idx);
  assign col_wr_o.data  = y_fp;

  // Issue side band
  typedef struct packed {
    logic                 job_last;
    logic                 first;
    logic                 last;
    logic                 sigma;
    lag_fb_e              fb;
    logic [TAP_W-1:0]     row;
    logic [BLOCK_W-1:0]   block;
    logic [TAP_W-1:0]     tap;
    logic [RHO_IDX_W-1:0] base;
    logic [LAG_LANES-1:0] mask;
    logic [LAG_LANES-1:0] used;
  } op_t;

  op_t  op;
  logic op_valid_q[1:LP_WR];
  op_t  op_q      [1:LP_WR];

  always_comb begin
    logic [COL_W:0] col;
    logic [COL_W:0] col_max;
    logic [COL_W:0] col_used;
    op = '0;
    op.job_last = job_end;
    op.first = step_q == '0;
    op.last = step_q == steps_q - 1'b1;
    op.sigma = row_q == '0 && step_q == STEP_W'(n_q);
    op.fb       = blocks_q == (BLOCK_W + 1)'(5) ? FB_LIVE :
                  blocks_q == (BLOCK_W + 1)'(6) ? FB_REG : FB_RAM;
    op.row = row_q;
    op.block = block_q;
    op.tap = op.sigma ? '0 : TAP_W'(step_q);
    op.base = (RHO_IDX_W'(block_q) << BLOCK_W) - RHO_IDX_W'(op.tap) + RHO_IDX_W'(n_q) - 1'b1;
    col_max = (COL_W + 1)'(LANES - 2) + (COL_W + 1)'(n_q) - (COL_W + 1)'(row_q);
    col_used = (COL_W + 1)'(last_cell_q) + (COL_W + 1)'(n_q) - 1'b1 - (COL_W + 1)'(row_q);
    for (int unsigned p = 0; p < LAG_LANES; p++) begin
      col        = ((COL_W + 1)'(block_q) << BLOCK_W) + (COL_W + 1)'(p);
      op.mask[p] = col <= col_max;
      op.used[p] = col <= col_used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s <= LP_WR; s++) op_valid_q[s] <= 1'b0;
    end else begin
      op_valid_q[1] <= issue;
      for (int unsigned s = 2; s <= LP_WR; s++) op_valid_q[s] <= op_valid_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    op_q[1] <= op;
    for (int unsigned s = 2; s <= LP_WR; s++) op_q[s] <= op_q[s-1];
  end

  // Lag product s[m] conj(s[m+d]), exact, then converted
  typedef logic signed [2*SAMPLE_W-1:0] prod_t;
  typedef logic signed [LAG_PROD_W-1:0] lag_int_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] a;
    logic signed [SAMPLE_W-1:0] b;
  } mul_in_t;

  /* verilator lint_off UNUSEDSIGNAL */
  op_t      tap_op;
  op_t      rot_op;
  op_t      mul_op;
  op_t      rd_op;
  op_t      add_op;
  op_t      res_op;
  /* verilator lint_on UNUSEDSIGNAL */
  csample_t tap_a;
  csample_t tap_b;
  mul_in_t  rr_in_q;
  mul_in_t  ii_in_q;
  mul_in_t  ir_in_q;
  mul_in_t  ri_in_q;
  prod_t    rr_q;
  prod_t    ii_q;
  prod_t    ir_q;
  prod_t    ri_q;
  lag_int_t lag_re_q;
  lag_int_t lag_im_q;
  cfp_t     lag;
  logic     lag_valid_re;
  logic     lag_valid_im;

  assign tap_op = op_q[LP_TAP];
  assign tap_a  = taps_i[tag_q.bank][tap_op.tap];
  assign tap_b  = taps_i[tag_q.bank][tap_op.tap+tap_op.row];

  // Each multiplier gets its own copy of its two tap parts. A shared tap
  // register drove two multipliers per bit and missed the clock on its
  // fan-out alone. keep stops synthesis from merging the copies.
  (* keep *)
  always_ff @(posedge clk_i) begin
    rr_in_q <= '{a: tap_a.re, b: tap_b.re};
    ii_in_q <= '{a: tap_a.im, b: tap_b.im};
    ir_in_q <= '{a: tap_a.im, b: tap_b.re};
    ri_in_q <= '{a: tap_a.re, b: tap_b.im};
  end

  fbk_apc_fir_mul u_rr (
      .clk_i(clk_i),
      .a_i  (rr_in_q.a),
      .b_i  (rr_in_q.b),
      .p_o  (rr_q)
  );

  fbk_apc_fir_mul u_ii (
      .clk_i(clk_i),
      .a_i  (ii_in_q.a),
      .b_i  (ii_in_q.b),
      .p_o  (ii_q)
  );

  fbk_apc_fir_mul u_ir (
      .clk_i(clk_i),
      .a_i  (ir_in_q.a),
      .b_i  (ir_in_q.b),
      .p_o  (ir_q)
  );

  fbk_apc_fir_mul u_ri (
      .clk_i(clk_i),
      .a_i  (ri_in_q.a),
      .b_i  (ri_in_q.b),
      .p_o  (ri_q)
  );

  // Sums in two halves, the high half a cycle after the low one
  localparam int unsigned LOW_W = SAMPLE_W;
  localparam int unsigned HIGH_W = LAG_PROD_W - LOW_W;

  typedef logic signed [HIGH_W-2:0] half_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  logic  [  LOW_W:0] re_low_q;
  logic  [  LOW_W:0] im_low_q;
  half_t             re_a_q;
  half_t             re_b_q;
  half_t             im_a_q;
  half_t             im_b_q;

  logic  [LOW_W-1:0] ri_low_inv;

  assign ri_low_inv = ~ri_q[LOW_W-1:0];

  always_ff @(posedge clk_i) begin
    re_low_q <= (LOW_W + 1)'(rr_q[LOW_W-1:0]) + (LOW_W + 1)'(ii_q[LOW_W-1:0]);
    im_low_q <= (LOW_W + 1)'(ir_q[LOW_W-1:0]) + (LOW_W + 1)'(ri_low_inv) + 1'b1;
    re_a_q <= half_t'(rr_q >>> LOW_W);
    re_b_q <= half_t'(ii_q >>> LOW_W);
    im_a_q <= half_t'(ir_q >>> LOW_W);
    im_b_q <= ~half_t'(ri_q >>> LOW_W);
    lag_re_q <= {
      high_t'(re_a_q) + high_t'(re_b_q) + high_t'({1'b0, re_low_q[LOW_W]}), re_low_q[LOW_W-1:0]
    };
    lag_im_q <= {
      high_t'(im_a_q) + high_t'(im_b_q) + high_t'({1'b0, im_low_q[LOW_W]}), im_low_q[LOW_W-1:0]
    };
  end

  fbk_fp_cvt #(
      .IN_W(LAG_PROD_W)
  ) u_lag_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q[LP_CVT]),
      .int_i  (lag_re_q),
      .valid_o(lag_valid_re),
      .r_o    (lag.re)
  );

  fbk_fp_cvt #(
      .IN_W(LAG_PROD_W)
  ) u_lag_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q[LP_CVT]),
      .int_i  (lag_im_q),
      .valid_o(lag_valid_im),
      .r_o    (lag.im)
  );

  // Rho of each lane: index base + p, read from its bank and rotated
  fp_t rho_bank_q[RHO_BANKS];
  fp_t rho_lane_q[LP_TAP+2:LP_MUL][LAG_LANES];

  assign rot_op = op_q[LP_TAP+1];

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < RHO_BANKS; k++) begin
      logic [RHO_ENTRY_W-1:0] entry;
      entry = tap_op.base[RHO_IDX_W-1:3] + RHO_ENTRY_W'(3'(k) < tap_op.base[2:0]);
      // Entries past the buffer are never needed, but keep the read in range
      if (entry >= RHO_ENTRY_W'(RHO_ENTRIES)) entry = '0;
      rho_bank_q[k] <= rho_buf_q[k][entry];
    end
    for (int unsigned p = 0; p < LAG_LANES; p++) begin
      rho_lane_q[LP_TAP+2][p] <= rho_bank_q[3'(rot_op.base[2:0]+3'(p))];
    end
    for (int unsigned s = LP_TAP + 3; s <= LP_MUL; s++) rho_lane_q[s] <= rho_lane_q[s-1];
  end

  // Lanes
  fp_t  sigma2;
  cfp_t res       [LAG_LANES];
  logic res_ovf   [LAG_LANES];
  logic res_valid;

  assign mul_op    = op_q[LP_MUL];
  assign rd_op     = op_q[LP_ADD-1];
  assign add_op    = op_q[LP_ADD];
  assign res_op    = op_q[LP_RES];
  assign res_valid = op_valid_q[LP_RES];
  assign sigma2    = set_i[tag_q.bank].sigma2;

  for (genvar p = 0; p < LAG_LANES; p++) begin : g_lanes
    fbk_apc_fir_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .mul_valid_i   (op_valid_q[LP_MUL]),
        .rho_i         (mul_op.mask[p] ? rho_lane_q[LP_MUL][p] : FP_ZERO),
        .lag_i         (lag),
        .acc_rd_i      (op_valid_q[LP_ADD-1] && !rd_op.first && rd_op.fb == FB_RAM),
        .acc_rd_block_i(rd_op.block),
        .add_valid_i   (op_valid_q[LP_ADD]),
        .first_i       (add_op.first),
        .sigma_i       (add_op.sigma),
        .fb_i          (add_op.fb),
        .sigma2_i      (sigma2),
        .res_valid_i   (res_valid),
        .res_block_i   (res_op.block),
        .res_o         (res[p]),
        .res_ovf_o     (res_ovf[p])
    );
  end

  // Block writes, saturated columns and completion
  logic [DWIN_COLS-1:0] sat_cols_q;
  logic [DWIN_COLS-1:0] sat_shift_q;
  logic                 blk_valid_q;
  logic [    TAP_W-1:0] blk_row_q;
  logic [  BLOCK_W-1:0] blk_block_q;
  logic [LAG_LANES-1:0] blk_mask_q;
  cfp_t [LAG_LANES-1:0] blk_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q <= 1'b0;
      done_q      <= 1'b0;
      sat_cols_q  <= '0;
      sat_shift_q <= '0;
    end else begin
      blk_valid_q <= res_valid && res_op.last;
      done_q      <= res_valid && res_op.last && res_op.job_last;
      if (res_valid && res_op.last) begin
        for (int unsigned p = 0; p < LAG_LANES; p++) begin
          if (res_op.used[p] && res_ovf[p]) sat_cols_q[(int'(res_op.block)<<BLOCK_W)+p] <= 1'b1;
        end
      end
      if (done_q) begin
        sat_shift_q <= sat_cols_q;
        sat_cols_q  <= '0;
      end else begin
        sat_shift_q <= sat_shift_q >> 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    blk_row_q   <= res_op.row;
    blk_block_q <= res_op.block;
    blk_mask_q  <= res_op.mask;
    for (int unsigned p = 0; p < LAG_LANES; p++) begin
      if (res_op.row != '0) begin
        blk_data_q[p] <= res[p];
      end else if (res_op.block[BLOCK_W-1]) begin
        blk_data_q[p] <= '{re: res[p].re, im: FP_ZERO};
      end else begin
        blk_data_q[p] <= '{re: res[p].re, im: rho_row_q[{res_op.block[1:0], 3'(p)}]};
      end
    end
  end

  assign blk_wr_o.valid = blk_valid_q;
  assign blk_wr_o.slot  = slot_q;
  assign blk_wr_o.row   = blk_row_q;
  assign blk_wr_o.block = blk_block_q;
  assign blk_wr_o.mask  = blk_mask_q;
  assign blk_wr_o.data  = blk_data_q;

  assign done_o         = done_q;
  assign done_slot_o    = slot_q;
  assign lag_sat_o      = sat_shift_q[0];
  assign idle_o         = state_q == S_IDLE && sat_shift_q == '0;

  // Assertions
  `FBK_ASSERT(a_start_idle, start_i |-> state_q == S_IDLE)
  `FBK_ASSERT(a_start_stage, start_i |-> tag_i.stage != '0)
  `FBK_ASSERT(a_rho_pos_range, rho_rd_o |-> rho_pos_o < ext_q && 32'(rho_pos_o) < EXT_MAX)
  `FBK_ASSERT(a_rec_addr_range, rec_rd_o |-> 32'(rec_addr_o) < REC_DEPTH)
  `FBK_ASSERT(a_rec_addr_window, rec_rd_o |-> rec_addr < cap_q)
  `FBK_ASSERT(a_rho_buffer_range, fetching |-> 32'(fetch_q) < RHO_BANKS * RHO_ENTRIES)
  `FBK_ASSERT(a_sat_shift_free, done_q |-> sat_shift_q[DWIN_COLS-1:1] == '0)
  `FBK_ASSERT(a_lag_units, lag_valid_re == op_valid_q[LP_MUL] && lag_valid_im == lag_valid_re)
  `FBK_ASSERT(a_y_units, y_valid_re == y_out_valid && y_valid_im == y_out_valid)
  `FBK_ASSERT(a_blocks_spaced, issue && step_q != '0 |-> blocks_q >= (BLOCK_W + 1)'(5))
  `FBK_ASSERT_KNOWN(a_known_rho_rd, rho_rd_o)
  `FBK_ASSERT_KNOWN(a_known_rec_rd, rec_rd_o)
  `FBK_ASSERT_KNOWN(a_known_sat, lag_sat_o)
  `FBK_COVER(c_rho_past_window, fetching && !rho_in_window)

endmodule
