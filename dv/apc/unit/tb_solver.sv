// Unit testbench of the solver against the class model
module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import fbk_apc_unit_tb_pkg::*;

  localparam longint CYCLE_LIMIT = 40_000_000;
  localparam int STALL_LIMIT = 100_000;
  // Every unit leaves reset through a one-flop stage of its own, one edge after rst_ni rises, together
  // with the units that feed it. Work after a reset is offered in that first cycle.
  localparam int UNIT_RESET_LATENCY = 1;

  typedef enum int {
    WIN_SCENE,
    WIN_STAGE2,
    WIN_DOMINANT,
    WIN_CLAMP,
    WIN_BIG,
    WIN_TINY_LOADING
  } win_kind_e;

  // One batch: its command, the D window image it loads and the results it must give
  class solver_batch;
    int           id;
    win_kind_e    kind;
    apc_scene     scene;
    int           bank;
    solve_cmd_t   cmd;
    apc_calc::dwin_t w;
    solve_res_t   expected[$];
    int           got;
    int           clamps;
    int           sats;
    int           full_delay;
    longint       t_valid;
    longint       t_accept;
    longint       t_full;
    bit           full_at_accept;
    bit           ready_dropped;
    longint       t_first_read;
    longint       t_release;
    longint       t_first_res;
    longint       t_last_res;
    int           stalls;

    function string name();
      return $sformatf("batch %0d (%s, slot %0d, lanes %0d, %s, %s)", id, kind.name(), cmd.slot, cmd.lanes,
                       tag_str(cmd.tag), scene.name());
    endfunction

    // Batch image and expected results
    function void build(int id_i, apc_scene sc, int bank_i, win_kind_e kind_i, int b);
      bit col_sat[DWIN_COLS];
      int lanes;
      id = id_i;
      kind = kind_i;
      scene = sc;
      bank = bank_i;
      t_first_read = -1;
      t_accept = -1;
      cmd.tag = rand_tag();
      cmd.tag.bank = bank[0];
      if (kind == WIN_SCENE || kind == WIN_STAGE2 || kind == WIN_TINY_LOADING) begin
        if (b < 0) b = $urandom_range(0, sc.batches() - 1);
        if (kind == WIN_STAGE2) sc.calc.lag_window(sc.rho1, b, w, col_sat);
        else sc.calc.lag_window(sc.rho0, b, w, col_sat);
        lanes = sc.lanes_of(b);
        cmd.tag.batch = BATCH_W'(b);
      end else begin
        lanes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, LANES) : LANES;
        fill_random();
      end
      cmd.lanes = (LANE_W + 1)'(lanes);
      for (int p = 0; p < lanes; p++) begin
        solve_res_t r;
        fp_t q, rho;
        cfp_t g;
        bit clamp, sat;
        sc.calc.solve_cell(w, p, q, g, rho, clamp, sat);
        r.tag = cmd.tag;
        r.lane = LANE_W'(p);
        r.q = q;
        r.g = g;
        r.rho = rho;
        r.clamp = clamp;
        r.ovf = sat;
        r.last = (p == lanes - 1);
        clamps += clamp;
        sats += sat;
        expected.push_back(r);
      end
    endfunction

    // Hermitian windows: dominant diagonal, weak diagonal (clamps) or entries near MAX. Entries that
    // no cell uses carry junk, which the solver must not read into any cell.
    function void fill_random();
      int n, e_s2, e_diag, e_off;
      bit feeble[DWIN_COLS];
      n = scene.calc.n;
      e_s2 = int'(scene.calc.sigma2.exp) - int'(FP_BIAS);
      foreach (w[r, c]) w[r][c] = cfp_rand(-40, 40);
      e_diag = e_s2 + rand_range(1, 24);
      if (e_diag > 100) e_diag = 100;
      for (int c = 0; c < DWIN_COLS; c++) feeble[c] = (kind == WIN_CLAMP) && $urandom_range(0, 3) != 0;
      for (int c = 0; c < DWIN_COLS; c++) begin
        case (kind)
          WIN_BIG: begin
            w[0][c].re = fp_rand(126, 128);
            for (int d = 1; d < n; d++) w[d][c] = cfp_rand(120, 128);
          end
          WIN_CLAMP: begin
            if (feeble[c]) begin
              case ($urandom_range(0, 5))
                0: w[0][c].re = FP_ZERO;
                1: w[0][c].re = fp_rand(e_s2 - 30, e_s2 + 1, 1'b1);
                default: w[0][c].re = fp_rand(e_s2 - 1, e_s2 + 1);
              endcase
              for (int d = 1; d < n; d++) w[d][c] = cfp_rand(e_s2 + 2, e_s2 + 10);
            end else begin
              w[0][c].re = fp_rand(e_diag, e_diag);
              for (int d = 1; d < n; d++) w[d][c] = cfp_rand(e_diag - 40, e_diag - 6 - $clog2(n));
            end
          end
          default: begin
            w[0][c].re = fp_rand(e_diag, e_diag);
            e_off = e_diag - 3 - $clog2(n) - rand_range(0, 12);
            for (int d = 1; d < n; d++) w[d][c] = cfp_rand(e_off - 30, e_off);
          end
        endcase
        w[0][c].im = FP_ZERO;
        w[DWIN_ROW_Y][c].re = apc_fp::cvt(longint'(rand_sample()));
        w[DWIN_ROW_Y][c].im = apc_fp::cvt(longint'(rand_sample()));
        w[DWIN_ROW_RHO][c].re = ($urandom_range(0, 7) == 0) ? FP_ZERO : fp_rand(-30, 40);
        w[DWIN_ROW_RHO][c].im = FP_ZERO;
      end
    endfunction
  endclass

  typedef cfp_t [LANES-1:0] lane_row_t;

  // Both D window slots as the FIR engine holds them
  class dwin_store;
    cfp_t mem[2][DWIN_ROWS][DWIN_COLS];

    function void load(int s, const ref apc_calc::dwin_t w);
      foreach (w[r, c]) mem[s][r][c] = w[r][c];
    endfunction

    // a released slot holds junk until it is loaded again
    function void scrub(int s);
      for (int r = 0; r < DWIN_ROWS; r++)
        for (int c = 0; c < DWIN_COLS; c++) mem[s][r][c] = cfp_t'({$urandom, $urandom});
    endfunction

    function lane_row_t fetch(int s, int row, int off);
      lane_row_t v;
      for (int p = 0; p < LANES; p++)
        v[p] = (off + p < DWIN_COLS && row < DWIN_ROWS) ? mem[s][row][off+p] : cfp_t'({$urandom, $urandom});
      return v;
    endfunction

    static function lane_row_t junk();
      lane_row_t v;
      for (int p = 0; p < LANES; p++) v[p] = cfp_t'({$urandom, $urandom});
      return v;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  apc_set_t [1:0] set = '0;
  apc_taps_t [1:0] taps = '0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  solve_cmd_t cmd = '0;
  logic [1:0] dwin_full = '0;
  logic [1:0] dwin_release;
  logic dwin_rd;
  logic dwin_slot;
  logic [DWIN_ROW_W-1:0] dwin_row;
  logic [TAP_W-1:0] dwin_off;
  cfp_t [LANES-1:0] dwin_data = '0;
  logic res_valid;
  logic res_ready = 1'b0;
  solve_res_t res;
  logic idle;

  fbk_apc_solver dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .set_i          (set),
    .taps_i         (taps),
    .cmd_valid_i    (cmd_valid),
    .cmd_ready_o    (cmd_ready),
    .cmd_i          (cmd),
    .dwin_full_i    (dwin_full),
    .dwin_release_o (dwin_release),
    .dwin_rd_o      (dwin_rd),
    .dwin_slot_o    (dwin_slot),
    .dwin_row_o     (dwin_row),
    .dwin_off_o     (dwin_off),
    .dwin_data_i    (dwin_data),
    .res_valid_o    (res_valid),
    .res_ready_i    (res_ready),
    .res_o          (res),
    .idle_o         (idle)
  );

  // Testbench state
  solver_batch cmd_queue[$];
  solver_batch offered;
  int epoch = 0;
  int next_id = 0;
  int next_slot = 0;
  int ready_mode = 0;
  int full_delay_max = 0;
  longint last_progress = 0;
  apc_scene bank_scene[2];
  int bank_load[2] = '{0, 0};
  bit slot_owned[2] = '{0, 0};
  dwin_store slots = new();
  solver_batch unreleased[$];
  solver_batch pending[$];
  int batches_sent = 0;
  int batches_done = 0;
  int results_checked = 0;
  int clamps_seen = 0;
  int sats_seen = 0;
  int kinds_done[win_kind_e];
  int n_done[int];

  // Batch cycle count: sequencer distances and the cycle of the last update, counted from the
  // cycle that accepts the command
  localparam int RECIP_GROUP = 4;
  localparam int RESULT_DELAY = 22;

  class batch_clock;
    static function int load_entries(int n);
      return (n + 2) * (n + 3) / 2 - 3;
    endfunction

    static function int later_updates(int m);
      return (m - 2) * (m + 1) / 2;
    endfunction

    static function int max2(int a, int b);
      return (a > b) ? a : b;
    endfunction

    static function int batch_cycles(int n);
      int d_l, d_p, d_s, c_min, n_l, s0, a0, s1, r0, e0, a, m0, m1;
      d_l = RECIP_GROUP + FP_RECIP_LAT + 3;
      d_p = RECIP_GROUP + FP_RECIP_LAT + FP_CMAC_LAT + 4;
      d_s = FP_CMAC_LAT + 3;
      c_min = d_p + d_s;
      n_l = load_entries(n);
      m0 = n + 1;
      m1 = n;
      s0 = d_l;
      a0 = s0 + max2(m0, d_s);
      s1 = a0 + d_p;
      r0 = max2(a0 + m0, n_l);
      if (r0 <= s1 && s1 < r0 + later_updates(m0)) e0 = r0 + later_updates(m0) + m1;
      else if (s1 < r0 && r0 < s1 + m1) e0 = s1 + m1 + later_updates(m0);
      else e0 = r0 + later_updates(m0);
      a = max2(e0, s1 + max2(m1, d_s));
      for (int j = 2; j <= n - 1; j++) a += max2((n + 2 - j) + later_updates(n + 2 - j) + (n + 1 - j), c_min);
      return a + FP_CVT_LAT + 4;
    endfunction
  endclass


  function automatic void check_batch_table();
    int want[int];
    want = '{4: 211, 8: 432, 16: 1423, 32: 7767};
    foreach (want[n])
      check(batch_clock::batch_cycles(n) == want[n], $sformatf("T_batch(%0d) from the formula is %0d, the table gives %0d", n,
                                                  batch_clock::batch_cycles(n), want[n]));
  endfunction

  // Batch timing, from the cycle that accepts the command
  int verbose = 0;
  int timed_batches = 0;
  int timed_accepts = 0;
  solver_batch last_accepted;
  longint last_ready_low = 0;

  // Clock, cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT || (pending.size() != 0 && cycle - last_progress > STALL_LIMIT)) begin
      $error("watchdog: stuck at cycle %0d with %0d batches outstanding (first: %s, %0d results in)", cycle,
             pending.size(), pending.size() ? pending[0].name() : "-", pending.size() ? pending[0].got : 0);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $finish;
    end
  end

  // D window read port: the entry of column off + p to lane p, DWIN_RD_LAT cycles after the request.
  // Cycles without a returning read carry junk, to catch data taken at the wrong cycle.
  lane_row_t read_stage[DWIN_RD_LAT-1];

  always @(posedge clk) begin
    lane_row_t row;
    if (rst_n === 1'b1 && dwin_rd === 1'b1) row = slots.fetch(dwin_slot, dwin_row, dwin_off);
    else row = dwin_store::junk();
    read_stage[0] <= row;
    for (int i = 1; i < DWIN_RD_LAT - 1; i++) read_stage[i] <= read_stage[i-1];
    dwin_data <= read_stage[DWIN_RD_LAT-2];
  end

  // dwin_full from one process: each slot is full from the cycle full_from gives until its
  // release. Driven at the falling edge, after every process of the rising edge has run.
  longint full_from[2] = '{-1, -1};

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) dwin_full[s] <= (full_from[s] >= 0 && cycle >= full_from[s]);
  end

  // Read requests: only a full slot of an accepted batch, rows and offsets of its N
  always @(posedge clk) begin
    solver_batch owner;
    if (rst_n === 1'b1 && dwin_rd !== 1'b0) begin
      owner = null;
      foreach (unreleased[i]) if (unreleased[i].cmd.slot == dwin_slot) owner = unreleased[i];
      if (dwin_rd !== 1'b1 || $isunknown({dwin_slot, dwin_row, dwin_off})) begin
        check(1'b0, $sformatf("dwin read request unknown: rd %b slot %b row %b off %b", dwin_rd, dwin_slot,
                              dwin_row, dwin_off));
      end else if (dwin_full[dwin_slot] !== 1'b1 || owner == null) begin
        check(1'b0, $sformatf("dwin read of slot %0d (row %0d) that is %s", dwin_slot, dwin_row,
                              dwin_full[dwin_slot] ? "full but no accepted batch's" : "not full"));
      end else begin
        if (owner.t_first_read < 0) owner.t_first_read = cycle;
        if (!(int'(dwin_row) < owner.scene.calc.n || dwin_row == DWIN_ROW_Y || dwin_row == DWIN_ROW_RHO) ||
            int'(dwin_off) >= owner.scene.calc.n)
          check(1'b0, $sformatf("%s: read of row %0d offset %0d outside the window's rows and offsets",
                                owner.name(), dwin_row, dwin_off));
      end
    end
  end

  // Releases: one pulse per batch, for the slot of the oldest batch not yet released
  always @(posedge clk) begin
    solver_batch bt;
    if (rst_n === 1'b1) begin
      if ($isunknown(dwin_release)) check(1'b0, $sformatf("dwin_release unknown: %b", dwin_release));
      for (int s = 0; s < 2; s++) begin
        if (dwin_release[s] !== 1'b1) continue;
        if (unreleased.size() == 0 || unreleased[0].cmd.slot != s || dwin_full[s] !== 1'b1) begin
          check(1'b0, $sformatf("release of slot %0d with %s", s,
                                unreleased.size() ? $sformatf("%s first to release", unreleased[0].name()) :
                                                    "no batch outstanding"));
          continue;
        end
        bt = unreleased.pop_front();
        bt.t_release = cycle;
        if (bt.full_at_accept)
          check(cycle == bt.t_accept + batch_clock::load_entries(bt.scene.calc.n) + FP_CVT_LAT + 3,
                $sformatf("%s: released %0d cycles after its command, expected %0d", bt.name(), cycle - bt.t_accept,
                          batch_clock::load_entries(bt.scene.calc.n) + FP_CVT_LAT + 3));
        if (bt.t_first_read < 0) check(1'b0, $sformatf("%s: released without a read", bt.name()));
        else checks_passed++;
        full_from[s] = -1;
        slot_owned[s] = 1'b0;
        slots.scrub(s);
        last_progress = cycle;
      end
    end
  end

  // Results against the model, in order, each once
  logic res_held = 1'b0;
  solve_res_t res_prev;

  always @(posedge clk) begin
    solver_batch bt;
    solve_res_t exp;
    if (rst_n !== 1'b1) begin
      res_held = 1'b0;
    end else begin
      if ($isunknown(res_valid)) check(1'b0, "res_valid unknown");
      if (res_held && (res_valid !== 1'b1 || res !== res_prev))
        check(1'b0, $sformatf("result changed or dropped while held: valid %b, %p then %p", res_valid, res_prev,
                              res));
      res_held = (res_valid === 1'b1 && res_ready !== 1'b1);
      res_prev = res;
      if (pending.size() != 0 && res_valid === 1'b1 && res_ready !== 1'b1) pending[0].stalls++;
      if (pending.size() != 0 && pending[0].t_accept >= 0 && cycle >= pending[0].t_accept + 2 && idle !== 1'b0)
        check(1'b0, $sformatf("idle %b while %s is outstanding", idle, pending[0].name()));
      if (res_ready !== 1'b1) begin
        last_ready_low = cycle;
        foreach (pending[i]) if (pending[i].t_accept >= 0) pending[i].ready_dropped = 1'b1;
      end
      if (res_valid === 1'b1 && res_ready === 1'b1) begin
        if (pending.size() == 0) begin
          check(1'b0, $sformatf("result with no batch outstanding: %p", res));
        end else begin
          bt = pending[0];
          exp = bt.expected[bt.got];
          if (bt.got == 0) bt.t_first_res = cycle;
          if (bt.full_at_accept && !bt.ready_dropped) begin
            check(cycle == bt.t_accept + batch_clock::batch_cycles(bt.scene.calc.n) + RESULT_DELAY + bt.got,
                  $sformatf("%s lane %0d: taken %0d cycles after the command, expected T_batch(%0d) + %0d + %0d = %0d",
                            bt.name(), bt.got, cycle - bt.t_accept, bt.scene.calc.n, RESULT_DELAY, bt.got,
                            batch_clock::batch_cycles(bt.scene.calc.n) + RESULT_DELAY + bt.got));
            if (bt.got == 0) timed_batches++;
          end
          check(res === exp, $sformatf("%s lane %0d: seen %s, expected %s", bt.name(), bt.got, res_str(res),
                                       res_str(exp)));
          results_checked++;
          clamps_seen += res.clamp;
          sats_seen += res.ovf;
          bt.got++;
          last_progress = cycle;
          if (bt.got == bt.expected.size()) begin
            bt.t_last_res = cycle;
            void'(pending.pop_front());
            bank_load[bt.bank]--;
            batches_done++;
            kinds_done[bt.kind]++;
            n_done[bt.scene.calc.n]++;
            report_batch(bt);
          end
        end
      end
    end
  end

  function automatic string res_str(solve_res_t r);
    return $sformatf("{tag %s lane %0d q %s g %s rho %s clamp %b ovf %b last %b}", tag_str(r.tag), r.lane,
                     fp_str(r.q), cfp_str(r.g), fp_str(r.rho), r.clamp, r.ovf, r.last);
  endfunction


  function automatic void report_batch(solver_batch bt);
    if (verbose)
      info($sformatf("%s: accept %0d, full +%0d, first read +%0d, release +%0d, first result +%0d, last +%0d, %0d stalls",
                     bt.name(), bt.t_accept, bt.t_full - bt.t_accept, bt.t_first_read - bt.t_accept,
                     bt.t_release - bt.t_accept, bt.t_first_res - bt.t_accept, bt.t_last_res - bt.t_accept,
                     bt.stalls));
  endfunction

  // Result backpressure: 0 always ready, 1 random, 2 long stalls
  always @(posedge clk) begin
    case (ready_mode)
      0: res_ready <= 1'b1;
      1: res_ready <= $urandom_range(0, 1);
      default: begin
        if (res_ready) res_ready <= $urandom_range(0, 40) != 0;
        else res_ready <= $urandom_range(0, 200) == 0;
      end
    endcase
  end

  function automatic solver_batch new_batch(apc_scene sc, int bank, win_kind_e kind, int b = -1);
    solver_batch bt;
    bt = new();
    bt.build(next_id++, sc, bank, kind, b);
    return bt;
  endfunction

  // Bind a set to a bank once its batches are out
  task automatic bind_bank(int bank, apc_scene sc);
    int ep;
    ep = epoch;
    while (bank_load[bank] != 0) @(posedge clk);
    if (ep != epoch) return;
    set[bank] <= sc.set_word();
    taps[bank] <= sc.taps_word();
    bank_scene[bank] = sc;
    @(posedge clk);
  endtask

  // Command driver: claim a slot, load it, raise full after a random time and send the command
  task automatic issue(solver_batch bt, bit at_once = 1'b0);
    int s, ep;
    ep = epoch;
    s = next_slot;
    next_slot ^= 1;
    while (slot_owned[s]) begin
      @(posedge clk);
      if (ep != epoch) return;
    end
    slot_owned[s] = 1'b1;
    bt.cmd.slot = s[0];
    slots.load(s, bt.w);
    bank_load[bt.bank]++;
    bt.full_delay = (full_delay_max == 0 || at_once) ? 0 : $urandom_range(0, full_delay_max);
    bt.t_full = cycle + 1 + bt.full_delay;
    full_from[s] = bt.t_full;
    unreleased.push_back(bt);
    pending.push_back(bt);
    batches_sent++;
    cmd_queue.push_back(bt);
    while (bt.t_accept < 0 && ep == epoch) @(posedge clk);
  endtask

  // The edge that samples rst_n high after a reset
  longint release_cycle = 0;
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && rst_seen !== 1'b1) release_cycle = cycle;
    rst_seen <= rst_n;
  end

  // Command port, from one process: a command waits on the port until it is taken. Handshakes are
  // sampled here rather than in the tasks, because a task that resumes on a clock edge can see
  // the values after that edge in some simulators.

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      offered = null;
      cmd_valid <= 1'b0;
    end else begin
      if (offered != null && cmd_valid === 1'b1 && cmd_ready === 1'b1) begin
        offered.t_accept = cycle;
        offered.full_at_accept = (dwin_full[offered.cmd.slot] === 1'b1);
        offered.ready_dropped = (ready_mode != 0);
        accept_timing(offered);
        last_progress = cycle;
        offered = null;
      end
      if (offered == null && cmd_queue.size() != 0) begin
        offered = cmd_queue.pop_front();
        offered.t_valid = cycle + 1;
        cmd <= offered.cmd;
        cmd_valid <= 1'b1;
      end else if (offered == null) begin
        cmd <= solve_cmd_t'({$urandom, $urandom, $urandom});
        cmd_valid <= 1'b0;
      end
    end
  end

  // A command that waits with a full slot is accepted T_batch(N) after the one before, never earlier
  function automatic void accept_timing(solver_batch bt);
    solver_batch prev;
    int t;
    prev = last_accepted;
    last_accepted = bt;
    if (prev == null || prev.t_accept < 0) return;
    t = batch_clock::batch_cycles(prev.scene.calc.n);
    check(bt.t_accept >= prev.t_accept + t, $sformatf("%s accepted %0d cycles after the previous command, T_batch(%0d) = %0d",
                                                   bt.name(), bt.t_accept - prev.t_accept, prev.scene.calc.n, t));
    // exact only when no result waited since the previous command
    if (prev.full_at_accept && bt.t_valid <= prev.t_accept + t && bt.full_at_accept && bt.t_full <= prev.t_accept + t &&
        last_ready_low < prev.t_accept) begin
      check(bt.t_accept == prev.t_accept + t, $sformatf("%s waited and was accepted %0d cycles after the previous command, expected T_batch(%0d) = %0d",
                                                     bt.name(), bt.t_accept - prev.t_accept, prev.scene.calc.n, t));
      timed_accepts++;
    end
  endfunction

  task automatic wait_drained();
    while (pending.size() != 0 || unreleased.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    check(idle === 1'b1 && res_valid === 1'b0, $sformatf("not idle after the last batch: idle %b res_valid %b",
                                                         idle, res_valid));
  endtask

  // A scene for bank b at a given N, with its stage 0 run on the model
  function automatic apc_scene scene_for(int n, rec_kind_e rec = REC_TARGETS, int l = -1);
    apc_scene sc;
    if (l < 0) l = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 3 * LANES) : rand_range(LANES, 3 * LANES);
    sc = new_scene(n, l, taps_kind_e'($urandom_range(TAPS_RANDOM, TAPS_EXTREME)), rec);
    sc.run_mf();
    return sc;
  endfunction

  // The batches of one N: a scene batch (the last of the window when it is short), a dominant
  // window and now and then a clamp window
  task automatic batches_at(int n, int bank);
    apc_scene sc;
    solver_batch bt;
    int ep;
    ep = epoch;
    sc = scene_for(n);
    bind_bank(bank, sc);
    if (ep != epoch) return;
    bt = new_batch(sc, bank, WIN_SCENE, ($urandom_range(0, 1)) ? sc.batches() - 1 : -1);
    issue(bt);
    if (ep != epoch) return;
    bt = new_batch(sc, bank, WIN_DOMINANT);
    issue(bt);
    if (n % 4 == 1 && ep == epoch) begin
      sc.run_stage1();
      bt = new_batch(sc, bank, WIN_STAGE2);
      issue(bt);
    end
    if (n % 3 == 0 && ep == epoch) begin
      bt = new_batch(sc, bank, WIN_CLAMP);
      issue(bt);
    end
  endtask

  // Overflow: a loading of 2^-100 over an all-zero record, where q reaches E_s 2^100, and
  // entries near MAX
  task automatic overflow_batches(int bank);
    apc_scene sc;
    solver_batch bt;
    int n;
    n = rand_range(N_MIN, N_MAX);
    sc = new_scene(n, rand_range(1, 2 * LANES), TAPS_RANDOM, REC_ZERO);
    sc.calc.sigma2 = fp_pow2(-100);
    sc.run_mf();
    bind_bank(bank, sc);
    bt = new_batch(sc, bank, WIN_TINY_LOADING);
    check(bt.sats == bt.expected.size(), $sformatf("model: %s saturates on %0d of %0d lanes, expected all",
                                                 bt.name(), bt.sats, bt.expected.size()));
    issue(bt);
    bt = new_batch(sc, bank, WIN_BIG);
    issue(bt);
  endtask

  // Reset while batches are in flight, then a command and a full slot in the first cycle out of reset
  int reset_cycles;

  task automatic reset_in_traffic(int window);
    int ep;
    apc_scene sc;
    solver_batch bt;
    ep = epoch;
    fork
      begin
        while (ep == epoch) batches_at(rand_range(N_MIN, N_MAX), $urandom_range(0, 1));
      end
    join_none
    repeat ($urandom_range(window / 4, window)) @(posedge clk);
    epoch++;
    rst_n <= 1'b0;
    full_from = '{-1, -1};
    @(posedge clk);
    pending.delete();
    unreleased.delete();
    cmd_queue.delete();
    last_accepted = null;
    slot_owned = '{0, 0};
    bank_load = '{0, 0};
    next_slot = 0;
    batches_sent = batches_done;
    reset_cycles = $urandom_range(1, 4);
    repeat (reset_cycles) @(posedge clk);
    check(res_valid === 1'b0 && dwin_release === 2'b00 && dwin_rd === 1'b0,
          $sformatf("in reset: res_valid %b dwin_release %b dwin_rd %b", res_valid, dwin_release, dwin_rd));
    sc = scene_for(rand_range(N_MIN, N_MAX));
    set[0] <= sc.set_word();
    taps[0] <= sc.taps_word();
    bank_scene[0] = sc;
    bt = new_batch(sc, 0, WIN_SCENE);
    // queued before the release, so the port offers it as the unit leaves its reset stage
    fork
      issue(bt, 1'b1);
    join_none
    rst_n <= 1'b1;
    while (bt.t_accept < 0) @(posedge clk);
    info($sformatf("reset for %0d cycles, command offered %0d cycles after the release: %s", reset_cycles + 2,
                   bt.t_valid - release_cycle, bt.name()));
    check(bt.t_valid - release_cycle == UNIT_RESET_LATENCY,
          $sformatf("first command after reset offered %0d cycles after the release", bt.t_valid - release_cycle));
    bt = new_batch(sc, 0, WIN_DOMINANT);
    issue(bt);
    wait_drained();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "solver";
    void'($value$plusargs("VERBOSE=%d", verbose));
    checks_passed = 0;
    checks_failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(idle === 1'b1 && res_valid === 1'b0 && cmd_ready !== 1'bx,
          $sformatf("after reset: idle %b res_valid %b cmd_ready %b", idle, res_valid, cmd_ready));

    check_batch_table();
    case (test)
      "solver": begin
        // every N, both banks, slots full at once and fast results
        ready_mode = 0;
        full_delay_max = 0;
        for (int n = N_MIN; n <= N_MAX; n++) batches_at(n, n % 2);
        wait_drained();

        // every N again from the top, with withheld slots and random backpressure
        ready_mode = 1;
        full_delay_max = 400;
        for (int n = N_MAX; n >= N_MIN; n -= 1) batches_at(n, n % 2);
        wait_drained();

        // large and small N back to back, long result stalls
        ready_mode = 2;
        full_delay_max = 3000;
        for (int i = 0; i < 6; i++) batches_at((i % 2) ? N_MIN + $urandom_range(0, 3) : N_MAX - $urandom_range(0, 3),
                                              i % 2);
        wait_drained();

        // clamps and saturation
        ready_mode = 1;
        full_delay_max = 50;
        for (int i = 0; i < 6; i++) begin
          apc_scene sc;
          solver_batch bt;
          sc = scene_for(rand_range(N_MIN, N_MAX));
          // the smallest exponent of sigma^2, whose half is below the format
          if (i >= 4) sc.calc.sigma2 = fp_rand(-126, -126);
          bind_bank(i % 2, sc);
          bt = new_batch(sc, i % 2, WIN_CLAMP);
          issue(bt);
        end
        overflow_batches(0);
        overflow_batches(1);
        wait_drained();
        check(clamps_seen != 0 && sats_seen != 0, $sformatf("%0d clamped and %0d saturated cells, expected both",
                                                            clamps_seen, sats_seen));

        // random mix: kinds, N, banks, lanes, slot delays and backpressure
        for (int i = 0; i < 40; i++) begin
          apc_scene sc;
          solver_batch bt;
          win_kind_e kind;
          int bank;
          ready_mode = $urandom_range(0, 2);
          full_delay_max = ($urandom_range(0, 1)) ? 0 : $urandom_range(1, 500);
          bank = $urandom_range(0, 1);
          if (bank_scene[bank] == null || $urandom_range(0, 2) == 0) begin
            sc = scene_for(rand_range(N_MIN, N_MAX), rec_kind_e'($urandom_range(REC_TARGETS, REC_FULL)));
            bind_bank(bank, sc);
          end
          sc = bank_scene[bank];
          kind = win_kind_e'($urandom_range(WIN_SCENE, WIN_CLAMP));
          if (kind == WIN_STAGE2 && sc.rho1.size() == 0) sc.run_stage1();
          bt = new_batch(sc, bank, kind);
          issue(bt);
        end
        wait_drained();

        // reset in mid-batch
        ready_mode = 1;
        full_delay_max = 100;
        reset_in_traffic(3000);
      end
      "solver_reset": begin
        ready_mode = 1;
        full_delay_max = 100;
        for (int i = 0; i < 4; i++) reset_in_traffic(3000);
      end
      default: begin
        check(1'b0, $sformatf("unknown test %s", test));
      end
    endcase

    check(batches_done == batches_sent, $sformatf("%0d batches sent, %0d finished", batches_sent, batches_done));
    foreach (n_done[n]) if (verbose) info($sformatf("N %0d: %0d batches", n, n_done[n]));
    info($sformatf("%0d batches, %0d results, %0d clamped, %0d saturated", batches_done, results_checked,
                   clamps_seen, sats_seen));
    info($sformatf("result timing checked on %0d batches, back-to-back acceptance on %0d", timed_batches, timed_accepts));
    if (test == "solver")
      check(timed_batches != 0 && timed_accepts != 0, "no batch ran under the conditions of the cycle count");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end
endmodule
