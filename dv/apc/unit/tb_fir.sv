// Unit testbench of the FIR engine against the class model
module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import fbk_apc_unit_tb_pkg::*;

  localparam longint CYCLE_LIMIT = 40_000_000;
  localparam int STALL_LIMIT = 60_000;
  // Every unit leaves reset through a one-flop stage of its own, one edge after rst_ni rises, together
  // with the units that feed it. Work after a reset is offered in that first cycle.
  localparam int UNIT_RESET_LATENCY = 1;

  typedef enum int {
    RHO_MODEL,
    RHO_RANDOM,
    RHO_HUGE
  } rho_kind_e;

  // One record bank: its channels' scenes and records, and the rho arrays of both contexts
  class fir_bank;
    apc_scene chans[NUM_CH];
    csample_t [NUM_CH-1:0] rec_mem[REC_DEPTH];
    int ctx_ch[NUM_CTX];
    fp_t rho_src[NUM_CTX][K_MAX][];

    function void load(apc_scene first, rho_kind_e rho_kind);
      int len, t;
      chans[0] = first;
      for (int ch = 1; ch < NUM_CH; ch++)
        chans[ch] = sibling(first, ($urandom_range(0, 7) == 0) ? REC_FULL : first.rec_kind);
      for (int a = 0; a < REC_DEPTH; a++) begin
        t = a + first.calc.r0 - (first.calc.n - 1);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          // the bank keeps the samples of the extended window's reach, and junk past them
          if (t >= 0 && t < first.calc.n_rec && a < first.calc.l + 3 * (first.calc.n - 1)) begin
            rec_mem[a][ch].re = SAMPLE_W'(chans[ch].calc.raw_re[t]);
            rec_mem[a][ch].im = SAMPLE_W'(chans[ch].calc.raw_im[t]);
          end else begin
            rec_mem[a][ch] = csample_t'($urandom);
          end
        end
      end
      len = first.ext_len();
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ctx_ch[ctx] = $urandom_range(0, NUM_CH - 1);
        if (rho_kind == RHO_MODEL) chans[ctx_ch[ctx]].run_mf();
        for (int st = 0; st < K_MAX; st++) begin
          rho_src[ctx][st] = new[len];
          for (int pos = 0; pos < len; pos++) begin
            case (rho_kind)
              RHO_MODEL: begin
                // stage 0 from the matched filter, later stages with random words on half the window
                rho_src[ctx][st][pos] = chans[ctx_ch[ctx]].rho0[pos];
                if (st > 0 && pos >= first.calc.n - 1 && pos < first.calc.n - 1 + first.calc.l &&
                    $urandom_range(0, 1))
                  rho_src[ctx][st][pos] = ($urandom_range(0, 3) == 0) ? FP_ZERO : fp_rand(-20, 30);
              end
              RHO_HUGE: begin
                // past the window too, where only the columns of masked lanes reach
                rho_src[ctx][st][pos] = ($urandom_range(0, 3) == 0 ||
                                               (pos >= first.calc.n - 1 + first.calc.l && $urandom_range(0, 1))) ?
                                              fp_rand(90, 128) : fp_rand(-40, 60);
              end
              default: begin
                rho_src[ctx][st][pos] = ($urandom_range(0, 7) == 0) ? FP_ZERO : fp_rand(-40, 60);
              end
            endcase
          end
        end
      end
    endfunction
  endclass

  // One job with what it must give: the matched filter of a channel, or the D window of a batch
  class fir_job;
    int        id;
    fir_job_t  job;
    apc_scene  scene;
    int        lanes;
    mf_res_t   mf_expected[$];
    int        got;
    apc_calc::dwin_t w;
    bit        col_sat[DWIN_COLS];
    int        sat_columns;
    int        sat_seen;
    longint    t_valid;
    longint    t_accept;
    longint    t_full;
    longint    t_last;
    bit        idle_at_accept;
    bit        ready_dropped;

    function int bank();
      return int'(job.tag.bank);
    endfunction

    function string name();
      return $sformatf("job %0d (%s, slot %0d, %s, %s)", id, job.kind.name(), job.slot, tag_str(job.tag),
                       scene.name());
    endfunction

    // Model side of the job
    function void build(int id_i, fir_bank fb, int bank, fir_kind_e kind, int ctx, int ch, int stage, int b,
                        int slot);
      bit sat;
      id = id_i;
      t_full = -1;
      t_accept = -1;
      job.kind = kind;
      job.tag = rand_tag();
      job.tag.bank = bank[0];
      job.tag.ctx = CTX_W'(ctx);
      job.tag.ch = CH_W'(ch);
      job.tag.stage = K_W'(stage);
      job.slot = slot[0];
      scene = fb.chans[ch];
      if (kind == FIR_MF) begin
        job.tag.stage = '0;
        for (int pos = 0; pos < scene.ext_len(); pos++) begin
          mf_res_t r;
          r.tag = job.tag;
          r.pos = EXT_W'(pos);
          r.x = scene.calc.mf(pos, sat);
          r.ovf = sat;
          r.last = (pos == scene.ext_len() - 1);
          mf_expected.push_back(r);
        end
      end else begin
        job.tag.batch = BATCH_W'(b);
        lanes = scene.lanes_of(b);
        scene.calc.lag_window(fb.rho_src[ctx][stage-1], b, w, col_sat);
        foreach (col_sat[c]) sat_columns += col_sat[c];
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  apc_set_t [1:0] set = '0;
  apc_taps_t [1:0] taps = '0;
  logic job_valid = 1'b0;
  logic job_ready;
  fir_job_t job = '0;
  logic rec_rd;
  logic rec_bank;
  logic [REC_ADDR_W-1:0] rec_addr;
  csample_t [NUM_CH-1:0] rec_data = '0;
  logic rho_rd;
  logic rho_bank;
  logic [CTX_W-1:0] rho_ctx;
  logic [K_W-1:0] rho_stage;
  logic [EXT_W-1:0] rho_pos;
  fp_t rho_data = '0;
  logic mf_valid;
  logic mf_ready = 1'b0;
  mf_res_t mf;
  logic [1:0] dwin_full;
  logic [1:0] dwin_release = '0;
  logic dwin_rd = 1'b0;
  logic dwin_slot = 1'b0;
  logic [DWIN_ROW_W-1:0] dwin_row = '0;
  logic [TAP_W-1:0] dwin_off = '0;
  cfp_t [LANES-1:0] dwin_data;
  logic lag_sat;
  logic idle;

  fbk_apc_fir dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .set_i          (set),
    .taps_i         (taps),
    .job_valid_i    (job_valid),
    .job_ready_o    (job_ready),
    .job_i          (job),
    .rec_rd_o       (rec_rd),
    .rec_bank_o     (rec_bank),
    .rec_addr_o     (rec_addr),
    .rec_data_i     (rec_data),
    .rho_rd_o       (rho_rd),
    .rho_bank_o     (rho_bank),
    .rho_ctx_o      (rho_ctx),
    .rho_stage_o    (rho_stage),
    .rho_pos_o      (rho_pos),
    .rho_data_i     (rho_data),
    .mf_valid_o     (mf_valid),
    .mf_ready_i     (mf_ready),
    .mf_o           (mf),
    .dwin_full_o    (dwin_full),
    .dwin_release_i (dwin_release),
    .dwin_rd_i      (dwin_rd),
    .dwin_slot_i    (dwin_slot),
    .dwin_row_i     (dwin_row),
    .dwin_off_i     (dwin_off),
    .dwin_data_o    (dwin_data),
    .lag_sat_o      (lag_sat),
    .idle_o         (idle)
  );

  // Cycle counts from the acceptance of a job into an idle engine, with mf_ready held high
  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int lag_issues(int n);
    int w;
    w = 0;
    for (int d = 0; d < n; d++) w += ceil_div(31 + n - d, 8) * (n - d + (d == 0));
    return w;
  endfunction

  function automatic int lag_cycles(int n);
    return 2 * n + 54 + lag_issues(n);
  endfunction

  function automatic int mf_cycles(int n, int l);
    int t;
    t = (n > 8) ? n : 8;
    return (t - 8) * ceil_div(l + 2 * (n - 1), 8) + l + 2 * n + 31;
  endfunction

  function automatic void check_count_table();
    int rows[4][6];
    rows = '{'{4, 54, 116, 71, 231, 1063}, '{8, 184, 254, 79, 239, 1071}, '{16, 776, 862, 159, 479, 2143},
             '{32, 3708, 3826, 415, 1055, 4383}};
    foreach (rows[i]) begin
      int n;
      n = rows[i][0];
      check(lag_issues(n) == rows[i][1] && lag_cycles(n) == rows[i][2] && mf_cycles(n, 32) == rows[i][3] &&
            mf_cycles(n, 192) == rows[i][4] && mf_cycles(n, 1024) == rows[i][5],
            $sformatf("FIR cycle count formulas at N = %0d give %0d %0d %0d %0d %0d, the table %p", n, lag_issues(n),
                      lag_cycles(n), mf_cycles(n, 32), mf_cycles(n, 192), mf_cycles(n, 1024), rows[i]));
    end
  endfunction

  int timed_mf = 0;
  int timed_lag = 0;

  // Testbench state
  typedef struct {
    bit valid;
    int row;
    int off;
  } dwin_read_t;
  fir_job job_queue[$];
  fir_job offered;
  fir_job read_job;
  int read_rows[$];
  int read_offs[$];
  int read_errors;
  dwin_read_t read_line[$];
  int reads_in_flight = 0;
  int epoch = 0;
  int next_id = 0;
  int next_slot = 0;
  int ready_mode = 0;
  int release_delay_max = 0;
  int job_gap_max = 0;
  longint last_progress = 0;
  fir_bank banks[2];
  int bank_load[2] = '{0, 0};
  fir_job mf_pending[$];
  fir_job lag_pending[$];
  fir_job lag_filling[$];
  int jobs_sent = 0;
  int jobs_done = 0;
  int positions_checked = 0;
  int entries_checked = 0;
  int lag_sat_expected = 0;
  int lag_sat_seen = 0;
  int mf_sat_seen = 0;
  int verbose = 0;

  // Clock, cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT ||
        ((mf_pending.size() != 0 || lag_pending.size() != 0) && cycle - last_progress > STALL_LIMIT)) begin
      $error("watchdog: stuck at cycle %0d with %0d MF and %0d lag jobs outstanding", cycle, mf_pending.size(),
             lag_pending.size());
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $finish;
    end
  end

  function automatic bit outstanding(int bank);
    foreach (mf_pending[i]) if (mf_pending[i].bank() == bank) return 1'b1;
    foreach (lag_pending[i]) if (lag_pending[i].bank() == bank) return 1'b1;
    return 1'b0;
  endfunction

  // The y row of the last batch reaches past the extended window
  function automatic int rec_limit(apc_scene sc);
    int lag_end;
    lag_end = LANES * (sc.batches() - 1) + 2 * sc.calc.n + 30;
    return (lag_end > sc.calc.l + 3 * (sc.calc.n - 1)) ? lag_end : sc.calc.l + 3 * (sc.calc.n - 1);
  endfunction

  // Record bank: all eight channels at address t - R0 + N - 1, REC_RD_LAT cycles after the request.
  // Cycles without a returning read carry junk.
  csample_t [NUM_CH-1:0] rec_stage[REC_RD_LAT-1];

  always @(posedge clk) begin
    csample_t [NUM_CH-1:0] word;
    word = csample_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    if (rst_n === 1'b1 && rec_rd !== 1'b0) begin
      if (rec_rd !== 1'b1 || $isunknown({rec_bank, rec_addr})) begin
        check(1'b0, $sformatf("record read unknown: rd %b bank %b addr %h", rec_rd, rec_bank, rec_addr));
      end else begin
        if (!outstanding(rec_bank) || int'(rec_addr) >= REC_DEPTH)
          check(1'b0, $sformatf("record read of bank %0d address %0d with no job of the bank", rec_bank, rec_addr));
        else if (int'(rec_addr) >= rec_limit(banks[rec_bank].chans[0]))
          check(1'b0, $sformatf("record read of bank %0d address %0d past the last column of %s", rec_bank,
                                rec_addr, banks[rec_bank].chans[0].name()));
        if (int'(rec_addr) < REC_DEPTH) word = banks[rec_bank].rec_mem[rec_addr];
      end
    end
    rec_stage[0] <= word;
    for (int i = 1; i < REC_RD_LAT - 1; i++) rec_stage[i] <= rec_stage[i-1];
    rec_data <= rec_stage[REC_RD_LAT-2];
  end

  // Estimate RAM reads: the array of the job's stage k - 1, junk past the extended window
  fp_t rho_stage_q[RHO_RD_LAT-1];

  always @(posedge clk) begin
    fp_t word;
    bit found;
    int len;
    word = fp_t'($urandom);
    if (rst_n === 1'b1 && rho_rd !== 1'b0) begin
      if (rho_rd !== 1'b1 || $isunknown({rho_bank, rho_ctx, rho_stage, rho_pos})) begin
        check(1'b0, $sformatf("rho read unknown: rd %b bank %b ctx %b stage %b pos %h", rho_rd, rho_bank, rho_ctx,
                              rho_stage, rho_pos));
      end else begin
        found = 1'b0;
        foreach (lag_pending[i])
          if (lag_pending[i].bank() == rho_bank && lag_pending[i].job.tag.ctx == rho_ctx &&
              int'(lag_pending[i].job.tag.stage) == int'(rho_stage) + 1)
            found = 1'b1;
        if (!found)
          check(1'b0, $sformatf("rho read of bank %0d ctx %0d stage %0d pos %0d with no lag job for it", rho_bank,
                                rho_ctx, rho_stage, rho_pos));
        len = banks[rho_bank].rho_src[rho_ctx][rho_stage].size();
        if (int'(rho_pos) < len) word = banks[rho_bank].rho_src[rho_ctx][rho_stage][rho_pos];
      end
    end
    rho_stage_q[0] <= word;
    for (int i = 1; i < RHO_RD_LAT - 1; i++) rho_stage_q[i] <= rho_stage_q[i-1];
    rho_data <= rho_stage_q[RHO_RD_LAT-2];
  end

  // Matched-filter outputs against the model, in order, each once
  logic mf_held = 1'b0;
  mf_res_t mf_prev;

  always @(posedge clk) begin
    fir_job jb;
    mf_res_t exp;
    if (rst_n !== 1'b1) begin
      mf_held = 1'b0;
    end else begin
      if ($isunknown(mf_valid)) check(1'b0, "mf_valid unknown");
      if (mf_held && (mf_valid !== 1'b1 || mf !== mf_prev))
        check(1'b0, $sformatf("MF output changed or dropped while held: %p then %p", mf_prev, mf));
      mf_held = (mf_valid === 1'b1 && mf_ready !== 1'b1);
      if (mf_ready !== 1'b1) foreach (mf_pending[i]) mf_pending[i].ready_dropped = 1'b1;
      mf_prev = mf;
      if (mf_valid === 1'b1 && mf_ready === 1'b1) begin
        if (mf_pending.size() == 0) begin
          check(1'b0, $sformatf("MF output with no MF job outstanding: %p", mf));
        end else begin
          jb = mf_pending[0];
          exp = jb.mf_expected[jb.got];
          check(mf === exp, $sformatf("%s pos %0d: seen %s, expected %s", jb.name(), jb.got, mf_str(mf),
                                      mf_str(exp)));
          positions_checked++;
          mf_sat_seen += mf.ovf;
          jb.got++;
          last_progress = cycle;
          if (jb.got == jb.mf_expected.size()) begin
            jb.t_last = cycle;
            if (jb.idle_at_accept && !jb.ready_dropped) begin
              check(cycle - jb.t_accept == mf_cycles(jb.scene.calc.n, jb.scene.calc.l),
                    $sformatf("%s: last result %0d cycles after acceptance, expected T_mf = %0d", jb.name(),
                              cycle - jb.t_accept, mf_cycles(jb.scene.calc.n, jb.scene.calc.l)));
              timed_mf++;
            end
            void'(mf_pending.pop_front());
            bank_load[jb.bank()]--;
            jobs_done++;
          end
        end
      end
    end
  end

  function automatic string mf_str(mf_res_t r);
    return $sformatf("{tag %s pos %0d x %s ovf %b last %b}", tag_str(r.tag), r.pos, cfp_str(r.x), r.ovf, r.last);
  endfunction

  // Saturated lag-sum columns. A job's pulses come within 63 cycles of its slot filling and never
  // overlap the next job's, so a pulse belongs to the oldest lag job whose shift can still run.
  localparam int SAT_SHIFT_END = 70;
  fir_job sat_history[$];

  always @(posedge clk) begin
    fir_job owner;
    if (rst_n === 1'b1) begin
      if ($isunknown(lag_sat)) begin
        check(1'b0, $sformatf("lag_sat unknown: %b", lag_sat));
      end else if (lag_sat === 1'b1) begin
        lag_sat_seen++;
        owner = null;
        foreach (sat_history[i])
          if (owner == null && (sat_history[i].t_full < 0 || cycle <= sat_history[i].t_full + SAT_SHIFT_END))
            owner = sat_history[i];
        if (owner == null) check(1'b0, "lag_sat pulse with no lag job near its end");
        else owner.sat_seen++;
      end
    end
  end

  function automatic void check_sat_jobs();
    foreach (sat_history[i])
      check(sat_history[i].sat_seen == sat_history[i].sat_columns,
            $sformatf("%s (lanes %0d): %0d lag_sat pulses, expected %0d saturated columns", sat_history[i].name(),
                      sat_history[i].lanes, sat_history[i].sat_seen, sat_history[i].sat_columns));
    sat_history.delete();
  endfunction

  // MF backpressure: 0 always ready, 1 random, 2 long stalls
  always @(posedge clk) begin
    case (ready_mode)
      0: mf_ready <= 1'b1;
      1: mf_ready <= $urandom_range(0, 1);
      default: begin
        if (mf_ready) mf_ready <= $urandom_range(0, 40) != 0;
        else mf_ready <= $urandom_range(0, 300) == 0;
      end
    endcase
  end

  // dwin_full only for a slot with a lag job, once per job; the reader below takes the slots in job order
  logic [1:0] full_prev = '0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      full_prev <= '0;
    end else begin
      if ($isunknown(dwin_full)) check(1'b0, $sformatf("dwin_full unknown: %b", dwin_full));
      for (int s = 0; s < 2; s++) begin
        if (dwin_full[s] === 1'b1 && full_prev[s] !== 1'b1) begin
          int found;
          found = -1;
          foreach (lag_pending[i]) if (found < 0 && lag_pending[i].job.slot == s && lag_pending[i].t_full < 0)
            found = i;
          if (found < 0) check(1'b0, $sformatf("slot %0d full with no lag job for it", s));
          else begin
            lag_pending[found].t_full = cycle;
            last_progress = cycle;
            if (lag_pending[found].idle_at_accept) begin
              check(cycle - lag_pending[found].t_accept == lag_cycles(lag_pending[found].scene.calc.n),
                    $sformatf("%s: slot full %0d cycles after acceptance, expected T_lag = %0d",
                              lag_pending[found].name(), cycle - lag_pending[found].t_accept,
                              lag_cycles(lag_pending[found].scene.calc.n)));
              timed_lag++;
            end
          end
        end
      end
      full_prev <= dwin_full;
    end
  end

  function automatic fir_job new_job(int bank, fir_kind_e kind, int ctx, int ch, int stage, int b, int slot);
    fir_job jb;
    jb = new();
    jb.build(next_id++, banks[bank], bank, kind, ctx, ch, stage, b, slot);
    return jb;
  endfunction

  // Job driver
  task automatic send(fir_job jb, bit at_once = 1'b0);
    int ep;
    ep = epoch;
    if (!at_once) repeat ($urandom_range(0, job_gap_max)) @(posedge clk);
    if (ep != epoch) return;
    if (jb.job.kind == FIR_MF) mf_pending.push_back(jb);
    else begin
      lag_pending.push_back(jb);
      sat_history.push_back(jb);
      lag_sat_expected += jb.sat_columns;
    end
    bank_load[jb.bank()]++;
    jobs_sent++;
    job_queue.push_back(jb);
    while (jb.t_accept < 0 && ep == epoch) @(posedge clk);
  endtask

  // Job port, from one process: a job waits on the port until it is taken. Handshakes and read
  // data are sampled in always blocks, because a task that resumes on a clock edge can see the
  // values after that edge in some simulators.

  // The edge that samples rst_n high after a reset
  longint release_cycle = 0;
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && rst_seen !== 1'b1) release_cycle = cycle;
    rst_seen <= rst_n;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      offered = null;
      job_valid <= 1'b0;
    end else begin
      if (offered != null && job_valid === 1'b1 && job_ready === 1'b1) begin
        offered.t_accept = cycle;
        offered.idle_at_accept = (idle === 1'b1);
        if (ready_mode != 0) offered.ready_dropped = 1'b1;
        last_progress = cycle;
        offered = null;
      end
      if (offered == null && job_queue.size() != 0) begin
        offered = job_queue.pop_front();
        offered.t_valid = cycle + 1;
        job <= offered.job;
        job_valid <= 1'b1;
      end else if (offered == null) begin
        job <= fir_job_t'($urandom);
        job_valid <= 1'b0;
      end
    end
  end

  // Solver side: read back every used entry of a full slot, oldest lag job first, then release it
  task automatic read_slot(fir_job jb);
    int n, s, ep, errors;
    int rows[$];
    int offs[$];
    int req_row[$];
    int req_off[$];
    ep = epoch;
    n = jb.scene.calc.n;
    s = jb.job.slot;
    errors = 0;
    for (int d = 0; d < n; d++) rows.push_back(d);
    rows.push_back(DWIN_ROW_Y);
    rows.push_back(DWIN_ROW_RHO);
    rows.shuffle();
    foreach (rows[i]) begin
      offs.delete();
      offs.push_back(0);
      offs.push_back(n - 1);
      if ($urandom_range(0, 3) == 0) offs.push_back($urandom_range(0, n - 1));
      offs.shuffle();
      foreach (offs[j]) begin
        req_row.push_back(rows[i]);
        req_off.push_back(offs[j]);
      end
    end

    // reads with random gaps through the read port below
    read_job = jb;
    read_errors = 0;
    read_rows = req_row;
    read_offs = req_off;
    while ((read_rows.size() != 0 || reads_in_flight != 0) && ep == epoch) @(posedge clk);
    if (ep != epoch) return;
    errors = read_errors;
    read_job = null;
    if (errors == 0) checks_passed++;
    else if (errors > 4) check(1'b0, $sformatf("%s: %0d entries differ", jb.name(), errors));

    // release, and the slot must empty
    repeat ($urandom_range(0, release_delay_max)) @(posedge clk);
    if (ep != epoch) return;
    dwin_release[s] <= 1'b1;
    @(posedge clk);
    dwin_release[s] <= 1'b0;
    @(posedge clk);
    if (ep != epoch) return;
    check(dwin_full[s] === 1'b0, $sformatf("%s: slot still full a cycle after its release", jb.name()));
    jb.t_last = cycle;
    last_progress = cycle;
  endtask

  // D window read port: the requests of the job being read back, with gaps. The request on the
  // port at an edge is sampled by the unit there, and its data is on dwin_data_o DWIN_RD_LAT edges later.


  always @(posedge clk) begin
    dwin_read_t rd, back;
    int n, limit;
    if (rst_n !== 1'b1) begin
      read_line.delete();
      reads_in_flight = 0;
      dwin_rd <= 1'b0;
    end else begin
      rd.valid = (dwin_rd === 1'b1);
      rd.row = dwin_row;
      rd.off = dwin_off;
      read_line.push_back(rd);
      reads_in_flight += rd.valid;
      if (read_line.size() > DWIN_RD_LAT) begin
        back = read_line.pop_front();
        reads_in_flight -= back.valid;
        if (back.valid && read_job != null) begin
          n = read_job.scene.calc.n;
          case (back.row)
            DWIN_ROW_Y: limit = 31 + n;
            DWIN_ROW_RHO: limit = LANES;
            default: limit = 31 + n - back.row;
          endcase
          for (int p = 0; p < LANES; p++) begin
            if (back.off + p >= limit) continue;
            entries_checked++;
            if (dwin_data[p] !== read_job.w[back.row][back.off+p]) begin
              read_errors++;
              if (read_errors <= 4)
                check(1'b0, $sformatf("%s row %0d column %0d: seen %s, expected %s", read_job.name(), back.row,
                                      back.off + p, cfp_str(dwin_data[p]),
                                      cfp_str(read_job.w[back.row][back.off+p])));
            end
          end
        end
      end
      if (read_job != null && read_rows.size() != 0 && $urandom_range(0, 4) != 0) begin
        dwin_rd <= 1'b1;
        dwin_slot <= read_job.job.slot;
        dwin_row <= DWIN_ROW_W'(read_rows.pop_front());
        dwin_off <= TAP_W'(read_offs.pop_front());
      end else begin
        dwin_rd <= 1'b0;
        dwin_row <= DWIN_ROW_W'($urandom);
        dwin_off <= TAP_W'($urandom);
      end
    end
  end

  // Lag jobs leave in order once their slot is read back and released
  initial begin
    fir_job jb;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1 || lag_pending.size() == 0) continue;
      jb = lag_pending[0];
      if (jb.t_full < 0) continue;
      read_slot(jb);
      if (lag_pending.size() != 0 && lag_pending[0] == jb) begin
        void'(lag_pending.pop_front());
        bank_load[jb.bank()]--;
        jobs_done++;
      end
    end
  end

  // Bank binding: the set and taps, eight channel records in the bank and the rho arrays of both contexts
  task automatic bind_bank(int bank, apc_scene first, rho_kind_e rho_kind);
    int ep;
    ep = epoch;
    while (bank_load[bank] != 0) @(posedge clk);
    if (ep != epoch) return;
    banks[bank].load(first, rho_kind);
    set[bank] <= first.set_word();
    taps[bank] <= first.taps_word();
    @(posedge clk);
  endtask


  // Jobs of one bound bank: MF of a channel or two, then lag jobs of every stage over some batches,
  // the last (short) batch among them
  task automatic jobs_on(int bank, int mf_jobs, int lag_jobs);
    apc_scene sc;
    fir_job jb;
    int ep, ch, ctx, b, nb;
    ep = epoch;
    sc = banks[bank].chans[0];
    nb = sc.batches();
    for (int i = 0; i < mf_jobs && ep == epoch; i++) begin
      jb = new_job(bank, FIR_MF, $urandom_range(0, NUM_CTX - 1), $urandom_range(0, NUM_CH - 1), 0, 0, 0);
      send(jb);
    end
    for (int i = 0; i < lag_jobs && ep == epoch; i++) begin
      ctx = $urandom_range(0, NUM_CTX - 1);
      ch = banks[bank].ctx_ch[ctx];
      b = (i == 0) ? nb - 1 : $urandom_range(0, nb - 1);
      jb = new_job(bank, FIR_LAG, ctx, ch, $urandom_range(1, K_MAX), b, next_slot);
      next_slot ^= 1;
      send(jb);
    end
  endtask

  task automatic wait_drained();
    while (mf_pending.size() != 0 || lag_pending.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    check_sat_jobs();
    check(idle === 1'b1 && mf_valid === 1'b0 && dwin_full === 2'b00,
          $sformatf("not idle after the last job: idle %b mf_valid %b dwin_full %b", idle, mf_valid, dwin_full));
  endtask

  function automatic apc_scene scene_for(int n, int l = -1, int r0 = -1, int m = -1, int n_rec = -1,
                                         rec_kind_e rec = REC_TARGETS);
    if (l < 0) l = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 40) : $urandom_range(1, 300);
    return new_scene(n, l, taps_kind_e'($urandom_range(TAPS_RANDOM, TAPS_EXTREME)), rec, r0, m, n_rec);
  endfunction

  // Reset while jobs are in flight, then a job in the first cycle out of reset
  task automatic reset_in_traffic(int window);
    int ep;
    fir_job jb;
    ep = epoch;
    fork
      begin
        int bank;
        while (ep == epoch) begin
          bank = $urandom_range(0, 1);
          bind_bank(bank, scene_for(rand_range(N_MIN, N_MAX)), RHO_RANDOM);
          if (ep != epoch) break;
          jobs_on(bank, 1, 3);
        end
      end
    join_none
    repeat ($urandom_range(window / 4, window)) @(posedge clk);
    epoch++;
    rst_n <= 1'b0;
    dwin_release <= '0;
    @(posedge clk);
    mf_pending.delete();
    lag_pending.delete();
    job_queue.delete();
    read_job = null;
    read_rows.delete();
    read_offs.delete();
    bank_load = '{0, 0};
    next_slot = 0;
    jobs_sent = jobs_done;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    check(mf_valid === 1'b0 && dwin_full === 2'b00 && rec_rd === 1'b0 && rho_rd === 1'b0,
          $sformatf("in reset: mf_valid %b dwin_full %b rec_rd %b rho_rd %b", mf_valid, dwin_full, rec_rd, rho_rd));
    sat_history.delete();
    bind_bank(0, scene_for(rand_range(N_MIN, N_MAX)), RHO_MODEL);
    jb = new_job(0, ($urandom_range(0, 1)) ? FIR_MF : FIR_LAG, 0, banks[0].ctx_ch[0], 1, 0, 0);
    // queued before the release, so the port offers it as the unit leaves its reset stage
    fork
      send(jb, 1'b1);
    join_none
    rst_n <= 1'b1;
    while (jb.t_accept < 0) @(posedge clk);
    check(jb.t_valid - release_cycle == UNIT_RESET_LATENCY,
          $sformatf("first job after reset offered %0d cycles after the release", jb.t_valid - release_cycle));
    jobs_on(0, 1, 2);
    wait_drained();
  endtask

  int timing_n[6];
  int timing_l[6];

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "fir";
    void'($value$plusargs("VERBOSE=%d", verbose));
    checks_passed = 0;
    checks_failed = 0;
    cycle = 0;
    banks[0] = new();
    banks[1] = new();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(idle === 1'b1 && mf_valid === 1'b0 && dwin_full === 2'b00,
          $sformatf("after reset: idle %b mf_valid %b dwin_full %b", idle, mf_valid, dwin_full));

    check_count_table();
    timing_n = '{4, 8, 16, 32, rand_range(N_MIN, N_MAX), rand_range(N_MIN, N_MAX)};
    timing_l = '{32, 192, 1024, 1, rand_range(1, 300), rand_range(1, 64)};
    case (test)
      "fir": begin
        // every N, both banks, model-made rho, fast consumer
        ready_mode = 0;
        release_delay_max = 0;
        for (int n = N_MIN; n <= N_MAX; n++) begin
          bind_bank(n % 2, scene_for(n), ($urandom_range(0, 3) == 0) ? RHO_RANDOM : RHO_MODEL);
          jobs_on(n % 2, 1, 3);
        end
        wait_drained();

        // window edges: L = 1, R0 = 0, M = 0 and M past the window, a window past n_rec
        ready_mode = 1;
        release_delay_max = 20;
        job_gap_max = 10;
        bind_bank(0, scene_for(rand_range(N_MIN, N_MAX), 1), RHO_MODEL);
        jobs_on(0, 1, 2);
        bind_bank(1, scene_for(rand_range(N_MIN, N_MAX), rand_range(1, 100), 0, 0), RHO_MODEL);
        jobs_on(1, 1, 2);
        begin
          int n, l;
          n = rand_range(N_MIN, N_MAX);
          l = rand_range(20, 100);
          bind_bank(0, scene_for(n, l, 50, 50 + l + n), RHO_RANDOM);
          jobs_on(0, 1, 2);
          bind_bank(1, scene_for(n, l, 70, rand_range(0, 20), 70 + l / 2), RHO_MODEL);
          jobs_on(1, 1, 2);
          bind_bank(0, scene_for(N_MAX, l, POS_MAX - l, rand_range(0, 20), POS_MAX + 2 * N_MAX), RHO_MODEL);
          jobs_on(0, 1, 2);
        end
        wait_drained();

        // saturating lag sums, long stalls
        ready_mode = 2;
        release_delay_max = 400;
        job_gap_max = 0;
        for (int i = 0; i < 4; i++) begin
          int l;
          l = rand_range(1, 100);
          if (l % LANES == 0) l++;
          bind_bank(i % 2, scene_for(rand_range(N_MIN, N_MAX), l, -1, -1, -1, REC_FULL), RHO_HUGE);
          jobs_on(i % 2, 1, 2);
        end
        wait_drained();
        check(lag_sat_expected != 0, "no saturated lag-sum column in the saturation phase");

        // the longest window, and back-to-back jobs across both banks
        ready_mode = 1;
        release_delay_max = 5;
        bind_bank(0, scene_for(N_MAX, L_MAX, 0), RHO_MODEL);
        jobs_on(0, 1, 3);
        for (int i = 0; i < 6; i++) begin
          bind_bank(1, scene_for(rand_range(N_MIN, N_MAX), rand_range(1, 200)),
                    ($urandom_range(0, 1)) ? RHO_RANDOM : RHO_MODEL);
          jobs_on(1, $urandom_range(0, 1), 3);
        end
        wait_drained();

        // jobs alone in an idle engine, for the cycle counts
        ready_mode = 0;
        release_delay_max = 0;
        job_gap_max = 0;
        foreach (timing_n[i]) begin
          fir_job jb;
          bind_bank(i % 2, scene_for(timing_n[i], timing_l[i]), RHO_MODEL);
          jb = new_job(i % 2, FIR_MF, 0, $urandom_range(0, NUM_CH - 1), 0, 0, 0);
          send(jb);
          wait_drained();
          jb = new_job(i % 2, FIR_LAG, 1, banks[i % 2].ctx_ch[1], $urandom_range(1, K_MAX),
                       $urandom_range(0, jb.scene.batches() - 1), $urandom_range(0, 1));
          send(jb);
          wait_drained();
        end
        check(timed_mf >= $size(timing_n) && timed_lag >= $size(timing_n),
              $sformatf("%0d MF and %0d lag jobs timed, expected %0d of each", timed_mf, timed_lag, $size(timing_n)));

        ready_mode = 1;
        release_delay_max = 30;
        reset_in_traffic(4000);
      end
      "fir_reset": begin
        ready_mode = 1;
        release_delay_max = 30;
        for (int i = 0; i < 4; i++) reset_in_traffic(4000);
      end
      default: begin
        check(1'b0, $sformatf("unknown test %s", test));
      end
    endcase

    check(jobs_done == jobs_sent, $sformatf("%0d jobs sent, %0d finished", jobs_sent, jobs_done));
    info($sformatf("%0d jobs, %0d MF positions, %0d D window entries, %0d MF and %0d lag jobs timed",
                   jobs_done, positions_checked, entries_checked, timed_mf, timed_lag));
    info($sformatf("lag_sat: %0d pulses, %0d saturated columns in the model; %0d saturated MF outputs", lag_sat_seen,
                   lag_sat_expected, mf_sat_seen));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end
endmodule
