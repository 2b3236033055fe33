// Solver sequencer. A batch command starts the loader, which walks the lower
// triangle column by column, one window read per cycle. The elimination is
// issued as two streams that share the lanes' one operation per cycle: the
// scalings of a step, which take priority as soon as their reciprocal is
// ready, and the updates, column j + 1 first so that the next pivot leaves
// the lanes early. Everything runs at fixed distances, so spacing timers
// stand in for handshakes with the lanes, and a short window of issued
// operations stalls any update whose entry still has a write in flight.
`include "fbk_assert.svh"

module fbk_apc_solver_seq
  import fbk_apc_pkg::*;
  import fbk_apc_solver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bound sets of both record banks
    /* verilator lint_off UNUSEDSIGNAL */  // only n and sigma2 are read here
    input apc_set_t  [1:0] set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input apc_taps_t [1:0] taps_i,

    // Batch commands
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  solve_cmd_t cmd_i,

    // D window reads
    input  logic [           1:0] dwin_full_i,
    output logic [           1:0] dwin_release_o,
    output logic                  dwin_rd_o,
    output logic                  dwin_slot_o,
    output logic [DWIN_ROW_W-1:0] dwin_row_o,
    output logic [     TAP_W-1:0] dwin_off_o,

    // Result registers
    input  logic                out_pending_i,
    output logic                reserve_o,
    output apc_tag_t            reserve_tag_o,
    output logic     [LANE_W:0] reserve_lanes_o,
    output logic                done_o,

    // Lane streams at the root
    output lane_issue_t issue_o,
    output lane_cread_t cread_o,
    output lane_wb_t    wb_o,
    output load_t       load_o,
    output pivot_ref_t  ref_o
);

  // Loader operation before the tap conversion
  typedef struct packed {
    logic                  rd;
    logic                  slot;
    logic [DWIN_ROW_W-1:0] row;
    logic [IDX_W-1:0]      col;
    logic [IDX_W-1:0]      row_index;
    logic                  last;
    load_ctl_t             ctl;
  } load_op_t;

  // Issued operation with its matrix address, from stage 1 on
  typedef struct packed {
    op_t                   op;
    logic [MAT_ADDR_W-1:0] addr;
  } line_t;

  function automatic fp_t fp_neg(input fp_t value);
    fp_t result;
    result = value;
    if (value != FP_ZERO) result.sign = !value.sign;
    return result;
  endfunction

  function automatic logic [MAT_ADDR_W-1:0] row_base(input logic [IDX_W-1:0] row);
    logic [2*IDX_W:0] product;
    product = (2 * IDX_W + 1)'(row) * ((2 * IDX_W + 1)'(row) + 1'b1);
    return MAT_ADDR_W'(product >> 1);
  endfunction

  // Batch
  logic                        active_q;
  logic                        accept;
  apc_tag_t                    tag_q;
  logic                        slot_q;
  logic       [      LANE_W:0] lanes_q;
  logic       [     IDX_W-1:0] n_q;
  logic       [     IDX_W-1:0] n_plus1_q;
  logic       [     IDX_W-1:0] n_minus1_q;
  pivot_ref_t                  ref_q;
  fp_t                         sigma2_new;
  fp_t                         sigma2_half;

  // Loader
  logic                        ld_wait_q;
  logic                        ld_run_q;
  logic                        ld_done_q;
  logic       [     IDX_W-1:0] ld_col_q;
  logic       [     IDX_W-1:0] ld_row_q;
  logic       [MAT_ADDR_W-1:0] ld_diag_q;
  logic       [MAT_ADDR_W-1:0] ld_addr_q;
  load_op_t                    ld_op;
  load_op_t                    ld_pipe_q     [FP_CVT_LAT];
  load_op_t                    ld_root_q;
  cfp_t                        tap_value_q;
  fp_t                         tap_re;
  fp_t                         tap_im;
  csample_t                    tap_sample;
  logic                        ld_is_lag;
  logic                        ld_is_tap;
  logic                        ld_is_y;
  logic       [           1:0] release_q;
  logic                        released_q;
  logic                        started_q;
  logic       [     IDX_W-1:0] ld_root_col_q;
  logic       [     IDX_W-1:0] ld_root_row_q;

  // Scaling stream
  logic                        s_pend_q;
  logic       [   TIMER_W-1:0] s_timer_q;
  logic       [     IDX_W-1:0] s_step_q;
  logic       [     IDX_W-1:0] s_row_q;
  logic                        s_go;
  logic                        s_first;

  // Update stream
  logic                        m_active_q;
  logic       [     IDX_W-1:0] m_step_q;
  logic       [     IDX_W-1:0] m_col_q;
  logic       [     IDX_W-1:0] m_row_q;
  logic                        a_pend_q;
  logic       [   TIMER_W-1:0] a_timer_q;
  logic                        m_first;
  logic                        m_last_step;
  logic                        m_hazard;
  logic                        m_go;

  // Issued operations
  op_t                         issue_op;
  op_t                         op_q;
  line_t                       line_q        [   1:ST_WB];
  logic                        reserve_q;

  // Command
  assign cmd_ready_o = !active_q;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign sigma2_new = set_i[cmd_i.tag.bank].sigma2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q      <= '0;
      slot_q     <= 1'b0;
      lanes_q    <= '0;
      n_q        <= '0;
      n_plus1_q  <= '0;
      n_minus1_q <= '0;
      ref_q      <= '0;
    end else if (accept) begin
      tag_q <= cmd_i.tag;
      slot_q <= cmd_i.slot;
      lanes_q <= cmd_i.lanes;
      n_q <= IDX_W'(set_i[cmd_i.tag.bank].n);
      n_plus1_q <= IDX_W'(set_i[cmd_i.tag.bank].n) + 1'b1;
      n_minus1_q <= IDX_W'(set_i[cmd_i.tag.bank].n) - 1'b1;
      ref_q <= '{
          sigma2: sigma2_new,
          sigma2_key: fp_key(sigma2_new),
          half_key: fp_key(sigma2_half)
      };
    end
  end

  // sigma2 / 2 is exact above the smallest exponent. Below it, the only
  // words under sigma2 / 2 are zero and the negative ones.
  always_comb begin
    sigma2_half = FP_ZERO;
    if (sigma2_new.exp > FP_EXP_W'(1)) begin
      sigma2_half     = sigma2_new;
      sigma2_half.exp = sigma2_new.exp - 1'b1;
    end else if (sigma2_new.exp == FP_EXP_W'(1)) begin
      sigma2_half = '{sign: 1'b0, exp: FP_EXP_W'(1), frac: '0};
    end
  end

  // Loader walk: column k holds rows k .. N + 1, the lag rows first, then
  // the tap row N and the y row N + 1
  assign ld_is_lag = ld_row_q < n_q;
  assign ld_is_tap = ld_row_q == n_q;
  assign ld_is_y   = ld_row_q == n_plus1_q;

  always_comb begin
    ld_op            = '0;
    ld_op.slot       = slot_q;
    ld_op.col        = ld_col_q;
    ld_op.row_index  = ld_row_q;
    ld_op.last       = ld_is_y && (ld_col_q == n_minus1_q);
    ld_op.ctl.valid  = ld_run_q;
    ld_op.ctl.tap    = ld_is_tap;
    ld_op.ctl.rho    = ld_is_tap && (ld_col_q == '0);
    ld_op.ctl.pivot  = (ld_col_q == '0) && (ld_row_q == '0);
    ld_op.ctl.to_col = (ld_col_q == '0) && (ld_row_q != '0);
    ld_op.ctl.to_mat = ld_col_q != '0;
    ld_op.ctl.addr   = (ld_col_q == '0) ? MAT_ADDR_W'(ld_row_q) : ld_addr_q;
    ld_op.rd         = ld_run_q && (ld_is_lag || ld_is_y || ld_op.ctl.rho);
    if (ld_is_lag) ld_op.row = DWIN_ROW_W'(ld_row_q - ld_col_q);
    else if (ld_is_y) ld_op.row = DWIN_ROW_W'(DWIN_ROW_Y);
    else ld_op.row = DWIN_ROW_W'(DWIN_ROW_RHO);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_wait_q <= 1'b0;
      ld_run_q  <= 1'b0;
      ld_col_q  <= '0;
      ld_row_q  <= '0;
      ld_diag_q <= '0;
      ld_addr_q <= '0;
    end else if (accept) begin
      ld_wait_q <= 1'b1;
    end else if (ld_wait_q) begin
      if (dwin_full_i[slot_q]) begin
        ld_wait_q <= 1'b0;
        ld_run_q  <= 1'b1;
        ld_col_q  <= '0;
        ld_row_q  <= '0;
        ld_diag_q <= '0;
        ld_addr_q <= '0;
      end
    end else if (ld_run_q) begin
      if (ld_is_y) begin
        if (ld_op.last) ld_run_q <= 1'b0;
        ld_col_q  <= ld_col_q + 1'b1;
        ld_row_q  <= ld_col_q + 1'b1;
        ld_diag_q <= ld_diag_q + MAT_ADDR_W'(ld_col_q) + MAT_ADDR_W'(2);
        ld_addr_q <= ld_diag_q + MAT_ADDR_W'(ld_col_q) + MAT_ADDR_W'(2);
      end else begin
        ld_row_q  <= ld_row_q + 1'b1;
        ld_addr_q <= ld_addr_q + MAT_ADDR_W'(ld_row_q) + MAT_ADDR_W'(1);
      end
    end
  end

  // Tap conversion, running beside the loader pipeline
  assign tap_sample = taps_i[tag_q.bank][ld_col_q[TAP_W-1:0]];

  /* verilator lint_off PINCONNECTEMPTY */
  fbk_fp_cvt #(
      .IN_W(SAMPLE_W)
  ) u_tap_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ld_run_q),
      .int_i  (tap_sample.re),
      .valid_o(),
      .r_o    (tap_re)
  );

  fbk_fp_cvt #(
      .IN_W(SAMPLE_W)
  ) u_tap_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ld_run_q),
      .int_i  (tap_sample.im),
      .valid_o(),
      .r_o    (tap_im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < FP_CVT_LAT; s++) ld_pipe_q[s] <= '0;
      ld_root_q <= '0;
    end else begin
      ld_pipe_q[0] <= ld_op;
      for (int unsigned s = 1; s < FP_CVT_LAT; s++) ld_pipe_q[s] <= ld_pipe_q[s-1];
      ld_root_q <= ld_pipe_q[FP_CVT_LAT-1];
    end
  end

  always_ff @(posedge clk_i) begin
    tap_value_q <= '{re: tap_re, im: fp_neg(tap_im)};
  end

  assign dwin_rd_o   = ld_root_q.rd;
  assign dwin_slot_o = ld_root_q.slot;
  assign dwin_row_o  = ld_root_q.row;
  assign dwin_off_o  = TAP_W'(ld_root_q.col);
  assign load_o      = '{ctl: ld_root_q.ctl, tap_value: tap_value_q};

  // Release after the last read, and the gate of the first step's later
  // columns, which must not write the matrix RAM before the load has
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= '0;
      ld_done_q     <= 1'b0;
      released_q    <= 1'b0;
      started_q     <= 1'b0;
      ld_root_col_q <= '0;
      ld_root_row_q <= '0;
    end else begin
      release_q <= '0;
      if (ld_root_q.rd && ld_root_q.last) begin
        release_q[ld_root_q.slot] <= 1'b1;
        ld_done_q <= 1'b1;
      end
      if (accept) begin
        ld_done_q  <= 1'b0;
        released_q <= 1'b0;
        started_q  <= 1'b1;
      end else if (release_q != '0) begin
        released_q <= 1'b1;
      end
      if (ld_root_q.ctl.valid) begin
        ld_root_col_q <= ld_root_q.col;
        ld_root_row_q <= ld_root_q.row_index;
      end
    end
  end

  assign dwin_release_o = release_q;

  // Scaling stream
  assign s_go           = s_pend_q && (s_timer_q == '0);
  assign s_first        = s_row_q == s_step_q + 1'b1;

  // Update stream
  assign m_first        = (m_col_q == m_step_q + 1'b1) && (m_row_q == m_col_q);
  assign m_last_step    = m_step_q == n_minus1_q;

  always_comb begin
    m_hazard = op_q.valid && (op_q.kind == OP_REST) && (op_q.row == m_row_q) &&
        (op_q.col == m_col_q);
    for (int unsigned s = 1; s < HAZARD_WINDOW; s++) begin
      if (line_q[s].op.valid && (line_q[s].op.kind == OP_REST) &&
          (line_q[s].op.row == m_row_q) && (line_q[s].op.col == m_col_q)) begin
        m_hazard = 1'b1;
      end
    end
  end

  assign m_go = m_active_q && !s_go && !m_hazard &&
      (!m_first || (a_pend_q && (a_timer_q == '0))) &&
      (!(m_first && m_last_step) || !out_pending_i) &&
      (m_step_q != '0 || m_col_q == IDX_W'(1) || ld_done_q ||
       (ld_root_q.ctl.valid && ld_root_q.last));

  // Operation mux
  always_comb begin
    issue_op = '0;
    if (s_go) begin
      issue_op.valid = 1'b1;
      issue_op.kind  = OP_SCALE;
      issue_op.bank  = s_step_q[0];
      issue_op.row   = s_row_q;
      issue_op.col   = s_step_q;
    end else if (m_go) begin
      issue_op.valid   = 1'b1;
      issue_op.kind    = (m_col_q == m_step_q + 1'b1) ? OP_NEXT : OP_REST;
      issue_op.diag    = m_row_q == m_col_q;
      issue_op.bank    = m_step_q[0];
      issue_op.row     = m_row_q;
      issue_op.col     = m_col_q;
      issue_op.step0   = m_step_q == '0;
      issue_op.zero_c  = (m_step_q == '0) && (m_col_q == n_q);
      issue_op.pivot   = m_first && !m_last_step;
      issue_op.res_q   = m_last_step && (m_row_q == n_q);
      issue_op.res_g   = m_last_step && (m_row_q == n_plus1_q);
      issue_op.capture = m_first && m_last_step;
    end
  end

  // Stream state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      s_pend_q   <= 1'b0;
      s_timer_q  <= '0;
      s_step_q   <= '0;
      s_row_q    <= '0;
      m_active_q <= 1'b0;
      m_step_q   <= '0;
      m_col_q    <= '0;
      m_row_q    <= '0;
      a_pend_q   <= 1'b0;
      a_timer_q  <= '0;
    end else begin
      if (s_timer_q != '0) s_timer_q <= s_timer_q - 1'b1;
      if (a_timer_q != '0) a_timer_q <= a_timer_q - 1'b1;

      if (accept) begin
        active_q   <= 1'b1;
        m_active_q <= 1'b1;
        m_step_q   <= '0;
        m_col_q    <= IDX_W'(1);
        m_row_q    <= IDX_W'(1);
      end

      // Step 0 waits for the loaded pivot's reciprocal
      if (ld_root_q.ctl.valid && ld_root_q.ctl.pivot) begin
        s_pend_q  <= 1'b1;
        s_step_q  <= '0;
        s_row_q   <= IDX_W'(1);
        s_timer_q <= TIMER_W'(LOAD_TO_S - 2);
      end

      if (s_go) begin
        if (s_first) begin
          a_pend_q  <= 1'b1;
          a_timer_q <= TIMER_W'(S_TO_A - 1);
        end
        if (s_row_q == n_plus1_q) s_pend_q <= 1'b0;
        s_row_q <= s_row_q + 1'b1;
      end

      if (m_go) begin
        if (m_first) begin
          a_pend_q <= 1'b0;
          if (!m_last_step) begin
            s_pend_q  <= 1'b1;
            s_step_q  <= m_step_q + 1'b1;
            s_row_q   <= m_step_q + IDX_W'(2);
            s_timer_q <= TIMER_W'(PIVOT_TO_S - 1);
          end
        end
        if (m_row_q != n_plus1_q) begin
          m_row_q <= m_row_q + 1'b1;
        end else if (m_col_q != n_q) begin
          m_col_q <= m_col_q + 1'b1;
          m_row_q <= m_col_q + 1'b1;
        end else if (!m_last_step) begin
          m_step_q <= m_step_q + 1'b1;
          m_col_q  <= m_step_q + IDX_W'(2);
          m_row_q  <= m_step_q + IDX_W'(2);
        end else begin
          m_active_q <= 1'b0;
          active_q   <= 1'b0;
        end
      end
    end
  end

  // Issued operations in flight at the root
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q      <= '0;
      reserve_q <= 1'b0;
      for (int unsigned s = 1; s <= ST_WB; s++) line_q[s] <= '0;
    end else begin
      op_q      <= issue_op;
      reserve_q <= issue_op.capture;
      line_q[1] <= '{op: op_q, addr: row_base(op_q.row) + MAT_ADDR_W'(op_q.col)};
      for (int unsigned s = 2; s <= ST_WB; s++) line_q[s] <= line_q[s-1];
    end
  end

  assign reserve_o = reserve_q;
  assign reserve_tag_o = tag_q;
  assign reserve_lanes_o = lanes_q;
  assign done_o = line_q[ST_WB].op.valid && line_q[ST_WB].op.res_g;

  // Lane streams
  assign issue_o = '{
          valid: op_q.valid,
          scale: op_q.kind == OP_SCALE,
          diag: op_q.diag,
          col_addr: {op_q.bank, (op_q.kind == OP_SCALE) ? op_q.row : op_q.col},
          scaled_addr: {op_q.bank, op_q.row},
          capture: op_q.capture
      };

  assign cread_o = '{
          valid: line_q[ST_CREAD].op.valid && (line_q[ST_CREAD].op.kind != OP_SCALE),
          zero: line_q[ST_CREAD].op.zero_c,
          addr: line_q[ST_CREAD].addr
      };

  assign wb_o = '{
          valid: line_q[ST_WB].op.valid,
          to_scaled: line_q[ST_WB].op.kind == OP_SCALE,
          to_col:
          (
          line_q[ST_WB].op.kind == OP_NEXT
          ) && !
          line_q[ST_WB].op.res_q
          && !
          line_q[ST_WB].op.res_g,
          to_mat: line_q[ST_WB].op.kind == OP_REST,
          col_addr: {
            line_q[ST_WB].op.bank ^ (line_q[ST_WB].op.kind != OP_SCALE), line_q[ST_WB].op.row
          },
          mat_addr: line_q[ST_WB].addr,
          pivot: line_q[ST_WB].op.pivot,
          res_q: line_q[ST_WB].op.res_q,
          res_g: line_q[ST_WB].op.res_g
      };

  assign ref_o = ref_q;

  // Checks
  logic raw_in_flight;

  always_comb begin
    raw_in_flight = 1'b0;
    for (int unsigned s = ST_CREAD + 1; s <= ST_WB; s++) begin
      if (line_q[s].op.valid && (line_q[s].op.kind == OP_REST) &&
          (line_q[s].addr == line_q[ST_CREAD].addr)) begin
        raw_in_flight = 1'b1;
      end
    end
  end

  `FBK_ASSERT(a_no_raw, cread_o.valid && !cread_o.zero |-> !raw_in_flight)
  // The first step's column j + 1 runs beside the load, so its reads must
  // trail the loader's writes of that column
  `FBK_ASSERT(
      a_column1_loaded,
      cread_o.valid && line_q[ST_CREAD].op.step0 && line_q[ST_CREAD].op.kind == OP_NEXT |-> ld_done_q || ld_root_col_q > IDX_W'(1) || (ld_root_col_q == IDX_W'(1) && ld_root_row_q > line_q[ST_CREAD].op.row))
  `FBK_ASSERT(a_read_full_slot, dwin_rd_o |-> dwin_full_i[dwin_slot_o])
  `FBK_ASSERT(a_release_once, dwin_release_o != '0 |-> !released_q && $onehot(dwin_release_o))
  `FBK_ASSERT(a_released_before_next, accept && started_q |-> released_q)
  `FBK_ASSERT(a_cread_in_range, cread_o.valid |-> 32'(cread_o.addr) < MAT_ENTRIES)
  `FBK_ASSERT(a_wb_in_range, wb_o.valid && wb_o.to_mat |-> 32'(wb_o.mat_addr) < MAT_ENTRIES)
  `FBK_ASSERT(a_load_in_range, load_o.ctl.valid |-> 32'(load_o.ctl.addr) < MAT_ENTRIES)
  `FBK_ASSERT(a_rows_in_range, op_q.valid |-> op_q.row <= n_plus1_q && op_q.col <= n_q)
  `FBK_ASSERT(a_lanes_valid, accept |-> cmd_i.lanes >= 1 && 32'(cmd_i.lanes) <= LANES)
  `FBK_ASSERT(
      a_n_valid,
      accept |-> set_i[cmd_i.tag.bank].n >= N_W'(N_MIN) && set_i[cmd_i.tag.bank].n <= N_W'(N_MAX))
  `FBK_ASSERT(a_one_stream, !(s_go && m_go))
  `FBK_ASSERT(a_loader_free, accept |-> !ld_wait_q && !ld_run_q && !s_pend_q)
  `FBK_ASSERT_KNOWN(a_cmd_ready_known, cmd_ready_o)
  `FBK_ASSERT_KNOWN(a_dwin_rd_known, dwin_rd_o)
  `FBK_ASSERT_KNOWN(a_dwin_release_known, dwin_release_o)
  `FBK_COVER(c_raw_stall, m_active_q && m_hazard)

endmodule
