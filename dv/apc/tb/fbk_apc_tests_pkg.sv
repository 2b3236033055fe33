// Top-level tests of the adaptive engine
package fbk_apc_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import fbk_apc_tb_pkg::*;

  class apc_test;
    apc_env env;

    function new(apc_env env);
      this.env = env;
    endfunction

    virtual task run();
    endtask

    // A set of the given sizes with chirp taps and σ² near the noise level
    function apc_set make_set(int n, int k, int r0, int l, int m, bit [7:0] chmask, bit alpha_half = 0, bit gc = 0,
                              bit [31:0] sigma2 = 32'h4980_0000, int pri_cycles = 24'hFF_FFFF);
      apc_set s;
      s = new();
      s.set_sizes(n, k, r0, l, m, chmask);
      s.set_mode(alpha_half, gc, sigma2);
      s.set_field(8, pri_cycles);
      make_taps(s, TAPS_CHIRP);
      return s;
    endfunction

    // Enough beats for the window and a few past it
    function int n_rec_for(apc_set s, int extra = 8);
      return s.span() + extra;
    endfunction

    task send_pris(apc_set s, int count, int n_rec = 0, int spacing = 0, int gap_pct = 0);
      apc_pri_stim p;
      if (n_rec == 0) n_rec = n_rec_for(s);
      repeat (count) begin
        p = make_pri(n_rec, s, spacing, gap_pct);
        env.send(p);
      end
    endtask

    function string plusarg_str(string name, string fallback);
      string v;
      if ($value$plusargs({name, "=%s"}, v)) return v;
      return fallback;
    endfunction

    function int plusarg_int(string name, int fallback);
      int v;
      if ($value$plusargs({name, "=%d"}, v)) return v;
      return fallback;
    endfunction
  endclass

  // One commit, a few PRIs, one channel, K = 1
  class test_smoke extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task run();
      apc_set s;
      env.reset();
      env.read_all();
      s = make_set(8, 1, 10, 32, 0, 8'(1 << $urandom_range(7)));
      info($sformatf("set %s", s.sprint()));
      env.load(s);
      env.read_all();
      send_pris(s, 4, 0, 3000);
      env.drain();
      env.check_quiet();
      env.read_taps();
    endtask
  endclass

  // Sizes and modes at their limits
  class test_corners extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task point(string what, apc_set s, int n_rec, int pris = 2, gen_kind_e only = GEN_ZERO, bit use_only = 0);
      apc_pri_stim p;
      info($sformatf("%s: %s, n_rec %0d", what, s.sprint(), n_rec));
      env.load(s);
      repeat (pris) begin
        p = make_pri(n_rec, s, 0, 5, only, use_only);
        env.send(p);
      end
      env.drain();
      env.read_all();
    endtask

    task run();
      apc_set s;
      env.reset();

      s = make_set(4, 1, 0, 40, 0, 8'h01);
      point("N = 4, R0 = 0", s, n_rec_for(s));

      s = make_set(32, 1, 100, 32, 0, 8'h80, 1, 1);
      point("N = 32, alpha 1/2, GC", s, n_rec_for(s));

      s = make_set(8, 0, 5, 1, 0, 8'hFF);
      point("L = 1, all channels, K = 0", s, n_rec_for(s));

      s = make_set(4, 0, 0, 1024, 0, 8'h01);
      point("L = 1,024, K = 0", s, n_rec_for(s), 1);

      s = make_set(4, 1, 3072, 1024, 0, 8'h02, 0, 1);
      point("L = 1,024, R0 + L = 4,096, K = 1", s, n_rec_for(s), 1);

      s = make_set(8, 2, 40, 64, 0, 8'h81);
      point("window past n_rec", s, 70);

      s = make_set(8, 1, 4000, 64, 4095, 8'h10);
      point("M = 4,095 inside the window", s, n_rec_for(s), 1);

      s = make_set(6, 2, 0, 32, 4095, 8'h03);
      point("M = 4,095 past the window", s, 200, 1);

      s = make_set(16, 2, 30, 48, 12, 8'h55, 1, 0);
      point("K = 2, alpha 1/2, M = 12, several channels", s, n_rec_for(s));

      s = make_set(6, 3, 20, 70, 0, 8'h3C, 0, 1);
      point("K = 3, alpha 1, GC", s, n_rec_for(s));

      s = make_set(12, 3, 7, 33, 0, 8'hFF, 1, 0);
      point("K = 3, alpha 1/2, all channels", s, n_rec_for(s), 1);

      s = make_set(8, 2, 16, 40, 0, 8'h21, 0, 0, SIGMA2_MIN);
      point("all-zero record", s, n_rec_for(s), 2, GEN_ZERO, 1);

      s = make_set(8, 1, 16, 40, 0, 8'h0F, 0, 1);
      make_taps(s, TAPS_FULL);
      point("full-scale taps and samples", s, n_rec_for(s), 1, GEN_FULL, 1);

      s = make_set(5, 0, 2, 20, 0, 8'hC0, 1, 0);
      make_taps(s, TAPS_FULL);
      point("K = 0, full scale", s, n_rec_for(s), 1, GEN_FULL, 1);

      env.check_quiet();
    endtask
  endclass

  // Every commit cause, the counters and bits they drive, and refused accesses
  class test_commit_checks extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task expect_commit(string what, int cause);
      bit err;
      bit [31:0] v;
      env.commit(err);
      check(err == (cause != CAUSE_NONE), $sformatf("%s: COMMIT %s", what, (cause != CAUSE_NONE) ? "refused" : "accepted"));
      env.rd(REG_CAUSE, v);
      if (cause != CAUSE_NONE) check(v == cause, $sformatf("%s: CAUSE %0d, expected %0d", what, v, cause));
      env.rd(REG_CNT_COMMIT_REF, v);
      env.rd(REG_IRQ_STATUS, v);
      env.rd(REG_STATUS, v);
    endtask

    task run();
      apc_set good, s;
      bit err;
      bit [31:0] v;
      int need;

      env.reset();
      env.read_all();
      env.read_taps();
      env.irq_enable(9'h1FF);

      good = make_set(8, 1, 10, 32, 0, 8'h03);
      env.write_set(good, 1);
      expect_commit("legal set", CAUSE_NONE);
      expect_commit("second commit", CAUSE_PENDING);
      env.abort();
      expect_commit("after ABORT", CAUSE_NONE);
      env.abort();
      env.abort();  // nothing pending
      env.rd(REG_STATUS, v);
      env.irq_clear(9'h1FF);

      // RANGE
      env.set_n(3);
      expect_commit("N = 3", CAUSE_RANGE);
      env.set_n(33);
      expect_commit("N = 33", CAUSE_RANGE);
      env.set_n(0);
      expect_commit("N = 0", CAUSE_RANGE);
      env.set_n(63);
      expect_commit("N = 63", CAUSE_RANGE);
      env.set_n(4);
      expect_commit("N = 4", CAUSE_NONE);
      env.abort();
      env.set_n(32);
      for (int i = 0; i < N_MAX; i++) env.set_tap(i, {16'(rand_range(-9000, 9000)), 16'(rand_range(-9000, 9000))});
      expect_commit("N = 32", CAUSE_NONE);
      env.abort();
      env.set_n(8);
      env.set_l(0);
      expect_commit("L = 0", CAUSE_RANGE);
      env.set_l(1025);
      expect_commit("L = 1,025", CAUSE_RANGE);
      env.set_l(2047);
      expect_commit("L = 2,047", CAUSE_RANGE);
      env.set_l(1);
      expect_commit("L = 1", CAUSE_NONE);
      env.abort();
      env.set_r0(3072);
      env.set_l(1024);
      expect_commit("R0 + L = 4,096", CAUSE_NONE);
      env.abort();
      env.set_r0(3073);
      expect_commit("R0 + L = 4,097", CAUSE_RANGE);
      env.set_r0(4095);
      env.set_l(1);
      expect_commit("R0 = 4,095, L = 1", CAUSE_NONE);
      env.abort();
      env.set_l(2);
      expect_commit("R0 = 4,095, L = 2", CAUSE_RANGE);
      env.set_r0(10);
      env.set_l(32);

      // MASK
      env.set_chmask(0);
      expect_commit("no channel", CAUSE_MASK);
      env.set_chmask(8'hFF);

      // SIGMA2 at and just outside both bounds, negative and zero
      env.set_sigma2(SIGMA2_MIN);
      expect_commit("sigma2 = 2^-16", CAUSE_NONE);
      env.abort();
      env.set_sigma2(SIGMA2_MIN - 1);
      expect_commit("sigma2 just below 2^-16", CAUSE_SIGMA2);
      env.set_sigma2(SIGMA2_MAX);
      expect_commit("sigma2 = 2^40", CAUSE_NONE);
      env.abort();
      env.set_sigma2(SIGMA2_MAX + 1);
      expect_commit("sigma2 just above 2^40", CAUSE_SIGMA2);
      env.set_sigma2(32'hC980_0000);
      expect_commit("negative sigma2", CAUSE_SIGMA2);
      env.set_sigma2(32'h0000_0000);
      expect_commit("zero sigma2", CAUSE_SIGMA2);
      env.set_sigma2(32'h7FFF_FFFF);
      expect_commit("sigma2 = MAX", CAUSE_SIGMA2);
      env.set_sigma2(32'h4980_0000);

      // ZERO_ENERGY over the first N taps only
      for (int i = 0; i < N_MAX; i++) env.set_tap(i, (i < 8) ? 32'h0 : 32'h1234_5678);
      expect_commit("taps 0 .. N-1 zero", CAUSE_ZERO_ENERGY);
      env.set_tap(7, 32'h0000_0001);
      expect_commit("one unit tap at N-1", CAUSE_NONE);
      env.abort();
      env.write_set(good, 1);

      // First failing check wins
      expect_commit("legal set again", CAUSE_NONE);
      env.set_n(2);
      expect_commit("pending and range", CAUSE_PENDING);
      env.abort();
      env.set_chmask(0);
      expect_commit("range and mask", CAUSE_RANGE);
      env.set_n(8);
      env.set_sigma2(32'h0000_0000);
      expect_commit("mask and sigma2", CAUSE_MASK);
      env.set_chmask(8'h03);
      for (int i = 0; i < N_MAX; i++) env.set_tap(i, 0);
      expect_commit("sigma2 and zero energy", CAUSE_SIGMA2);
      env.set_sigma2(32'h4980_0000);
      env.set_pri_cycles(0);
      expect_commit("zero energy and budget", CAUSE_ZERO_ENERGY);
      env.write_set(good, 1);

      // BUDGET: PRI_CYCLES = 0 refuses, NEED is then given, NEED passes and NEED - 1 does not
      env.set_pri_cycles(0);
      expect_commit("PRI_CYCLES = 0", CAUSE_BUDGET);
      env.read_need(need);
      info($sformatf("NEED of %s: %0d cycles", good.sprint(), need));
      check(need > 0, $sformatf("NEED %0d is above zero", need));
      env.set_pri_cycles(need);
      expect_commit("PRI_CYCLES = NEED", CAUSE_NONE);
      env.abort();
      env.set_pri_cycles(need - 1);
      expect_commit("PRI_CYCLES = NEED - 1", CAUSE_BUDGET);
      env.set_pri_cycles(24'hFF_FFFF);
      expect_commit("PRI_CYCLES at its maximum", CAUSE_NONE);
      env.read_all();

      // The pending set becomes active at a PRI start; a shadow write after COMMIT reaches only the next one
      env.set_n(5);
      env.set_l(9);
      send_pris(good, 1);
      env.drain();
      env.read_all();
      env.read_taps();
      env.irq_clear(9'h1FF);
      env.read_all();

      // Refused accesses: unmapped, read-only, partial strobes and CMD values
      refused_accesses();
      env.read_all();
      env.read_taps();
      env.irq_clear(9'h010);
      env.rd(REG_IRQ_STATUS, v);
      env.irq_enable(9'h000);
      env.check_quiet();
    endtask

    task refused_accesses();
      bit [11:0] unmapped[] = '{12'h01C, 12'h044, 12'h048, 12'h05C, 12'h084, 12'h08C, 12'h0C8, 12'h0FC, 12'h200,
                                12'h7FC, 12'hFFC};
      bit [11:0] read_only[] = '{REG_ID, REG_STATUS, REG_CAUSE, REG_NEED, REG_ACT_N, REG_ACT_PRI_CYC, REG_ES_LO,
                                 REG_ES_HI, REG_INV_ES, REG_SQRT_ES, REG_CNT_OVERRUN, REG_CNT_RECORDS, REG_PRI_SEQ,
                                 REG_ACT_TAP0, 12'h1FC};
      bit [3:0] strobes[] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
      bit [31:0] cmds[] = '{32'h0, 32'h3, 32'h4, 32'h101, 32'hFFFF_FFFF};
      bit [31:0] v;
      bit err;
      foreach (unmapped[i]) begin
        env.read(unmapped[i], v, err);
        env.write(unmapped[i], 32'hFFFF_FFFF, err);
      end
      foreach (read_only[i]) env.write(read_only[i], 32'h5A5A_5A5A, err);
      foreach (strobes[i]) begin
        env.write(REG_SH_N, 32'h11, err, strobes[i]);
        env.write(REG_SH_TAP0 + 12'h8, 32'h1111_1111, err, strobes[i]);
        env.write(REG_IRQ_ENABLE, 32'h1FF, err, strobes[i]);
        env.write(REG_CMD, CMD_COMMIT, err, strobes[i]);
      end
      foreach (cmds[i]) env.write(REG_CMD, cmds[i], err);
      env.rd(REG_CNT_REFUSED, v);
      env.rd(REG_CMD, v);
    endtask
  endclass

  // Commits and aborts at random points of processing under traffic
  class test_commit_race extends apc_test;
    apc_set_gen gen;
    int pris;
    int spacing;
    bit traffic_done;

    function new(apc_env env);
      super.new(env);
      gen = new();
      gen.max_cells = 96;
      gen.max_l = 48;
      gen.max_n = 16;
      gen.max_k = 2;
    endfunction

    function apc_set next_set();
      apc_set s;
      void'(gen.randomize());
      s = gen.make();
      return s;
    endfunction

    task traffic();
      apc_set s;
      apc_pri_stim p;
      s = make_set(16, 2, 300, 48, 0, 8'hFF);
      for (int i = 0; i < pris; i++) begin
        // long enough for any set the commits can bring
        p = make_pri(420, s, spacing, 2);
        env.send(p);
        while (env.source.queue.size() > 1) env.step();
        // one stall is always held across a PRI start
        if (i == 3) env.sink.stall(env.source.last_start + spacing - 1500, env.source.last_start + spacing + 2500);
      end
      env.wait_sent();
      traffic_done = 1;
    endtask

    // A commit that completes a few cycles either side of the next TUSER beat
    task commit_near_tuser();
      longint due;
      int offset;
      bit err;
      due = env.source.last_start + spacing;
      offset = rand_range(-6, 6);
      while (cycle < due + offset - 4 && !traffic_done) env.step();
      env.commit(err);
    endtask

    task control();
      apc_set s;
      bit err;
      bit [31:0] v;
      while (!traffic_done) begin
        env.step($urandom_range(spacing));
        if (traffic_done) break;
        case ($urandom_range(9))
          0, 1, 2: begin
            s = next_set();
            env.write_set(s);
            env.commit(err);
          end
          3: begin
            // waveform only
            s = env.model.shadow.copy();
            make_taps(s, taps_kind_e'($urandom_range(4)));
            for (int i = 0; i < s.n(); i++) env.set_tap(i, s.tap[i]);
            env.commit(err);
          end
          4: begin
            // registers only
            env.set_k($urandom_range(2));
            env.set_mode($urandom_range(1), $urandom_range(1));
            env.set_sigma2(pick_sigma2(0, 30));
            env.commit(err);
          end
          5, 6: begin
            s = next_set();
            env.write_set(s);
            commit_near_tuser();
          end
          7: env.abort();
          8: begin
            // a stall held across the next PRI boundary
            env.sink.stall(cycle, env.source.last_start + spacing + rand_range(100, spacing / 2));
          end
          default: begin
            env.rd(REG_STATUS, v);
            env.rd(REG_ACT_N + 12'(4 * $urandom_range(8)), v);
            env.rd(REG_PRI_SEQ, v);
            env.rd(REG_CNT_RECORDS, v);
          end
        endcase
      end
    endtask

    task run();
      apc_set s;
      pris = plusarg_int("PRIS", 30);
      spacing = plusarg_int("SPACING", 12000);
      env.reset();
      env.irq_enable(9'h1FF);
      s = make_set(8, 1, 300, 32, 0, 8'h03);
      env.load(s);
      fork
        traffic();
        control();
      join
      env.drain(20000);
      env.check_quiet();
      info($sformatf("commit races %0d, longest command %0d cycles", env.model.commit_races, env.bus.longest_cmd));
    endtask
  endclass

  // Compute budget: NEED against PRI_CYCLES, and PRIs spaced by PRI_CYCLES
  class test_budget extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task point(int n, int k, int l, bit [7:0] chmask, bit alpha_half, int pris, ref real worst);
      apc_set s;
      bit err;
      int need;
      bit [31:0] v;
      real ratio;
      s = make_set(n, k, 50, l, 0, chmask, alpha_half, 0);
      s.set_field(8, 0);
      env.write_set(s);
      env.commit(err);
      check(err, $sformatf("COMMIT with PRI_CYCLES = 0 is refused: %s", s.sprint()));
      env.read_need(need);
      check(need == compute_need(s), $sformatf("NEED %0d, specification %0d", need, compute_need(s)));
      s.set_field(8, need - 1);
      env.set_pri_cycles(need - 1);
      env.commit(err);
      check(err, $sformatf("PRI_CYCLES = NEED - 1 = %0d refused", need - 1));
      env.rd(REG_CAUSE, v);
      check(v == CAUSE_BUDGET, $sformatf("CAUSE %0d is BUDGET", v));
      s.set_field(8, need);
      env.set_pri_cycles(need);
      env.commit(err);
      check(!err, $sformatf("PRI_CYCLES = NEED = %0d accepted", need));
      env.model.lat_value.delete();
      env.model.lat_seq.delete();
      env.model.strict_accept = 1;
      send_pris(s, pris, n_rec_for(s), need);
      env.drain();
      env.model.strict_accept = 0;
      foreach (env.model.lat_value[i]) begin
        ratio = real'(env.model.lat_value[i]) / real'(need);
        if (ratio > worst) worst = ratio;
        check(env.model.lat_value[i] <= need, $sformatf("PRI %0d: last beat %0d cycles after TLAST, NEED %0d",
                                                        env.model.lat_seq[i], env.model.lat_value[i], need));
      end
      env.report_latency($sformatf("N %0d K %0d L %0d mask %02h alpha %0d NEED %0d", n, k, l, chmask, alpha_half,
                                   need), need);
    endtask

    task run();
      real worst;
      worst = 0.0;
      env.reset();
      point(4, 0, 8, 8'h01, 0, 3, worst);
      point(4, 1, 8, 8'h01, 1, 3, worst);
      point(4, 2, 8, 8'h01, 0, 3, worst);
      point(8, 3, 8, 8'h01, 1, 3, worst);
      point(4, 3, 40, 8'h01, 0, 3, worst);
      point(8, 2, 16, 8'h03, 0, 3, worst);
      point(16, 1, 32, 8'h01, 1, 3, worst);
      point(5, 3, 40, 8'h11, 0, 3, worst);
      point(12, 2, 64, 8'hF0, 1, 2, worst);
      point(6, 1, 100, 8'h7F, 0, 2, worst);
      point(32, 0, 1024, 8'hFF, 0, 3, worst);
      point(32, 1, 32, 8'h01, 0, 2, worst);
      env.check_quiet();
      info($sformatf("budget: worst TLAST to last beat over all points %0.4f of PRI_CYCLES", worst));
    endtask
  endclass

  // Eight channels at PRI_CYCLES = 159,900
  class test_throughput extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task run();
      apc_set s;
      int pris, bp, first_only;
      int n[2] = '{16, 32};
      int l[2] = '{192, 32};
      bit [31:0] v;
      pris = plusarg_int("PRIS", 3);
      bp = plusarg_int("BP", 0);
      first_only = plusarg_int("FIRST_ONLY", 0);
      env.reset();
      env.sink.bp_pct = bp;
      for (int i = 0; i < 2; i++) begin
        if (first_only && i > 0) break;
        s = make_set(n[i], 2, 64, l[i], 0, 8'hFF, 0, 0, 32'h4980_0000, 159900);
        env.load(s);
        env.model.lat_value.delete();
        env.model.lat_seq.delete();
        env.model.strict_accept = 1;
        send_pris(s, pris, n_rec_for(s, 40), 159900);
        env.drain();
        env.model.strict_accept = 0;
        foreach (env.model.lat_value[j])
          check(env.model.lat_value[j] <= 159900, $sformatf("PRI %0d: last beat %0d cycles after TLAST",
                                                            env.model.lat_seq[j], env.model.lat_value[j]));
        env.report_latency($sformatf("N %0d K 2 L %0d eight channels, %0d%% backpressure", n[i], l[i], bp), 159900);
        env.rd(REG_CNT_OVERRUN, v);
        check(v == 0, $sformatf("CNT_OVERRUN %0d is zero", v));
      end
      env.check_quiet();
    endtask
  endclass

  // Framing errors, overrun, inactive drops and σ² at both bounds
  class test_errors extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task stray(int beats, bit tlast_at_end = 0);
      apc_pri_stim p;
      p = new();
      for (int t = 0; t < beats; t++) p.add({8{32'($urandom)}}, 0, tlast_at_end && t == beats - 1, $urandom_range(2));
      env.send(p);
    endtask

    task run();
      apc_set s;
      apc_pri_stim p;
      bit [31:0] v;
      env.reset();
      env.irq_enable(9'h1FF);

      // Before any commit: inactive drops, counted per enabled channel of the shadow set
      stray(3);
      s = make_set(8, 1, 20, 24, 0, 8'h0F);
      send_pris(s, 2, 40);
      env.drain();
      env.read_all();
      env.set_chmask(8'h0F);
      send_pris(s, 2, 40);
      env.drain();
      env.read_all();
      env.irq_clear(9'h1FF);

      env.load(s);
      // stray beats with and without TLAST, a PRI cut by the next TUSER, a one-beat PRI, gaps
      stray(2, 1);
      p = make_pri(60, s);
      p.tlast[59] = 0;
      env.send(p);
      send_pris(s, 1, 50, 0, 30);
      p = make_pri(1, s);
      env.send(p);
      stray(4);
      p = make_pri(45, s);
      p.tuser[0] = 1;
      p.tlast[20] = 1;  // the beats after it lie outside a PRI
      env.send(p);
      send_pris(s, 1, 44, 0, 50);
      env.drain();
      env.read_all();
      env.irq_clear(9'h1FF);
      env.read_all();

      // Overrun: output held until PRIs drop, then released
      s = make_set(8, 1, 20, 64, 0, 8'hA5);
      env.load(s);
      env.sink.hold = 1;
      send_pris(s, 6, n_rec_for(s), 400);
      env.wait_sent();
      env.step(3000);
      env.read_all();
      env.sink.hold = 0;
      env.drain(30000);
      env.read_all();
      check(env.model.records_dropped_overrun > 0, $sformatf("the held output made PRIs drop (%0d records)",
                                                             env.model.records_dropped_overrun));
      env.irq_clear(9'h1FF);

      // σ² at both bounds
      s = make_set(8, 2, 10, 40, 0, 8'h18, 0, 0, SIGMA2_MIN);
      env.load(s);
      send_pris(s, 2);
      s = make_set(8, 2, 10, 40, 0, 8'h18, 1, 1, SIGMA2_MAX);
      env.drain();
      env.load(s);
      send_pris(s, 2);
      env.drain();
      env.check_quiet();
    endtask
  endclass

  // Three PRIs of 80 beats back to back at PRI_CYCLES = NEED, so the third finds the first one's bank
  // still busy and is dropped. With_pending commits a second set between the second and third PRI
  // starts, which the dropped start takes and whose channels it counts.
  class test_overrun_drop extends apc_test;
    localparam int PRI_BEATS = 80;
    localparam real NOISE_RMS = 4.0;
    localparam bit [31:0] SIGMA2_16 = 32'h4180_0000;

    bit with_pending;

    function new(apc_env env);
      super.new(env);
    endfunction

    // Complex noise at NOISE_RMS and two echoes of the waveform, 40 and 20 dB above it per sample
    function apc_pri_stim noisy_pri(apc_set s);
      apc_pri_stim p;
      real re[PRI_BEATS], im[PRI_BEATS];
      real level_db[2] = '{40.0, 20.0};
      real amp, phase, a_re, a_im;
      int at;
      p = new();
      for (int t = 0; t < PRI_BEATS; t++) p.add('0, t == 0, t == PRI_BEATS - 1);
      for (int c = 0; c < NUM_CH; c++) begin
        for (int t = 0; t < PRI_BEATS; t++) begin
          re[t] = NOISE_RMS / $sqrt(2.0) * gauss();
          im[t] = NOISE_RMS / $sqrt(2.0) * gauss();
        end
        for (int e = 0; e < 2; e++) begin
          at = rand_range(s.r0(), PRI_BEATS - s.n());
          amp = NOISE_RMS * $pow(10.0, level_db[e] / 20.0) / $sqrt(real'(s.energy()) / s.n());
          phase = 2.0 * PI * uniform01();
          a_re = amp * $cos(phase);
          a_im = amp * $sin(phase);
          for (int i = 0; i < s.n(); i++) begin
            re[at+i] += a_re * s.tap_re(i) - a_im * s.tap_im(i);
            im[at+i] += a_re * s.tap_im(i) + a_im * s.tap_re(i);
          end
        end
        for (int t = 0; t < PRI_BEATS; t++) p.set_sample(t, c, clip16(re[t]), clip16(im[t]));
      end
      return p;
    endfunction

    function apc_set drop_set(bit [7:0] chmask);
      apc_set s;
      s = make_set(8, 2, 10, 64, 0, chmask, 0, 0, SIGMA2_16);
      s.set_field(8, compute_need(s));
      return s;
    endfunction

    task run();
      string names[NUM_CNT] = '{"CNT_OVERRUN", "CNT_INACT", "CNT_FRAMING", "CNT_SAT", "CNT_REFUSED",
                                "CNT_COMMIT_REF", "CNT_RECORDS", "CNT_CLAMP", "CNT_FPSAT"};
      int expected[NUM_CNT];
      apc_set first, second;
      bit [31:0] v;
      bit err;
      int need, work;

      env.reset();
      env.irq_enable(9'h1FF);
      first = drop_set(8'h81);
      info($sformatf("set %s", first.sprint()));
      env.load(first);
      env.read_need(need);
      check(need == first.pri_cycles(), $sformatf("NEED %0d equals PRI_CYCLES %0d", need, first.pri_cycles()));

      // Solver work of one PRI, K · n · ceil(L/32) batches, against the 81 cycles from the first
      // TLAST to the third TUSER
      work = first.k() * first.num_ch() * ceil_div(first.l(), 32) * t_batch(first.n());
      check(work > PRI_BEATS + 1, $sformatf("first PRI's bank busy for at least %0d cycles after its TLAST", work));

      // Shadow writes after a COMMIT reach only the next COMMIT
      if (with_pending) begin
        second = drop_set(8'h89);
        make_taps(second, TAPS_PHASE);
        info($sformatf("pending set %s", second.sprint()));
        env.write_set(second);
      end

      repeat (3) env.send(noisy_pri(first));
      if (with_pending) begin
        while (env.model.pris_started < 2) env.step();
        env.commit(err);
        check(!err, "COMMIT between the second and third PRI starts accepted");
        check(env.model.pris_started == 2 && env.model.pending != null,
              "second set pending at the third PRI start");
      end
      env.drain();

      expected = '{default: 0};
      expected[CNT_OVERRUN] = with_pending ? second.num_ch() : first.num_ch();
      expected[CNT_RECORDS] = 2 * first.num_ch();
      check(env.model.records_out == expected[CNT_RECORDS] &&
            env.model.out_ch_seen[0] == 2 && env.model.out_ch_seen[7] == 2,
            $sformatf("%0d records out, two on channel 0 and two on channel 7", env.model.records_out));
      check(env.model.records_dropped_overrun == expected[CNT_OVERRUN],
            $sformatf("third PRI dropped, %0d records", env.model.records_dropped_overrun));
      env.check_quiet();
      for (int i = 0; i < NUM_CNT; i++) begin
        env.rd(REG_CNT_OVERRUN + 12'(4 * i), v);
        check(v == expected[i], $sformatf("%s reads %0d, expected %0d", names[i], v, expected[i]));
      end
      env.rd(REG_PRI_SEQ, v);
      check(v == 3, $sformatf("PRI_SEQ reads %0d after three PRI starts", v));
      env.rd(REG_IRQ_STATUS, v);
      check(v == ((1 << IRQ_DROP_OVERRUN) | (1 << IRQ_SWAP_DONE)),
            $sformatf("IRQ_STATUS %03h shows DROP_OVERRUN and SWAP_DONE alone", v));
      env.rd(REG_STATUS, v);
      check(v[1:0] == 2'b01, $sformatf("STATUS %08h shows an active set and none pending", v));
      env.rd(REG_ACT_N + 12'h1C, v);
      check(v == (with_pending ? second.chmask() : first.chmask()),
            $sformatf("ACT_CHMASK %02h is that of the %s set", v, with_pending ? "second" : "first"));

      // The set that the dropped start made active runs the next PRI
      if (with_pending) begin
        env.send(noisy_pri(second));
        env.drain();
        check(env.model.records_out == expected[CNT_RECORDS] + second.num_ch(),
              $sformatf("%0d records out after a PRI of the second set", env.model.records_out));
        env.check_quiet();
      end
    endtask
  endclass

  class test_overrun_drop_pending extends test_overrun_drop;
    function new(apc_env env);
      super.new(env);
      with_pending = 1;
    endfunction
  endclass

  // Reset in mid-traffic and the first cycle after it
  class test_reset extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task first_cycle();
      apc_pri_stim p;
      bit [31:0] v;
      bit err, cut;
      // both accesses start in the cycle after the release
      p = new();
      p.add({8{32'h0001_0002}}, 0, 0);
      env.source.queue.push_back(p);
      env.sys.rst_ni = 1'b0;
      env.step(3);
      env.sys.rst_ni = 1'b1;
      env.step(RESET_LATENCY - 1);
      // the source and port drive from the next rising edge, the first cycle out of reset
      fork
        begin
          @(posedge env.sys.clk_i);
          #0.1;
          env.bus.access(0, REG_ID, '0, 4'h0, v, err, cut);
          check(v == ID_VALUE && !err && !cut, "ID read in the first cycle after reset");
        end
        begin
          p = new();
          p.add({8{32'h0003_0004}}, 1, 1);
          env.send(p);
        end
      join
      env.drain();
      env.read_all();
    endtask

    task run();
      apc_set s;
      bit [31:0] v;
      bit err;
      env.reset();
      env.read_all();
      env.read_taps();

      // mid-record on the output
      s = make_set(8, 1, 30, 64, 0, 8'hFF);
      env.load(s);
      env.irq_enable(9'h1FF);
      send_pris(s, 2);
      env.sink.bp_pct = 60;
      while (env.model.beats_out < 100) env.step();
      env.reset(5);
      env.sink.bp_pct = 0;
      env.read_all();
      env.read_taps();
      env.load(s);
      send_pris(s, 1);
      env.drain();
      env.read_all();

      // mid-PRI on the input; the rest of the PRI comes after reset as stray beats
      send_pris(s, 1, 400);
      env.step(150);
      env.reset(2);
      env.read_all();
      env.load(s);
      send_pris(s, 1);
      env.drain();
      env.read_all();

      // mid-COMMIT
      env.write_set(s);
      fork
        env.commit(err);
        begin
          while (!(env.apb.psel && env.apb.penable)) env.step();
          env.step(1);
          env.sys.rst_ni = 1'b0;
          env.step(2);
          env.sys.rst_ni = 1'b1;
        end
      join
      env.step(RESET_LATENCY + 2);
      env.read_all();
      env.read_taps();
      send_pris(s, 1);
      env.drain();
      env.read_all();

      // an APB and an AXIS access in the first cycle after reset
      first_cycle();
      env.check_quiet();
    endtask
  endclass

  // Constrained-random commits, aborts, backpressure, framing errors and resets
  class test_random_soak extends apc_test;
    apc_set_gen gen;

    function new(apc_env env);
      super.new(env);
      gen = new();
      gen.max_cells = 128;
      gen.max_l = 64;
    endfunction

    task run();
      apc_set s;
      apc_pri_stim p;
      bit err;
      bit [31:0] v;
      int steps, n_rec, spacing;
      steps = plusarg_int("STEPS", 150);
      env.reset();
      void'(gen.randomize());
      s = gen.make();
      env.load(s);
      for (int i = 0; i < steps; i++) begin
        case ($urandom_range(19))
          0, 1, 2, 3: begin
            void'(gen.randomize());
            s = gen.make();
            env.write_set(s);
            env.commit(err);
          end
          4: env.abort();
          5: env.sink.bp_pct = $urandom_range(1) ? 0 : $urandom_range(60);
          6: env.sink.stall(cycle, cycle + $urandom_range(8000, 100));
          7: begin
            p = new();
            repeat ($urandom_range(4, 1)) p.add({8{32'($urandom)}}, 0, $urandom_range(3) == 0, $urandom_range(3));
            env.send(p);
          end
          8: begin
            // a PRI cut short by the next TUSER
            s = env.model.shadow;
            p = make_pri($urandom_range(300, 1), s, 0, 10);
            p.tlast[p.beats()-1] = 0;
            env.send(p);
          end
          9: begin
            env.wait_sent();
            env.step($urandom_range(3000));
            env.reset($urandom_range(4, 1));
            void'(gen.randomize());
            s = gen.make();
            env.load(s);
          end
          10: env.irq_enable(9'($urandom));
          11: env.irq_clear(9'($urandom));
          12: begin
            env.rd(REG_ACT_N + 12'(4 * $urandom_range(8)), v);
            env.rd(REG_CNT_OVERRUN + 12'(4 * $urandom_range(8)), v);
            env.rd(REG_IRQ_STATUS, v);
            env.rd(REG_STATUS, v);
          end
          13: env.write(12'($urandom_range(1023) * 4), $urandom, err, 4'($urandom));
          default: begin
            s = env.model.shadow;
            n_rec = (s.span() > 0 && s.span() < 4200) ? s.span() + $urandom_range(40) : $urandom_range(600, 1);
            spacing = $urandom_range(1) ? 0 : $urandom_range(20000);
            p = make_pri(n_rec, s, spacing, $urandom_range(1) ? 0 : 10);
            env.send(p);
            while (env.source.queue.size() > 2) env.step();
          end
        endcase
      end
      env.sink.bp_pct = 0;
      env.drain(30000);
      env.read_all();
      env.irq_clear(9'h1FF);
      env.check_quiet();
    endtask
  endclass

  // A case folder: set, taps and input from files, output beats to +DUMP
  class test_file_case extends apc_test;
    function new(apc_env env);
      super.new(env);
    endfunction

    task run();
      string folder, key, line;
      int fd, value, count, num_pri, n_rec, pri_cycles, bp, re, im, t, pri;
      int vals[16];
      bit [31:0] word;
      apc_set s;
      apc_pri_stim p;
      apc_pri_stim pris[$];

      folder = plusarg_str("CASE", "");
      if (folder == "") $fatal(1, "file_case needs +CASE=<folder>");
      // a bare name is a folder of dv/apc/tests/cases, anything with a slash a path
      begin
        bit has_slash;
        has_slash = 0;
        for (int i = 0; i < folder.len(); i++) if (folder[i] == "/") has_slash = 1;
        if (!has_slash) folder = {"dv/apc/tests/cases/", folder};
      end
      s = new();
      num_pri = 1;
      n_rec = 0;
      pri_cycles = 24'hFF_FFFF;
      bp = 0;

      fd = $fopen({folder, "/config.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/config.txt", folder);
      while ($fgets(line, fd)) begin
        if (line.len() < 2) continue;
        if ($sscanf(line, "%s", key) != 1) continue;
        if (key == "sigma2") begin
          count = $sscanf(line, "%s %h", key, word);
          value = 0;
        end else begin
          count = $sscanf(line, "%s %d", key, value);
        end
        if (count != 2) $fatal(1, "config.txt: unparsed line '%s'", line);
        case (key)
          "n": s.set_field(0, value);
          "k": s.set_field(1, value);
          "alpha_half": s.set_field(2, {s.field[2][1], value[0]});
          "gc": s.set_field(2, {value[0], s.field[2][0]});
          "sigma2": s.set_field(3, word);
          "r0": s.set_field(4, value);
          "l": s.set_field(5, value);
          "m": s.set_field(6, value);
          "chmask": s.set_field(7, value);
          "pri_cycles": pri_cycles = value;
          "num_pri": num_pri = value;
          "n_rec": n_rec = value;
          "backpressure_pct": bp = value;
          default: $fatal(1, "config.txt: unknown key %s", key);
        endcase
      end
      $fclose(fd);
      s.set_field(8, pri_cycles);
      if (n_rec < 1) $fatal(1, "config.txt gives no n_rec");

      fd = $fopen({folder, "/taps.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/taps.txt", folder);
      for (int i = 0; i < N_MAX; i++) s.tap[i] = '0;
      t = 0;
      while ($fgets(line, fd)) begin
        if (line.len() < 2) continue;
        if ($sscanf(line, "%d %d", re, im) != 2) $fatal(1, "taps.txt: unparsed line '%s'", line);
        if (t >= N_MAX) $fatal(1, "taps.txt: more than %0d taps", N_MAX);
        s.set_tap(t, re, im);
        t++;
      end
      $fclose(fd);
      if (t != s.n()) $fatal(1, "taps.txt holds %0d taps, N is %0d", t, s.n());

      fd = $fopen({folder, "/input.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/input.txt", folder);
      for (pri = 0; pri < num_pri; pri++) begin
        p = new();
        p.spacing = pri_cycles;
        for (t = 0; t < n_rec; t++) begin
          if (!$fgets(line, fd)) $fatal(1, "input.txt ends at PRI %0d line %0d", pri, t);
          if ($sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", vals[0], vals[1], vals[2], vals[3],
                      vals[4], vals[5], vals[6], vals[7], vals[8], vals[9], vals[10], vals[11], vals[12], vals[13],
                      vals[14], vals[15]) != 16)
            $fatal(1, "input.txt: unparsed line '%s'", line);
          p.add('0, t == 0, t == n_rec - 1);
          for (int c = 0; c < NUM_CH; c++) p.set_sample(t, c, vals[2*c], vals[2*c+1]);
        end
        pris.push_back(p);
      end
      $fclose(fd);

      info($sformatf("case %s: %s, %0d PRIs of %0d beats, %0d%% backpressure", folder, s.sprint(), num_pri, n_rec, bp));
      env.reset();
      env.sink.bp_pct = bp;
      env.load(s);
      foreach (pris[i]) env.send(pris[i]);
      env.drain(20000);
      env.sink.bp_pct = 0;
      check(env.model.records_out == longint'(num_pri) * s.num_ch(),
            $sformatf("%0d records out, expected %0d", env.model.records_out, num_pri * s.num_ch()));
      env.check_quiet();
    endtask
  endclass

  function automatic apc_test create_test(string name, apc_env env);
      case (name)
      "smoke": begin
        test_smoke t = new(env);
        return t;
      end
      "corners": begin
        test_corners t = new(env);
        return t;
      end
      "commit_checks": begin
        test_commit_checks t = new(env);
        return t;
      end
      "commit_race": begin
        test_commit_race t = new(env);
        return t;
      end
      "budget": begin
        test_budget t = new(env);
        return t;
      end
      "throughput": begin
        test_throughput t = new(env);
        return t;
      end
      "errors": begin
        test_errors t = new(env);
        return t;
      end
      "reset": begin
        test_reset t = new(env);
        return t;
      end
      "overrun_drop": begin
        test_overrun_drop t = new(env);
        return t;
      end
      "overrun_drop_pending": begin
        test_overrun_drop_pending t = new(env);
        return t;
      end
      "random_soak": begin
        test_random_soak t = new(env);
        return t;
      end
      "file_case": begin
        test_file_case t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endpackage
