// Unit testbench of the scheduler against stand-ins of the FIR engine, the
// solver and the update unit, and of its budget calculator against the
// closed formula of the specification
`timescale 1ns / 1ps

module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_sched_pkg::*;

  localparam int unsigned NUM_PRIS = 40;
  localparam int unsigned BUDGET_POINTS = 600;
  localparam int unsigned TIMEOUT = 3_000_000;

  logic clk;
  logic rst_n;

  apc_set_t [1:0] set;
  logic close_valid;
  logic close_bank;
  logic [1:0] bank_release;
  logic processing;
  logic job_valid;
  logic job_ready;
  fir_job_t job;
  logic cmd_valid;
  logic cmd_ready;
  solve_cmd_t cmd;
  logic done_valid;
  apc_tag_t done_tag;
  logic budget_req;
  apc_set_t budget_set;
  logic budget_done;
  logic [23:0] budget_need;

  int unsigned checks_passed;
  int unsigned checks_failed;
  longint cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 40) $error("[cycle %0d] %s", cycle, what);
    end
  endfunction

  fbk_apc_sched dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .set_i         (set),
      .close_valid_i (close_valid),
      .close_bank_i  (close_bank),
      .bank_release_o(bank_release),
      .processing_o  (processing),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_o         (job),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .done_valid_i  (done_valid),
      .done_tag_i    (done_tag),
      .budget_req_i  (budget_req),
      .budget_set_i  (budget_set),
      .budget_done_o (budget_done),
      .budget_need_o (budget_need)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reference formula of the compute need
  function automatic int batch_cycles(int n);
    int m0, m1, n_load, s1, a, r0, e0, u0, step;
    m0 = n + 1;
    m1 = n;
    n_load = (n + 2) * (n + 3) / 2 - 3;
    a = 21 + ((m0 > 18) ? m0 : 18);
    s1 = a + 37;
    r0 = (a + m0 > n_load) ? a + m0 : n_load;
    u0 = (m0 - 2) * (m0 + 1) / 2;
    if (r0 <= s1 && s1 < r0 + u0) e0 = r0 + u0 + m1;
    else if (s1 < r0 && r0 < s1 + m1) e0 = s1 + m1 + u0;
    else e0 = r0 + u0;
    a = (e0 > s1 + ((m1 > 18) ? m1 : 18)) ? e0 : s1 + ((m1 > 18) ? m1 : 18);
    for (int j = 2; j < n; j++) begin
      step = (n + 2 - j) + (n - j) * (n + 3 - j) / 2 + (n + 1 - j);
      a += (step > 55) ? step : 55;
    end
    return a + 7;
  endfunction

  function automatic int lag_cycles(int n);
    int w;
    w = 0;
    for (int d = 0; d < n; d++) w += ((31 + n - d + 7) / 8) * (n - d + ((d == 0) ? 1 : 0));
    return 2 * n + 54 + w;
  endfunction

  function automatic longint need_ref(int n, int k, int l, int nch);
    int taps, groups, t_mf, r_mf, nb, lanes, p, g, d, w_mf, w_st;
    longint total;
    taps   = (n > 8) ? n : 8;
    groups = (l + 2 * (n - 1) + 7) / 8;
    t_mf   = (taps - 8) * groups + l + 2 * n + 31;
    r_mf   = 9 + taps * groups;
    if (k == 0) begin
      total = longint'(nch - 1) * r_mf + t_mf + 16 + 26 + 4 + 16;
    end else begin
      nb = (l + 31) / 32;
      lanes = l - 32 * (nb - 1);
      p = batch_cycles(n);
      g = lag_cycles(n);
      w_mf = 2 * n + t_mf + 78 + ((nb > 1) ? g - 2 * p : -p);
      if (w_mf < 0) w_mf = 0;
      d = (nb > 1) ? nch * nb - 1 : nch;
      w_st = p + g + 22 + 64 + 44 - d * p;
      if (w_st < 0) w_st = 0;
      total = longint'(k) * nch * nb * p + t_mf + g + lanes + 16 + 45 + 21 + 26 + 4 + 16 +
          longint'(nch - 1) * w_mf + longint'(k - 1) * w_st;
    end
    return (total > 24'hFF_FFFF) ? 24'hFF_FFFF : total;
  endfunction

  // Stand-ins: FIR engine with two D-window slots, solver, update unit
  typedef struct {
    longint   due;
    apc_tag_t tag;
  } event_t;

  logic [1:0] slot_full;
  fir_job_t fir_q[$];
  longint fir_busy_until;
  logic fir_active;
  fir_job_t fir_cur;
  solve_cmd_t solve_q[$];
  logic solve_active;
  logic cmd_coin;
  logic solve_loaded;
  solve_cmd_t solve_cur;
  longint solve_until;
  event_t mf_done_q[$];
  event_t batch_done_q[$];
  logic done_pick_mf;

  // Expected work of the PRI in processing
  fir_job_t exp_jobs[$];
  fir_job_t exp_lags[$];
  int unsigned done_seen[NUM_CH][K_MAX+1];
  int unsigned items_total;
  int unsigned items_done;
  int unsigned jobs_issued;
  logic last_slot;
  logic pri_bank_q[$];
  apc_set_t pri_set_q[$];
  int unsigned pris_closed;
  int unsigned pris_released;
  longint last_done_cycle;
  logic [1:0] bank_owned;

  function automatic void plan_pri(logic bank, apc_set_t s);
    fir_job_t j;
    int nb;
    nb = (int'(s.l) + 31) / 32;
    exp_jobs.delete();
    exp_lags.delete();
    for (int c = 0; c < NUM_CH; c++) for (int st = 0; st <= K_MAX; st++) done_seen[c][st] = 0;
    if (s.k == 0) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!s.chmask[c]) continue;
        j = '0;
        j.kind = FIR_MF;
        j.tag.bank = bank;
        j.tag.ctx = CTX_W'(c);
        j.tag.ch = CH_W'(c);
        exp_jobs.push_back(j);
      end
    end else begin
      for (int st = 1; st <= int'(s.k); st++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          if (!s.chmask[c]) continue;
          if (st == 1) begin
            j = '0;
            j.kind = FIR_MF;
            j.tag.bank = bank;
            j.tag.ctx = CTX_W'(c);
            j.tag.ch = CH_W'(c);
            exp_jobs.push_back(j);
          end
          for (int b = 0; b < nb; b++) begin
            j = '0;
            j.kind = FIR_LAG;
            j.tag.bank = bank;
            j.tag.ctx = CTX_W'(c);
            j.tag.ch = CH_W'(c);
            j.tag.stage = K_W'(st);
            j.tag.batch = BATCH_W'(b);
            exp_jobs.push_back(j);
            exp_lags.push_back(j);
          end
        end
      end
    end
    items_total = exp_jobs.size();
    items_done  = 0;
    jobs_issued = 0;
  endfunction

  function automatic apc_set_t rand_set(int n_lo = N_MIN, int n_hi = N_MAX);
    apc_set_t s;
    int pick;
    s = '0;
    s.n = N_W'($urandom_range(n_lo, n_hi));
    s.k = K_W'($urandom_range(0, K_MAX));
    pick = $urandom_range(0, 5);
    case (pick)
      0: s.l = 11'd1;
      1: s.l = 11'd32;
      2: s.l = 11'd33;
      3: s.l = L_W'($urandom_range(1, 96));
      4: s.l = L_W'($urandom_range(1, 1024));
      default: s.l = L_W'($urandom_range(1, 200));
    endcase
    s.chmask = NUM_CH'($urandom_range(1, 255));
    if ($urandom_range(0, 3) == 0) s.chmask = NUM_CH'(1) << $urandom_range(0, NUM_CH - 1);
    s.seq = SEQ_W'($urandom);
    return s;
  endfunction

  // FIR engine and solver stand-ins: jobs in order, a lag-sum job waits
  // for its slot
  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready  <= 1'b0;
      fir_active <= 1'b0;
      slot_full  <= '0;
      fir_q.delete();
      cmd_coin <= 1'b0;
      solve_active <= 1'b0;
      solve_loaded <= 1'b0;
    end else begin
      job_ready <= ($urandom_range(0, 9) < 7);
      if (job_valid && job_ready) fir_q.push_back(job);

      if (!fir_active && fir_q.size() != 0) begin
        if (fir_q[0].kind == FIR_MF || !slot_full[fir_q[0].slot]) begin
          fir_cur = fir_q.pop_front();
          fir_active <= 1'b1;
          fir_busy_until = cycle + $urandom_range(2, (fir_cur.kind == FIR_MF) ? 120 : 60);
        end
      end else if (fir_active && cycle >= fir_busy_until) begin
        fir_active <= 1'b0;
        if (fir_cur.kind == FIR_MF) begin
          mf_done_q.push_back('{due: cycle + $urandom_range(1, 50), tag: fir_cur.tag});
        end else begin
          check(!slot_full[fir_cur.slot], "lag sums written into a full slot");
          slot_full[fir_cur.slot] <= 1'b1;
        end
      end


      // Solver: one batch at a time, loaded from a full slot, which it
      // releases before the batch ends
      cmd_coin <= $urandom_range(0, 3) != 0;
      if (cmd_valid && cmd_ready) begin
        fir_job_t lag;
        check(exp_lags.size() != 0, "solver command without a lag-sum job");
        if (exp_lags.size() != 0) begin
          lag = exp_lags.pop_front();
          check(cmd.tag == lag.tag, $sformatf("command tag %p, expected %p", cmd.tag, lag.tag));
          check(
              cmd.lanes == ((int'(lag.tag.batch) == (int'(set[lag.tag.bank].l) - 1) / 32) ?
                (int'(set[lag.tag.bank].l) - 1) % 32 + 1 : 32),
              "command lanes");
        end
        solve_cur = cmd;
        solve_active <= 1'b1;
        solve_loaded <= 1'b0;
      end else if (solve_active && !solve_loaded) begin
        if (slot_full[solve_cur.slot]) begin
          solve_loaded <= 1'b1;
          solve_until = cycle + 21 + $urandom_range(1, 80);
        end
      end else if (solve_active && cycle >= solve_until) begin
        solve_active <= 1'b0;
        batch_done_q.push_back('{due: cycle + $urandom_range(1, 60), tag: solve_cur.tag});
      end
      if (solve_active && solve_loaded && cycle == solve_until - 20) begin
        slot_full[solve_cur.slot] <= 1'b0;
      end
    end
  end

  assign cmd_ready = !solve_active && cmd_coin;

  // Update stand-in: done pulses in order from each source, one a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_tag <= '0;
      done_pick_mf <= 1'b0;
    end else begin
      done_valid   <= 1'b0;
      done_pick_mf <= !done_pick_mf;
      if (mf_done_q.size() != 0 && mf_done_q[0].due <= cycle &&
          (done_pick_mf || batch_done_q.size() == 0 || batch_done_q[0].due > cycle)) begin
        done_valid <= 1'b1;
        done_tag   <= mf_done_q.pop_front().tag;
      end else if (batch_done_q.size() != 0 && batch_done_q[0].due <= cycle) begin
        done_valid <= 1'b1;
        done_tag   <= batch_done_q.pop_front().tag;
      end
    end
  end

  // Checks on the job port, dones and releases, and the closed banks
  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) begin
        fir_job_t want;
        int need;
        int nb;
        check(exp_jobs.size() != 0, "job beyond the PRI's work");
        if (exp_jobs.size() != 0) begin
          want = exp_jobs.pop_front();
          check(job.kind == want.kind && job.tag == want.tag, $sformatf(
                "job %p, expected %p", job, want));
        end
        check(processing, "job outside processing");
        if (job.kind == FIR_LAG) begin
          check(job.slot != last_slot, "lag-sum slots do not alternate");
          last_slot = job.slot;
          nb = (int'(set[job.tag.bank].l) + 31) / 32;
          need = (job.tag.stage == 1) ? 1 : ((int'(job.tag.batch) + 2 < nb) ? int'(job.tag.batch) + 2 : nb);
          check(done_seen[job.tag.ch][job.tag.stage-1] >= need, $sformatf(
                "barrier: stage %0d batch %0d of channel %0d before its rho",
                job.tag.stage,
                job.tag.batch,
                job.tag.ch
                ));
        end
        jobs_issued++;
      end

      if (done_valid) begin
        done_seen[done_tag.ch][done_tag.stage]++;
        items_done++;
        last_done_cycle = cycle;
      end

      if (bank_release != '0) begin
        check($onehot(bank_release), "two banks released at once");
        check(pri_bank_q.size() != 0 && bank_release[pri_bank_q[0]], "release of the wrong bank");
        check(items_done == items_total && exp_jobs.size() == 0 && jobs_issued == items_total,
              $sformatf("release after %0d of %0d items", items_done, items_total));
        check(last_done_cycle == cycle - 1, "release not one cycle after the last done");
        bank_owned &= ~bank_release;
        void'(pri_bank_q.pop_front());
        void'(pri_set_q.pop_front());
        pris_released++;
        if (pri_set_q.size() != 0) plan_pri(pri_bank_q[0], pri_set_q[0]);
      end

      // Closed banks: a bank is closed again only after its release
      close_valid <= 1'b0;
      if (pris_closed < NUM_PRIS && !close_valid && $urandom_range(0, 199) == 0) begin
        for (int b = 0; b < 2; b++) begin
          if (!bank_owned[b]) begin
            apc_set_t s;
            s = rand_set(N_MIN, N_MAX);
            set[b] <= s;
            close_valid <= 1'b1;
            close_bank <= b[0];
            bank_owned[b] = 1'b1;
            pri_bank_q.push_back(b[0]);
            pri_set_q.push_back(s);
            pris_closed++;
            if (pri_set_q.size() == 1) plan_pri(b[0], s);
            break;
          end
        end
      end
    end else begin
      close_valid <= 1'b0;
      close_bank  <= 1'b0;
      bank_owned = '0;
    end
  end

  // Budget sweep
  apc_set_t budget_q[$];
  longint budget_req_cycle[$];
  int unsigned budget_answers;

  always @(posedge clk) begin
    if (rst_n && budget_done) begin
      apc_set_t s;
      longint want;
      int nch;
      check(budget_q.size() != 0, "budget answer without a request");
      if (budget_q.size() != 0) begin
        s = budget_q.pop_front();
        nch = $countones(s.chmask);
        want = need_ref(s.n, s.k, s.l, nch);
        check(cycle - budget_req_cycle.pop_front() == BUDGET_LAT, "budget answer latency");
        check(budget_need == want[23:0], $sformatf(
              "need of N %0d K %0d L %0d channels %0d: %0d, expected %0d",
              s.n,
              s.k,
              s.l,
              nch,
              budget_need,
              want
              ));
        budget_answers++;
      end
    end
  end

  task automatic budget_point(int n, int k, int l, logic [NUM_CH-1:0] mask, bit report = 1'b0);
    apc_set_t s;
    s = '0;
    s.n = N_W'(n);
    s.k = K_W'(k);
    s.l = L_W'(l);
    s.chmask = mask;
    @(negedge clk);
    budget_req = 1'b1;
    budget_set = s;
    budget_q.push_back(s);
    budget_req_cycle.push_back(cycle);
    @(negedge clk);
    budget_req = 1'b0;
    budget_set = rand_set();
    if ($urandom_range(0, 1) == 0) repeat ($urandom_range(0, 12)) @(negedge clk);
    if (report) begin
      repeat (BUDGET_LAT + 1) @(negedge clk);
      $display("need N %0d K %0d L %0d channels %0d: %0d (reference %0d)", n, k, l,
               $countones(mask), budget_need, need_ref(n, k, l, $countones(mask)));
    end
  endtask

  initial begin
    cycle = 0;
    last_slot = 1'b1;
    rst_n = 1'b0;
    budget_req = 1'b0;
    budget_set = '0;
    set = '0;
    pris_closed = 0;
    pris_released = 0;
    budget_answers = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Mission points and the long K = 0 point
    budget_point(16, 2, 192, 8'hFF, 1'b1);
    budget_point(32, 2, 32, 8'hFF, 1'b1);
    budget_point(32, 0, 1024, 8'hFF, 1'b1);

    // Sweep of N, K, L and channels
    for (int n = N_MIN; n <= N_MAX; n++) begin
      for (int k = 0; k <= K_MAX; k++) begin
        budget_point(n, k, 1 + 31 * ($urandom_range(0, 33)), NUM_CH'($urandom_range(1, 255)));
      end
    end
    for (int i = 0; i < BUDGET_POINTS; i++) begin
      budget_point($urandom_range(N_MIN, N_MAX), $urandom_range(0, K_MAX), $urandom_range(1, L_MAX),
                   NUM_CH'($urandom_range(1, 255)));
    end
    budget_point(N_MAX, K_MAX, L_MAX, 8'hFF, 1'b1);

    // Back-to-back requests
    for (int i = 0; i < 8; i++) begin
      apc_set_t s;
      s = rand_set();
      @(negedge clk);
      budget_req = 1'b1;
      budget_set = s;
      budget_q.push_back(s);
      budget_req_cycle.push_back(cycle);
    end
    @(negedge clk);
    budget_req = 1'b0;

    wait (pris_released == NUM_PRIS || cycle > TIMEOUT);
    repeat (20) @(negedge clk);
    check(pris_released == NUM_PRIS, $sformatf("%0d of %0d PRIs released", pris_released, NUM_PRIS
          ));
    check(budget_q.size() == 0, "budget requests unanswered");
    check(!processing, "processing after the last PRI");
    $display("PRIs %0d, budget answers %0d", pris_released, budget_answers);
    if (checks_failed != 0) $error("tb_apc_sched: %0d checks failed", checks_failed);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

endmodule
