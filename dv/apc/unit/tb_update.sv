// Unit testbench of the update unit against the class model
module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import fbk_apc_unit_tb_pkg::*;

  localparam longint CYCLE_LIMIT = 20_000_000;
  localparam int STALL_LIMIT = 50_000;
  // Every unit leaves reset through a one-flop stage of its own, one edge after rst_ni rises, together
  // with the units that feed it. Work after a reset is offered in that first cycle.
  localparam int UNIT_RESET_LATENCY = 1;
  // Cycles from the take of an item to its rho write, its counts and the done pulse of a written item,
  // and to its output on out_o with out_ready held high
  localparam int WRITE_LAT = 45;
  localparam int OUT_LAT = 26;

  typedef enum int {
    VAL_MODEL,
    VAL_RANDOM,
    VAL_HUGE
  } val_kind_e;

  // One input item with all it must give
  class upd_item;
    bit         from_mf;
    mf_res_t    mf;
    solve_res_t res;
    apc_tag_t   tag;
    bit         last;
    bit         has_out;
    est_out_t   out;
    bit         writes;
    int         buffer;
    int         pos;
    fp_t        rho;
    int         sat_count;
    bit         clamp;
    longint     t_take;
    int         job;

    function string name();
      return $sformatf("%s item %s %s %0d of job %0d", from_mf ? "MF" : "solver", tag_str(tag),
                       from_mf ? "pos" : "lane", from_mf ? int'(mf.pos) : int'(res.lane), job);
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  apc_set_t [1:0] set = '0;
  logic mf_valid = 1'b0;
  logic mf_ready;
  mf_res_t mf = '0;
  logic res_valid = 1'b0;
  logic res_ready;
  solve_res_t res = '0;
  logic rho_rd = 1'b0;
  logic rho_bank = 1'b0;
  logic [CTX_W-1:0] rho_ctx = '0;
  logic [K_W-1:0] rho_stage = '0;
  logic [EXT_W-1:0] rho_pos = '0;
  fp_t rho_data;
  logic out_valid;
  logic out_ready = 1'b0;
  est_out_t out;
  logic done_valid;
  apc_tag_t done_tag;
  logic [1:0] sat_inc;
  logic clamp_inc;
  logic idle;

  fbk_apc_update dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .set_i       (set),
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
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .out_o       (out),
    .done_valid_o(done_valid),
    .done_tag_o  (done_tag),
    .sat_inc_o   (sat_inc),
    .clamp_inc_o (clamp_inc),
    .idle_o      (idle)
  );

  // Testbench state
  int epoch = 0;
  int ready_mode = 0;
  int gap_pct = 0;
  int read_pct = 0;
  longint last_progress = 0;
  apc_scene bank_scene[2];
  int bank_jobs[2] = '{0, 0};
  int next_job = 0;
  upd_item mf_queue[$];
  upd_item res_queue[$];
  upd_item out_expected[$];
  upd_item done_write[$];
  upd_item done_out[$];
  upd_item write_pending[$];
  int sat_due[longint];
  int clamp_due[longint];
  fp_t shadow[NUM_CTX][2][EXT_MAX];
  bit shadow_known[NUM_CTX][2][EXT_MAX];
  int items_sent = 0;
  int items_taken = 0;
  int outputs_checked = 0;
  int dones_checked = 0;
  int reads_checked = 0;
  int sat_total = 0;
  int clamp_total = 0;
  int outputs_timed = 0;
  int verbose = 0;
  upd_item port_item[2];
  bit [NUM_CTX-1:0] ctx_written = '0;
  longint bank_bound_at[2] = '{0, 0};

  function automatic int outstanding();
    return mf_queue.size() + res_queue.size() + out_expected.size() + done_write.size() + done_out.size() +
           (port_item[0] != null) + (port_item[1] != null);
  endfunction

  // Clock, cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT || (outstanding() != 0 && cycle - last_progress > STALL_LIMIT)) begin
      $error("watchdog: stuck at cycle %0d with %0d inputs, %0d outputs and %0d done pulses outstanding", cycle,
             mf_queue.size() + res_queue.size(), out_expected.size(), done_write.size() + done_out.size());
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $finish;
    end
  end

  // Expected effects of an item, from the set of its bank
  function automatic void expect_item(upd_item it);
    apc_calc c;
    cfp_t x, o;
    fp_t rho_new;
    bit sat;
    int index, first;
    c = bank_scene[it.tag.bank].calc;
    first = c.n - 1;
    it.has_out = 1'b0;
    it.writes = 1'b0;
    it.clamp = 1'b0;
    if (it.from_mf) begin
      it.sat_count = it.mf.ovf;
      index = int'(it.mf.pos) - first;
      if (c.k > 0) begin
        c.estimate_mf(it.mf.x, rho_new, o, sat);
        it.writes = 1'b1;
        it.buffer = 0;
        it.pos = it.mf.pos;
        it.rho = rho_new;
        it.sat_count += sat;
      end else if (index >= 0 && index < c.l) begin
        c.estimate_mf(it.mf.x, rho_new, o, sat);
        it.has_out = 1'b1;
        it.out.x = o;
        it.out.ovf = it.mf.ovf | sat;
        it.sat_count += sat;
      end
    end else begin
      index = LANES * int'(it.res.tag.batch) + int'(it.res.lane);
      it.sat_count = it.res.ovf;
      it.clamp = it.res.clamp;
      c.estimate(it.res.tag.stage, it.res.q, it.res.g, it.res.rho, x, rho_new, o, sat);
      it.sat_count += sat;
      if (int'(it.res.tag.stage) < c.k) begin
        it.writes = 1'b1;
        it.buffer = it.res.tag.stage % 2;
        it.pos = index + first;
        it.rho = rho_new;
      end else begin
        it.has_out = 1'b1;
        it.out.x = o;
        it.out.ovf = it.res.ovf | sat;
      end
    end
    if (it.has_out) begin
      it.out.tag = it.tag;
      it.out.index = L_W'(index);
      it.out.last = (index == c.l - 1);
    end
  endfunction

  // Takes: one item a cycle at most, effects scheduled in take order
  function automatic void take(upd_item it);
    it.t_take = cycle;
    items_taken++;
    last_progress = cycle;
    expect_item(it);
    if (it.has_out) out_expected.push_back(it);
    if (it.writes) write_pending.push_back(it);
    if (it.last) begin
      if (it.writes) done_write.push_back(it);
      else done_out.push_back(it);
    end
    if (it.sat_count != 0) sat_due[cycle + WRITE_LAT] = it.sat_count;
    if (it.clamp) clamp_due[cycle + WRITE_LAT] = 1;
  endfunction

  // Round robin: of two valid inputs the one not taken last wins, and with egress running freely
  // a lone valid input is taken at once
  int last_source = -1;
  longint free_since = 0;

  always @(posedge clk) begin
    bit mf_take, res_take;
    if (rst_n !== 1'b1) begin
      last_source = -1;
    end else begin
      if ($isunknown({mf_ready, res_ready})) check(1'b0, $sformatf("ready unknown: mf %b res %b", mf_ready, res_ready));
      mf_take = (mf_valid === 1'b1 && mf_ready === 1'b1);
      res_take = (res_valid === 1'b1 && res_ready === 1'b1);
      if (mf_take && res_take) check(1'b0, "both inputs taken in one cycle");
      if (mf_valid === 1'b1 && res_valid === 1'b1 && (mf_take || res_take) && last_source >= 0)
        check((mf_take ? 0 : 1) != last_source, $sformatf("%s input taken twice in a row while both were valid",
                                                          mf_take ? "MF" : "solver"));
      if (ready_mode != 0 || out_ready !== 1'b1) free_since = cycle + 64;
      if (cycle > free_since && (mf_valid === 1'b1) != (res_valid === 1'b1))
        check(mf_take || res_take, $sformatf("lone valid input not taken with egress free: mf %b/%b res %b/%b",
                                             mf_valid, mf_ready, res_valid, res_ready));
      if (mf_take) last_source = 0;
      if (res_take) last_source = 1;
    end
  end

  // Input drivers, one process a port: valid held until taken, random gaps. Handshakes are sampled
  // here rather than in tasks, because a task that resumes on a clock edge can see the values after
  // that edge in some simulators.
  always @(posedge clk) begin
    upd_item it;
    if (rst_n !== 1'b1) begin
      port_item[0] = null;
      mf_valid <= 1'b0;
    end else if (!(mf_valid === 1'b1 && mf_ready !== 1'b1)) begin
      if (mf_valid === 1'b1) take(port_item[0]);
      it = null;
      if (mf_queue.size() != 0 && $urandom_range(0, 99) >= gap_pct) it = mf_queue.pop_front();
      port_item[0] = it;
      mf_valid <= (it != null);
      mf <= (it != null) ? it.mf : mf_res_t'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  always @(posedge clk) begin
    upd_item it;
    if (rst_n !== 1'b1) begin
      port_item[1] = null;
      res_valid <= 1'b0;
    end else if (!(res_valid === 1'b1 && res_ready !== 1'b1)) begin
      if (res_valid === 1'b1) take(port_item[1]);
      it = null;
      if (res_queue.size() != 0 && $urandom_range(0, 99) >= gap_pct) it = res_queue.pop_front();
      port_item[1] = it;
      res_valid <= (it != null);
      res <= (it != null) ? it.res : solve_res_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
  end

  // Outputs in take order, each once, bit-exact
  logic out_held = 1'b0;
  est_out_t out_prev;

  always @(posedge clk) begin
    upd_item it;
    if (rst_n !== 1'b1) begin
      out_held = 1'b0;
    end else begin
      if ($isunknown(out_valid)) check(1'b0, "out_valid unknown");
      if (out_held && (out_valid !== 1'b1 || out !== out_prev))
        check(1'b0, $sformatf("output changed or dropped while held: %p then %p", out_prev, out));
      out_held = (out_valid === 1'b1 && out_ready !== 1'b1);
      out_prev = out;
      if (out_valid === 1'b1 && out_ready === 1'b1) begin
        if (out_expected.size() == 0) begin
          check(1'b0, $sformatf("output with none expected: %s", out_str(out)));
        end else begin
          it = out_expected.pop_front();
          check(out === it.out, $sformatf("%s: seen %s, expected %s", it.name(), out_str(out), out_str(it.out)));
          outputs_checked++;
          last_progress = cycle;
          if (ready_mode == 0 && !it.last) begin
            check(cycle - it.t_take == OUT_LAT, $sformatf("%s: output %0d cycles after its take, expected %0d",
                                                         it.name(), cycle - it.t_take, OUT_LAT));
            outputs_timed++;
          end
        end
      end
    end
  end

  function automatic string out_str(est_out_t o);
    return $sformatf("{tag %s index %0d x %s ovf %b last %b}", tag_str(o.tag), o.index, cfp_str(o.x), o.ovf, o.last);
  endfunction

  // Done pulses: written items in take order at their write, output items after their last output
  always @(posedge clk) begin
    upd_item it;
    if (rst_n === 1'b1) begin
      if ($isunknown(done_valid)) check(1'b0, "done_valid unknown");
      if (done_valid === 1'b1) begin
        if (done_write.size() != 0 && done_write[0].tag === done_tag && cycle == done_write[0].t_take + WRITE_LAT) begin
          it = done_write.pop_front();
          checks_passed++;
          bank_jobs[it.tag.bank]--;
        end else if (done_out.size() != 0 && done_out[0].tag === done_tag &&
                     (out_expected.size() == 0 || out_expected[0].t_take > done_out[0].t_take)) begin
          it = done_out.pop_front();
          checks_passed++;
          bank_jobs[it.tag.bank]--;
        end else begin
          check(1'b0, $sformatf("done pulse for %s, expected %s", tag_str(done_tag),
                                done_write.size() ? $sformatf("%s at cycle %0d", done_write[0].name(),
                                                              done_write[0].t_take + WRITE_LAT) :
                                done_out.size() ? $sformatf("%s after its outputs", done_out[0].name()) : "none"));
        end
        dones_checked++;
        last_progress = cycle;
      end
      if (done_write.size() != 0 && cycle > done_write[0].t_take + WRITE_LAT)
        check(1'b0, $sformatf("no done pulse for %s at cycle %0d", done_write[0].name(),
                              done_write[0].t_take + WRITE_LAT));
      if (done_write.size() != 0 && cycle > done_write[0].t_take + WRITE_LAT) void'(done_write.pop_front());
    end
  end

  // Counts: each item's saturation and clamp in its write cycle
  always @(posedge clk) begin
    int want_sat, want_clamp;
    if (rst_n === 1'b1) begin
      want_sat = sat_due.exists(cycle) ? sat_due[cycle] : 0;
      want_clamp = clamp_due.exists(cycle) ? clamp_due[cycle] : 0;
      if (sat_due.exists(cycle)) sat_due.delete(cycle);
      if (clamp_due.exists(cycle)) clamp_due.delete(cycle);
      if ($isunknown({sat_inc, clamp_inc})) begin
        check(1'b0, $sformatf("counts unknown: sat_inc %b clamp_inc %b", sat_inc, clamp_inc));
      end else begin
        if (int'(sat_inc) != want_sat || int'(clamp_inc) != want_clamp)
          check(1'b0, $sformatf("sat_inc %0d clamp_inc %0d, expected %0d and %0d", sat_inc, clamp_inc, want_sat,
                                want_clamp));
        sat_total += sat_inc;
        clamp_total += clamp_inc;
      end
    end
  end

  // Estimate RAM: writes land in their write cycle, and a read requested in cycle t sees the
  // writes of cycle t + 1 and before. Data returns RHO_RD_LAT cycles after the request.
  typedef struct {
    bit  valid;
    bit  known;
    fp_t word;
    int  ctx;
    int  buffer;
    int  pos;
  } read_t;

  read_t read_line[$];

  function automatic int buffer_of(int bank, int stage, int pos);
    apc_calc c;
    c = bank_scene[bank].calc;
    return (pos >= c.n - 1 && pos < c.n - 1 + c.l) ? stage % 2 : 0;
  endfunction

  always @(posedge clk) begin
    read_t rd, back;
    upd_item it;
    if (rst_n !== 1'b1) begin
      read_line.delete();
    end else begin
      while (write_pending.size() != 0 && write_pending[0].t_take + WRITE_LAT <= cycle + 1) begin
        it = write_pending.pop_front();
        shadow[it.tag.ctx][it.buffer][it.pos] = it.rho;
        shadow_known[it.tag.ctx][it.buffer][it.pos] = 1'b1;
      end
      rd.valid = (rho_rd === 1'b1);
      if (rd.valid) begin
        rd.ctx = rho_ctx;
        rd.pos = rho_pos;
        rd.buffer = buffer_of(rho_bank, rho_stage, rho_pos);
        // a stray read next to a new set of its bank may see either set's window
        rd.known = (rd.pos < EXT_MAX) && shadow_known[rd.ctx][rd.buffer][rd.pos] &&
                   cycle > bank_bound_at[rho_bank] + 2;
        rd.word = rd.known ? shadow[rd.ctx][rd.buffer][rd.pos] : FP_ZERO;
      end
      read_line.push_back(rd);
      if (read_line.size() > RHO_RD_LAT) begin
        back = read_line.pop_front();
        if (back.valid && back.known) begin
          check(rho_data === back.word, $sformatf("rho read of ctx %0d buffer %0d pos %0d: seen %s, expected %s",
                                                  back.ctx, back.buffer, back.pos, fp_str(rho_data),
                                                  fp_str(back.word)));
          reads_checked++;
        end
      end
    end
  end

  // rho port, from one process: sweep requests first, otherwise random reads beside the traffic
  typedef struct {
    int bank;
    int ctx;
    int stage;
    int pos;
  } rho_req_t;

  rho_req_t sweep_queue[$];

  always @(posedge clk) begin
    rho_req_t r;
    if (rst_n === 1'b1 && sweep_queue.size() != 0) begin
      r = sweep_queue.pop_front();
    end else if (rst_n === 1'b1 && read_pct != 0 && $urandom_range(0, 99) < read_pct && bank_scene[0] != null &&
                 bank_scene[1] != null) begin
      r.bank = $urandom_range(0, 1);
      r.ctx = $urandom_range(0, NUM_CTX - 1);
      r.stage = $urandom_range(0, K_MAX);
      r.pos = $urandom_range(0, EXT_MAX - 1);
    end else begin
      r.bank = -1;
    end
    rho_rd <= (r.bank >= 0);
    if (r.bank >= 0) begin
      rho_bank <= r.bank[0];
      rho_ctx <= CTX_W'(r.ctx);
      rho_stage <= K_W'(r.stage);
      rho_pos <= EXT_W'(r.pos);
    end
  end

  // Read every position of the contexts written since the last sweep, at every stage
  task automatic read_sweep(int bank);
    int ext;
    ext = bank_scene[bank].ext_len();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!ctx_written[ctx]) continue;
      for (int stage = 0; stage <= K_MAX; stage++)
        for (int pos = 0; pos < ext; pos++) sweep_queue.push_back('{bank, ctx, stage, pos});
    end
    while (sweep_queue.size() != 0) @(posedge clk);
    repeat (RHO_RD_LAT + 2) @(posedge clk);
  endtask

  // Output backpressure: 0 always ready, 1 random, 2 long stalls
  always @(posedge clk) begin
    case (ready_mode)
      0: out_ready <= 1'b1;
      1: out_ready <= $urandom_range(0, 1);
      default: begin
        if (out_ready) out_ready <= $urandom_range(0, 60) != 0;
        else out_ready <= $urandom_range(0, 800) == 0;
      end
    endcase
  end

  // Stimulus values
  function automatic cfp_t value_x(val_kind_e kind, apc_scene sc, int pos);
    case (kind)
      VAL_MODEL: return sc.x0[pos];
      VAL_HUGE: return ($urandom_range(0, 1)) ? cfp_rand(60, 128) : cfp_rand(-60, 60);
      default: return ($urandom_range(0, 15) == 0) ? cfp_t'('0) : cfp_rand(-30, 30);
    endcase
  endfunction

  function automatic fp_t value_q(val_kind_e kind);
    case (kind)
      VAL_HUGE: return ($urandom_range(0, 3) == 0) ? FP_ZERO : fp_rand(-126, 128);
      default: return ($urandom_range(0, 31) == 0) ? FP_ZERO : fp_rand(-40, 40);
    endcase
  endfunction

  // A channel's work: the matched filter of every position, then the batches of stages 1 .. K
  task automatic channel_job(int bank, int ctx, val_kind_e kind);
    apc_scene sc;
    apc_tag_t tag;
    upd_item it;
    int ep, ext, nb, lanes;
    ep = epoch;
    sc = bank_scene[bank];
    ext = sc.ext_len();
    ctx_written[ctx] = 1'b1;
    nb = sc.batches();
    if (kind == VAL_MODEL && sc.x0.size() != ext) sc.run_mf();
    tag = rand_tag();
    tag.bank = bank[0];
    tag.ctx = CTX_W'(ctx);
    tag.stage = '0;
    bank_jobs[bank]++;
    for (int pos = 0; pos < ext; pos++) begin
      it = new();
      it.from_mf = 1'b1;
      it.job = next_job;
      it.tag = tag;
      it.mf.tag = tag;
      it.mf.pos = EXT_W'(pos);
      it.mf.x = value_x(kind, sc, pos);
      it.mf.ovf = ($urandom_range(0, 63) == 0);
      it.mf.last = (pos == ext - 1);
      it.last = it.mf.last;
      mf_queue.push_back(it);
      items_sent++;
    end
    next_job++;
    for (int stage = 1; stage <= sc.calc.k; stage++) begin
      for (int b = 0; b < nb; b++) begin
        apc_calc::dwin_t w;
        bit col_sat[DWIN_COLS];
        if (ep != epoch) return;
        // a batch at a time behind the previous stage, as the solver would send them
        while (res_queue.size() > 2 * LANES) @(posedge clk);
        if (ep != epoch) return;
        tag.stage = K_W'(stage);
        tag.batch = BATCH_W'(b);
        lanes = sc.lanes_of(b);
        if (kind == VAL_MODEL) sc.calc.lag_window(sc.rho0, b, w, col_sat);
        bank_jobs[bank]++;
        for (int p = 0; p < lanes; p++) begin
          it = new();
          it.from_mf = 1'b0;
          it.job = next_job;
          it.tag = tag;
          it.res.tag = tag;
          it.res.lane = LANE_W'(p);
          if (kind == VAL_MODEL) begin
            bit clamp, sat;
            sc.calc.solve_cell(w, p, it.res.q, it.res.g, it.res.rho, clamp, sat);
            it.res.clamp = clamp;
            it.res.ovf = sat;
          end else begin
            it.res.q = value_q(kind);
            it.res.g = value_x(kind, sc, 0);
            it.res.rho = ($urandom_range(0, 15) == 0) ? FP_ZERO : fp_rand(-40, (kind == VAL_HUGE) ? 128 : 40);
            it.res.clamp = ($urandom_range(0, 7) == 0);
            it.res.ovf = ($urandom_range(0, 31) == 0);
          end
          it.res.last = (p == lanes - 1);
          it.last = it.res.last;
          res_queue.push_back(it);
          items_sent++;
        end
        next_job++;
      end
    end
  endtask

  // Bind a new set to a bank once its jobs are done
  task automatic bind_bank(int bank, int k, bit alpha_half, bit gc, int l = -1);
    apc_scene sc;
    int ep;
    ep = epoch;
    while (bank_jobs[bank] != 0 || mf_queue.size() != 0 || res_queue.size() != 0 || port_item[0] != null ||
           port_item[1] != null)
      @(posedge clk);
    if (ep != epoch) return;
    if (l < 0) l = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 40) : $urandom_range(1, 150);
    sc = new_scene(rand_range(N_MIN, N_MAX), l, taps_kind_e'($urandom_range(TAPS_RANDOM, TAPS_EXTREME)),
                   REC_TARGETS);
    sc.calc.k = k;
    sc.calc.alpha_half = alpha_half;
    sc.calc.gc = gc;
    sc.calc.derive();
    sc.run_mf();
    bank_scene[bank] = sc;
    bank_bound_at[bank] = cycle;
    set[bank] <= sc.set_word();
    @(posedge clk);
  endtask

  task automatic wait_drained();
    while (outstanding() != 0 || write_pending.size() != 0) @(posedge clk);
    repeat (WRITE_LAT + 4) @(posedge clk);
    check(idle === 1'b1 && out_valid === 1'b0 && sat_due.size() == 0,
          $sformatf("not idle after the last item: idle %b out_valid %b, %0d counts due", idle, out_valid,
                    sat_due.size()));
  endtask

  function automatic void forget_shadow();
    foreach (shadow_known[c, b, p]) shadow_known[c][b][p] = 1'b0;
  endfunction

  // Reset while items are in flight, then an item in the first cycle out of reset
  task automatic reset_in_traffic(int window);
    int ep;
    ep = epoch;
    bind_bank(0, $urandom_range(1, K_MAX), $urandom_range(0, 1), $urandom_range(0, 1));
    bind_bank(1, $urandom_range(0, K_MAX), $urandom_range(0, 1), $urandom_range(0, 1));
    fork
      channel_job(0, 2, VAL_RANDOM);
      channel_job(1, 5, VAL_MODEL);
    join_none
    repeat ($urandom_range(window / 4, window)) @(posedge clk);
    epoch++;
    rst_n <= 1'b0;
    @(posedge clk);
    mf_queue.delete();
    res_queue.delete();
    port_item[0] = null;
    port_item[1] = null;
    out_expected.delete();
    done_write.delete();
    done_out.delete();
    write_pending.delete();
    sat_due.delete();
    clamp_due.delete();
    sweep_queue.delete();
    bank_jobs = '{0, 0};
    items_sent = items_taken;
    forget_shadow();
    repeat ($urandom_range(1, 4)) @(posedge clk);
    check(out_valid === 1'b0 && done_valid === 1'b0, $sformatf("in reset: out_valid %b done_valid %b", out_valid,
                                                              done_valid));
    // the driver sees the release one edge later and puts the first item on the port then
    gap_pct = 0;
    fork
      channel_job(0, $urandom_range(0, NUM_CTX - 1), VAL_MODEL);
    join_none
    rst_n <= 1'b1;
    @(posedge clk);
    wait_drained();
    read_sweep(0);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "update";
    void'($value$plusargs("VERBOSE=%d", verbose));
    checks_passed = 0;
    checks_failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(idle === 1'b1 && out_valid === 1'b0 && done_valid === 1'b0,
          $sformatf("after reset: idle %b out_valid %b done_valid %b", idle, out_valid, done_valid));

    case (test)
      "update": begin
        // every K, alpha and GC, one channel at a time, fast egress and no gaps
        ready_mode = 0;
        gap_pct = 0;
        for (int cfg = 0; cfg < 16; cfg++) begin
          bind_bank(cfg % 2, cfg / 4, cfg[0], cfg[1]);
          channel_job(cfg % 2, cfg % NUM_CTX, (cfg % 3 == 0) ? VAL_RANDOM : VAL_MODEL);
          wait_drained();
          read_sweep(cfg % 2);
          ctx_written = '0;
        end

        // two channels at once on both banks and contexts, random gaps, egress and reads
        ready_mode = 1;
        gap_pct = 30;
        read_pct = 20;
        for (int i = 0; i < 16; i++) begin
          bind_bank(0, $urandom_range(0, K_MAX), $urandom_range(0, 1), $urandom_range(0, 1));
          bind_bank(1, $urandom_range(0, K_MAX), $urandom_range(0, 1), $urandom_range(0, 1));
          fork
            channel_job(0, i % NUM_CTX, val_kind_e'($urandom_range(VAL_MODEL, VAL_RANDOM)));
            channel_job(1, (i + 3) % NUM_CTX, val_kind_e'($urandom_range(VAL_MODEL, VAL_RANDOM)));
          join
          wait_drained();
        end
        read_pct = 0;
        read_sweep(0);
        read_sweep(1);
        ctx_written = '0;

        // saturation and long egress stalls
        ready_mode = 2;
        gap_pct = 5;
        read_pct = 5;
        for (int i = 0; i < 10; i++) begin
          bind_bank(i % 2, $urandom_range(0, K_MAX), $urandom_range(0, 1), $urandom_range(0, 1), rand_range(40, 200));
          channel_job(i % 2, $urandom_range(0, NUM_CTX - 1), VAL_HUGE);
        end
        wait_drained();
        read_pct = 0;
        read_sweep(0);

        // the longest window
        ready_mode = 1;
        gap_pct = 0;
        bind_bank(1, K_MAX, $urandom_range(0, 1), $urandom_range(0, 1), L_MAX);
        channel_job(1, $urandom_range(0, NUM_CTX - 1), VAL_RANDOM);
        wait_drained();

        ready_mode = 1;
        gap_pct = 10;
        reset_in_traffic(3000);
      end
      "update_reset": begin
        ready_mode = 1;
        gap_pct = 10;
        for (int i = 0; i < 4; i++) reset_in_traffic(3000);
      end
      default: begin
        check(1'b0, $sformatf("unknown test %s", test));
      end
    endcase

    check(items_taken == items_sent, $sformatf("%0d items sent, %0d taken", items_sent, items_taken));
    info($sformatf("%0d items, %0d outputs (%0d timed), %0d done pulses, %0d rho reads, sat_inc %0d, clamp_inc %0d",
                   items_taken, outputs_checked, outputs_timed, dones_checked, reads_checked, sat_total, clamp_total));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end
endmodule
