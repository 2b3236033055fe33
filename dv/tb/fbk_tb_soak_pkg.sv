// Constrained-random top-level soak
package fbk_tb_soak_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_model_pkg::*;
  import fbk_tb_pkg::*;
  import fbk_tb_feature_pkg::*;

  // Register set of one group, on top of the sizes and commit limits of fbk_cfg
  class fbk_soak_cfg extends fbk_cfg;
    rand bit          real_pick;
    rand int unsigned gate_start_pick;
    rand int unsigned gate_len_pick;

    constraint c_soak {
      l_u <= 1200;
      gate_start_pick <= (n_rec << u_log2) + 32;
      gate_len_pick <= (n_rec << u_log2) + 32;
    }

    function void post_randomize();
      real_mode = real_pick;
      gate_start = gate_start_pick;
      gate_len = gate_len_pick;
    endfunction

    function fbk_soak_cfg clone();
      fbk_soak_cfg c;
      c = new();
      c.nfft_log2 = nfft_log2;
      c.u_log2 = u_log2;
      c.l_u = l_u;
      c.m = m;
      c.n_rec = n_rec;
      c.fill = fill;
      c.zmf = zmf;
      c.ch_mask = ch_mask;
      c.pri_cycles = pri_cycles;
      c.real_mode = real_mode;
      c.gate_start = gate_start;
      c.gate_len = gate_len;
      return c;
    endfunction

    function regset_t regset();
      regset_t rs;
      rs = '0;
      rs.m = m;
      rs.n_rec = n_rec;
      rs.real_mode = real_mode;
      rs.zmf = zmf;
      rs.ch_mask = ch_mask;
      rs.gate_start = gate_start;
      rs.gate_len = gate_len;
      rs.pri_cycles = pri_cycles;
      return rs;
    endfunction

    function wavecfg_t wavecfg();
      wavecfg_t wc;
      wc.nfft_log2 = nfft_log2;
      wc.u_log2 = u_log2;
      wc.l_u = l_u;
      return wc;
    endfunction
  endclass

  typedef enum int {
    FEAT_REG_COMMIT,
    FEAT_SWAP,
    FEAT_BURST_COMMIT,
    FEAT_REFUSE,
    FEAT_ABORT,
    FEAT_STALL,
    FEAT_FRAMING,
    FEAT_OVERRUN,
    FEAT_RESET
  } soak_feature_e;

  localparam int SOAK_FEATURES = 9;

  typedef struct {
    bit          wave;
    bit          in_burst;
    int unsigned refusals;
    bit          abort;
    bit          stall;
    bit          framing;
    bit          overrun;
    bit          reset;
    int unsigned pris;
    int unsigned bp_pct;
  } soak_plan_t;

  class fbk_test_random_soak extends fbk_feature_test;
    int unsigned num_groups;

    // Background processes
    bit          paused;
    bit          reader_busy;
    bit          feeding;
    int unsigned feed_left;
    bit          feed_until_swap;
    int unsigned inject_framing;
    int unsigned inject_overrun;
    int unsigned bp_pct;
    longint unsigned last_need;

    // Records out per channel since the last reset, from TLAST beats
    int unsigned rec_out[NUM_CH];
    longint unsigned rec_total;
    longint unsigned starts_total;
    fbk_pri      last_pushed;
    longint unsigned irq_checked;
    longint unsigned irq_missed;
    int unsigned irq_rises[IRQ_W];

    fbk_replica  rep_last;

    // Tally
    longint unsigned t_starts;
    longint unsigned t_accepted;
    longint unsigned t_inact;
    longint unsigned t_overrun;
    longint unsigned t_framing;
    longint unsigned t_short;
    int unsigned t_reg_ok;
    int unsigned t_wave_ok;
    int unsigned t_refused[16];
    int unsigned t_swaps;
    int unsigned t_swaps_in_flight;
    int unsigned t_aborts;
    int unsigned t_resets;
    int unsigned epoch;
    int unsigned t_stalls;
    int unsigned t_burst_commits;
    int unsigned t_overrun_bursts;
    int unsigned t_framing_injected;
    int unsigned t_edge_commits;
    int unsigned t_clean_groups;
    int unsigned feature_hits[SOAK_FEATURES];
    int          swap_seq;

    // Per-group notes for the summary line
    string       g_commit;
    string       g_refused;

    function new(fbk_env env);
      super.new(env, 60_000_000);
    endfunction

    // Background processes

    // TLAST beats per channel, for the accounting at the end of each group, and PRI starts over all resets
    task count_records();
      forever begin
        @(negedge env.sys.clk_i);
        if (env.sys.rst_ni && env.out_vif.tvalid && env.out_vif.tready && env.out_vif.tlast) begin
          rec_out[env.out_vif.tuser[2:0]]++;
          rec_total++;
        end
        if (env.sys.rst_ni && env.cycles_out_of_reset >= RESET_LATENCY && env.in_vif.tvalid && env.in_vif.tready &&
            env.in_vif.tuser)
          starts_total++;
      end
    endtask

    // irq_o against the model's IRQ_STATUS and IRQ_ENABLE whenever every enabled cause is one whose
    // timing the model knows. irq_o is taken after the model has seen the cycle's port events, and is
    // compared with the bits the model holds for that cycle, because a refused commit sets its bit at
    // the edge before the access that reports it. Causes whose timing the model leaves open are not
    // checked here, because asking the model which they are walks every PRI of the epoch.
    localparam bit [IRQ_W-1:0] IRQ_TIMED = (1 << IRQ_DROP_INACTIVE) | (1 << IRQ_FRAMING) | (1 << IRQ_REFUSED_WRITE) |
                                           (1 << IRQ_WLAST) | (1 << IRQ_COMMIT_REFUSE) | (1 << IRQ_SWAP_DONE);

    task check_irq();
      bit known;
      bit pred;
      bit agreed;
      int s;
      bit [IRQ_W-1:0] shown;
      bit [IRQ_W-1:0] shown_last;
      known = 0;
      agreed = 1;
      shown_last = '0;
      forever begin
        @(negedge env.sys.clk_i);
        #0.01;
        if (!env.sys.rst_ni || env.cycles_out_of_reset < RESET_LATENCY + 1) begin
          known = 0;
          agreed = 1;
          continue;
        end
        if (known) begin
          shown = env.model.view_now.irq & env.model.view_now.enable;
          pred = |shown;
          irq_checked++;
          for (int b = 0; b < IRQ_W; b++) if (shown[b] && !shown_last[b]) irq_rises[b]++;
          shown_last = shown;
          if (env.sys.irq !== pred) begin
            irq_missed++;
            if (agreed)
              check(0, $sformatf("irq_o %b, model %b from IRQ_STATUS %03h and IRQ_ENABLE %03h", env.sys.irq, pred,
                                 env.model.view_now.irq, env.model.view_now.enable));
            agreed = 0;
          end else begin
            agreed = 1;
          end
        end else begin
          shown_last = '1;
        end

        // Whether the bits the model will hold for the next cycle are exact
        known = (env.model.irq_enable & ~IRQ_TIMED) == 0 && (env.model.irq_unknown & env.model.irq_enable) == 0 &&
                !(env.model.irq_enable[IRQ_COMMIT_REFUSE] && env.model.computing_slot(s));
      end
    endtask

    // Random register reads, stray W1C clears and an occasional unmapped read, each checked by the model.
    // Noise words are read only where the model's fallback can tell their candidates (verification
    // document, Models): while records are still predicted and every record in flight has enough bins,
    // or once the output has been quiet for a while.
    task reader();
      bit [11:0] addr[] = '{REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CAUSE, REG_SH_M, REG_SH_NREC,
                            REG_SH_MODE, REG_SH_CHMASK, REG_SH_GATE_ST, REG_SH_GATE_LEN, REG_SH_PRI_CYC, REG_SH_NFFT,
                            REG_SH_U, REG_SH_LU, REG_ACT_M, REG_ACT_NREC, REG_ACT_MODE, REG_ACT_CHMASK,
                            REG_ACT_WAVE, REG_SLOT0_EU_LO, REG_SLOT0_EU_HI, REG_SLOT0_G, REG_SLOT1_EU_LO,
                            REG_SLOT1_EU_HI, REG_SLOT1_G, REG_CNT_OVERRUN, REG_CNT_INACT, REG_CNT_FRAMING,
                            REG_CNT_SHORT, REG_CNT_SAT, REG_CNT_REFUSED, REG_CNT_WLAST, REG_CNT_RECORDS,
                            REG_PRI_SEQ};
      bit [31:0] data;
      bit [31:0] clear;
      bit        err;
      int unsigned c;
      forever begin
        wait_cycles($urandom_range(600, 40));
        if (paused) continue;
        reader_busy = 1;
        case ($urandom_range(19))
          0: begin
            clear = $urandom & 32'h5FF;
            clear[IRQ_SHADOW_READY] = 1'b0;
            write_reg(REG_IRQ_STATUS, clear, err);
          end
          1: env.apb_drv.access(1'b0, 12'h0E0 + 4 * $urandom_range(3), '0, 4'h0, data, err);
          2, 3: begin
            if (noise_safe()) begin
              c = $urandom_range(NUM_CH - 1);
              for (int w = 0; w < 4; w++) read(REG_NOISE_BASE + 16 * c + 4 * w, data);
            end
          end
          default: read(addr[$urandom_range(addr.size() - 1)], data);
        endcase
        reader_busy = 0;
      end
    endtask

    function bit noise_safe();
      int unsigned least;
      if (env.model.expected.size() == 0)
        return env.out_mon.seen.size() == 0 && cycle - env.out_mon.last_beat_cycle > 100;
      least = 1 << 30;
      foreach (env.model.pris[i]) begin
        if (env.model.pris[i].dropped) continue;
        foreach (env.model.pris[i].record_end[r]) begin
          int unsigned length;
          length = env.model.pris[i].record_end[r] - ((r == 0) ? 0 : env.model.pris[i].record_end[r-1]);
          if (length < least) least = length;
        end
      end
      return least >= 64;
    endfunction

    // PRI length and spacing for the set that the next PRI start will use
    function regset_t next_set(output bit valid);
      valid = env.model.act_valid;
      if (env.model.pend_valid &&
          (!env.model.pend_wave || env.model.slot_state[env.model.pend_slot] == SLOT_READY)) begin
        valid = 1;
        return env.model.pend_rs;
      end
      return env.model.act_rs;
    endfunction

    function int unsigned next_spacing();
      longint need;
      longint spacing;
      need = 30000;
      if (env.model.act_valid) need = env.model.act_rs.pri_cycles;
      if (env.model.pend_valid && env.model.pend_rs.pri_cycles > need) need = env.model.pend_rs.pri_cycles;
      spacing = (last_need > need) ? last_need : need;
      last_need = need;
      if (bp_pct > 5) spacing = spacing * 95 / (100 - bp_pct) + 1;
      return spacing;
    endfunction

    // One PRI at a time, handed over once the last has been sent, so that its length follows the set it
    // will meet and the driver holds it alone while it waits out its spacing. A PRI left open for a
    // framing error is always followed by a normal one, which closes it.
    task feeder();
      regset_t     rs;
      bit          valid;
      int unsigned n_rec;
      int unsigned spacing;
      int unsigned fast;
      forever begin
        wait_cycles(1);
        if (paused || !feeding || !env.in_drv.idle_now()) continue;
        if (feed_left == 0 && !feed_until_swap) continue;
        rs = next_set(valid);
        n_rec = valid ? rs.n_rec : $urandom_range(300, 20);
        spacing = next_spacing();

        // Overrun: PRIs as fast as their beats allow, once a set is active
        if (inject_overrun > 0 && valid) begin
          fast = $urandom_range(120, 10);
          repeat (inject_overrun) push_pri(stim.make_pri(n_rec, n_rec + fast));
          feed_left = (feed_left > inject_overrun) ? feed_left - inject_overrun : 0;
          inject_overrun = 0;
          t_overrun_bursts++;
          continue;
        end

        // Framing errors: stray beats, a PRI closed by the next TUSER, short and long PRIs
        if (inject_framing > 0 && feed_left >= 1) begin
          inject_framing--;
          t_framing_injected++;
          case ($urandom_range((feed_left >= 2) ? 4 : 3))
            0: begin
              push_pri(stim.make_pri($urandom_range(3, 1), 0, 0, 0));
              continue;
            end
            4: push_pri(stim.make_pri($urandom_range(n_rec + 20, 1), spacing, 1, 0));
            1: push_pri(stim.make_pri(n_rec + $urandom_range(60, 1), spacing));
            2: push_pri(stim.make_pri((n_rec > 1) ? $urandom_range(n_rec - 1, 1) : 1, spacing));
            default: push_pri(stim.make_pri(1, spacing));
          endcase
        end else begin
          push_pri(stim.make_pri(n_rec, spacing));
        end
        if (feed_left > 0) feed_left--;
      end
    endtask

    task push_pri(fbk_pri pri);
      last_pushed = pri;
      send_pri(pri);
    endtask

    task pause();
      paused = 1;
      while (reader_busy || env.apb_drv.requests.size() > 0) wait_cycles(1);
    endtask

    // Register set draw

    // Index 0 to 3 with the given weights
    function int unsigned pick(int unsigned w0, int unsigned w1, int unsigned w2, int unsigned w3 = 0);
      int unsigned r;
      r = $urandom_range(w0 + w1 + w2 + w3 - 1);
      if (r < w0) return 0;
      if (r < w0 + w1) return 1;
      if (r < w0 + w1 + w2) return 2;
      return 3;
    endfunction

    // New sizes for a waveform commit, or the active slot's sizes for a register commit. The mask, the
    // mode, M, N_rec, the gate and the margin over the budget are drawn every time.
    function fbk_soak_cfg draw(bit wave);
      fbk_soak_cfg cfg;
      int unsigned n;
      int unsigned u;
      int unsigned l_u_fixed;
      int unsigned gain_loaded;
      bit [7:0]    mask;
      bit          window;
      bit          ok;
      cfg = new();
      if (wave) begin
        n = 8 + pick(3, 4, 3, 1);
        u = pick(3, 3, 2, 2);
        if (n + u > 13) u = 13 - n;
        l_u_fixed = 0;
        gain_loaded = 8192;
      end else begin
        n = env.model.slot_cfg[env.model.act_slot].nfft_log2;
        u = env.model.slot_cfg[env.model.act_slot].u_log2;
        l_u_fixed = env.model.slot_cfg[env.model.act_slot].l_u;
        gain_loaded = env.model.gain_len[env.model.act_slot];
      end
      // The window is picked beforehand, as the fill rule leaves the ZMF window far more solutions
      mask = ($urandom_range(2) == 0) ? 8'hFF : 8'($urandom_range(254, 1));
      window = $urandom_range(1);
      ok = cfg.randomize() with {
        nfft_log2 == local::n;
        u_log2 == local::u;
        ch_mask == local::mask;
        zmf == local::window;
        local::l_u_fixed != 0 -> l_u == local::l_u_fixed;
        zmf -> (m << u_log2) <= local::gain_loaded;
      };
      if (!ok)
        ok = cfg.randomize() with {
          nfft_log2 == local::n;
          u_log2 == local::u;
          ch_mask == local::mask;
          local::l_u_fixed != 0 -> l_u == local::l_u_fixed;
          zmf == 0;
        };
      if (!ok) $fatal(1, "no register set for N_fft %0d U %0d L_u %0d", 1 << n, 1 << u, l_u_fixed);

      // At the budget, or above it by up to a half
      case (pick(4, 4, 2))
        0: cfg.pri_cycles = cfg.budget();
        1: cfg.pri_cycles = cfg.budget() + cfg.budget() * $urandom_range(10, 1) / 100;
        default: cfg.pri_cycles = cfg.budget() + cfg.budget() * $urandom_range(50, 11) / 100;
      endcase
      check(cfg.legal(), $sformatf("drawn register set %s is legal", cfg.sprint()));
      return cfg;
    endfunction

    // The testbench's budget against the model's rule: met at the need and missed one cycle below
    function void check_budget_rule(fbk_soak_cfg cfg);
      int unsigned need;
      need = cfg.budget();
      check(fbk_model::budget_ok(cfg.num_ch(), cfg.nfft_log2, cfg.u_log2, cfg.real_mode, cfg.n_rec, need) &&
            !fbk_model::budget_ok(cfg.num_ch(), cfg.nfft_log2, cfg.u_log2, cfg.real_mode, cfg.n_rec, need - 1),
            $sformatf("budget of %s is %0d cycles by the testbench and by the model", cfg.sprint(), need));
    endfunction

    // A register set that the commit checks refuse for the given cause, or null when the sizes leave
    // no such set
    function fbk_soak_cfg make_bad(fbk_soak_cfg good, cause_e cause, bit wave, int unsigned gain_loaded);
      fbk_soak_cfg bad;
      bad = good.clone();
      case (cause)
        CAUSE_BUDGET: begin
          bad.pri_cycles = good.budget() - 1;
          if ($urandom_range(2) == 0) bad.pri_cycles -= $urandom_range(good.budget() / 3);
          return bad;
        end
        CAUSE_MASK: begin
          bad.ch_mask = 0;
          return bad;
        end
        CAUSE_RANGE: begin
          case ($urandom_range(wave ? 2 : 1))
            0: bad.m = bad.n_rec + $urandom_range(3);
            1: bad.n_rec = bad.nfft() + 1 + $urandom_range(100);
            default: bad.l_u = bad.upsample() * bad.nfft() + 1;
          endcase
          if (bad.m > 4095) bad.m = 4095;
          if (bad.range_ok()) return null;
          return bad;
        end
        CAUSE_FILL: begin
          repeat (64) begin
            bad = good.clone();
            bad.zmf = $urandom_range(1);
            if (wave && $urandom_range(1)) bad.l_u = $urandom_range(bad.upsample() * bad.nfft(), 2);
            bad.n_rec = $urandom_range(bad.nfft(), 2);
            bad.m = $urandom_range(bad.n_rec - 1);
            if (bad.range_ok() && !bad.fill_ok() && bad.ch_mask != 0) return bad;
          end
          return null;
        end
        CAUSE_GAIN_LEN: begin
          if (wave) return null;
          repeat (64) begin
            bad = good.clone();
            bad.zmf = 1;
            bad.n_rec = $urandom_range(bad.nfft(), 2);
            bad.m = $urandom_range(bad.n_rec - 1);
            if (bad.range_ok() && bad.fill_ok() && (bad.m << bad.u_log2) > gain_loaded) begin
              bad.pri_cycles = bad.budget() + 100;
              return bad;
            end
          end
          return null;
        end
        default: return null;
      endcase
    endfunction

    // Refused commit of a bad copy, its cause read back, and the model's checks on the same set
    task try_refusal(fbk_soak_cfg good, bit wave);
      cause_e      choice[$] = '{CAUSE_BUDGET, CAUSE_BUDGET, CAUSE_MASK, CAUSE_RANGE, CAUSE_FILL, CAUSE_GAIN_LEN};
      fbk_soak_cfg bad;
      cause_e      cause;
      bit [3:0]    causes[$];
      bit          err;
      int unsigned gain_loaded;
      gain_loaded = env.model.act_valid ? env.model.gain_len[env.model.act_slot] : 0;
      choice.shuffle();
      bad = null;
      foreach (choice[i]) begin
        bad = make_bad(good, choice[i], wave, gain_loaded);
        if (bad != null) begin
          cause = choice[i];
          break;
        end
      end
      if (bad == null) return;

      env.model.check_set(bad.regset(), wave ? bad.wavecfg() : env.model.slot_cfg[env.model.act_slot], causes);
      if (!wave && fbk_model::gain_short(bad.regset(), env.model.slot_cfg[env.model.act_slot], gain_loaded))
        causes.push_back(CAUSE_GAIN_LEN);
      check(causes.size() > 0 && causes[0] == cause,
            $sformatf("model refuses %s at PRI_CYCLES %0d with cause %0d first, the test expects %0d", bad.sprint(),
                      bad.pri_cycles, causes.size() ? causes[0] : 0, cause));
      if (wave) write_sizes(bad);
      write_regset(bad);

      // Clear COMMIT_REFUSED first, so that check_irq sees the cycle in which the refusal sets it
      write(REG_IRQ_STATUS, 32'd1 << IRQ_COMMIT_REFUSE);
      command(wave ? CMD_WAVE_COMMIT : CMD_REG_COMMIT, err);
      check(err, $sformatf("%s commit of %s at PRI_CYCLES %0d refused", wave ? "waveform" : "register", bad.sprint(),
                           bad.pri_cycles));
      expect_cause(cause);
      t_refused[cause]++;
      g_refused = {g_refused, " ", cause.name().substr(6, cause.name().len() - 1)};
      if (wave) write_sizes(good);
      write_regset(good);
    endtask

    // Commit in the middle of an input PRI, or in the gap between two
    task commit_point(bit in_burst);
      longint unsigned start;
      start = cycle;
      if (in_burst) begin
        if (feed_left == 0 && env.in_drv.idle_now()) feed_left = 1;
        while (!(env.in_mon.open && env.in_mon.beats > 0) && cycle - start < 2000000) wait_cycles(1);
        wait_cycles($urandom_range(40));
        if (env.in_mon.open) begin
          t_burst_commits++;
          feature_hits[FEAT_BURST_COMMIT]++;
        end
      end else begin
        while (env.in_mon.open && cycle - start < 2000000) wait_cycles(1);
      end
    endtask

    // Interrupt enables while no computation runs: any cause but NOISE_READY, whose publish tracking an
    // unseen overrun drop would mislead, and half the time only causes that check_irq can follow
    task random_enable();
      bit [31:0] mask;
      mask = $urandom & 32'h3FF;
      if ($urandom_range(1)) mask &= IRQ_TIMED;
      if ($urandom_range(3) == 0) mask = 0;
      write(REG_IRQ_ENABLE, mask);
    endtask

    // Register commit under traffic, refused copies first, optionally aborted at once
    task reg_commit(fbk_soak_cfg cfg, soak_plan_t plan);
      bit err;
      for (int i = 0; i < plan.refusals; i++) try_refusal(cfg, 0);
      write_regset(cfg);
      commit_point(plan.in_burst);
      command(CMD_REG_COMMIT, err);
      check(!err, $sformatf("register commit of %s at PRI_CYCLES %0d accepted", cfg.sprint(), cfg.pri_cycles));
      if (err) return;
      t_reg_ok++;
      feature_hits[FEAT_REG_COMMIT]++;
      g_commit = plan.in_burst ? "register in a PRI" : "register between PRIs";
      if ($urandom_range(3) == 0) begin
        command(CMD_REG_COMMIT, err);
        if (err) begin
          expect_cause(CAUSE_PENDING);
          t_refused[CAUSE_PENDING]++;
          g_refused = {g_refused, " PENDING"};
        end
      end
      if (plan.abort) begin
        wait_cycles($urandom_range(2000));
        command(CMD_ABORT, err);
        check(!err, "ABORT of a register commit completes without error");
        t_aborts++;
        feature_hits[FEAT_ABORT]++;
        g_commit = {g_commit, ", aborted"};
      end
    endtask

    // Waveform load and commit under traffic. SHADOW_READY is the only enabled cause until the swap, so
    // that irq_o gives the model the exact cycle the slot becomes READY (verification document, Models).
    task wave_commit(fbk_soak_cfg cfg, soak_plan_t plan, output bit reset_done);
      fbk_replica      rep;
      bit              err;
      bit [31:0]       status;
      bit [31:0]       data;
      int unsigned     slot;
      int unsigned     gain_entries;
      int unsigned     part;
      int              seq;
      longint unsigned commit_at;
      longint unsigned ready_at;
      longint unsigned start;
      bit              rushed;
      reset_done = 0;

      feed_left++;
      wait_shadow_free();
      shadow_slot(slot);
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);
      write(REG_IRQ_STATUS, 32'd1 << IRQ_SHADOW_READY);
      read(REG_IRQ_STATUS, data);

      for (int i = 0; i < plan.refusals; i++) try_refusal(cfg, 1);
      write_sizes(cfg);
      write_regset(cfg);
      rep = random_replica(cfg.l_u);
      rep_last = rep;

      // Part of the replica first: NOT_LOADED
      // The first-cycle burst after a reset leaves a few samples loaded, so the model's loaded length decides
      part = 0;
      if (plan.refusals > 0 && cfg.l_u > 2) part = $urandom_range((cfg.l_u - 1) / 2);
      if (part > 0) load_replica_range(rep, 0, part);
      if (plan.refusals > 0 && env.model.rep_len[slot] < int'(cfg.l_u)) begin
        command(CMD_WAVE_COMMIT, err);
        check(err, $sformatf("waveform commit with %0d of %0d samples refused", 2 * part, cfg.l_u));
        expect_cause(CAUSE_NOT_LOADED);
        t_refused[CAUSE_NOT_LOADED]++;
        g_refused = {g_refused, " NOT_LOADED"};
      end
      load_replica_range(rep, part, (cfg.l_u + 1) / 2);
      gain_entries = cfg.gain_entries();
      if (gain_entries == 0 && $urandom_range(1)) gain_entries = $urandom_range(2048, 1);
      if (gain_entries > 0) begin
        gain_entries += $urandom_range(64);
        if (gain_entries > GAIN_MAX_N) gain_entries = GAIN_MAX_N;
        load_gain(gain_entries);
      end

      commit_point(plan.in_burst);
      commit_at = cycle;
      command(CMD_WAVE_COMMIT, err);
      check(!err, $sformatf("waveform commit of %s at PRI_CYCLES %0d accepted", cfg.sprint(), cfg.pri_cycles));
      if (err) return;
      t_wave_ok++;
      g_commit = plan.in_burst ? "waveform in a PRI" : "waveform between PRIs";
      feed_until_swap = 1;
      if ($urandom_range(2) == 0) begin
        command(CMD_REG_COMMIT, err);
        check(err, "register commit while a waveform commit is pending refused");
        read(REG_CAUSE, data);
        t_refused[CAUSE_PENDING]++;
        g_refused = {g_refused, " PENDING"};
      end

      // Reset with the computation running
      if (plan.reset && $urandom_range(2) == 0) begin
        wait_cycles($urandom_range(8000, 100));
        do_reset();
        reset_done = 1;
        return;
      end

      // ABORT at a random point of the computation, or after it
      if (plan.abort) begin
        wait_cycles($urandom_range(3 * cfg.upsample() * cfg.nfft() + 6000));
        command(CMD_ABORT, err);
        check(!err, "ABORT of a waveform commit completes without error");
        t_aborts++;
        feature_hits[FEAT_ABORT]++;
        start = cycle;
        forever begin
          read_status(status);
          if (slot_state(status, slot) != SLOT_COMPUTING) break;
          if (cycle - start > 4000000) begin
            check(0, $sformatf("aborted slot %0d leaves COMPUTING, STATUS %08h", slot, status));
            break;
          end
          wait_cycles(32);
        end
        g_commit = $sformatf("%s, aborted %0d cycles on, slot %0d then state %0d", g_commit, start - commit_at, slot,
                             slot_state(status, slot));
        feed_until_swap = 0;
        return;
      end

      // READY comes after the waveform frame, which follows the last channel frame of a PRI, so PRIs
      // PRI_CYCLES apart leave nothing in flight at the swap. Mostly one PRI is brought forward to start
      // while the computation runs, and the swap PRI into that PRI's output.
      rushed = 0;
      if (env.model.act_valid && $urandom_range(3) != 0) begin
        start = cycle;
        while (cycle - start < 400000 && !risen_after(commit_at) && !(output_running() && driver_waiting()))
          wait_cycles(1);
        if (!risen_after(commit_at) && driver_waiting()) begin
          last_pushed.spacing = 0;
          rushed = 1;
        end
      end

      // The first PRI start after READY swaps
      wait_ready(commit_at, ready_at);
      if (ready_at == 0) begin
        feed_until_swap = 0;
        return;
      end
      if (rushed && first_pri_from(ready_at) < 0) begin
        start = cycle;
        while (first_pri_from(ready_at) < 0 && cycle - start < 400000 && !(output_running() && driver_waiting()))
          wait_cycles(1);
        if (first_pri_from(ready_at) < 0 && driver_waiting()) begin
          last_pushed.spacing = 0;
          g_commit = {g_commit, ", PRIs brought forward"};
        end
      end
      seq = first_pri_from(ready_at);
      start = cycle;
      while (seq < 0 && cycle - start < 4000000) begin
        wait_cycles(16);
        seq = first_pri_from(ready_at);
      end
      feed_until_swap = 0;
      if (seq < 0) begin
        check(0, "a PRI starts after READY");
        return;
      end
      swap_seq = seq;
      t_swaps++;
      g_commit = $sformatf("%s, READY %0d cycles on, swap at PRI %0d", g_commit, ready_at - commit_at, seq);

      // A commit into the retired slot while records of the old set still leave egress
      if ($urandom_range(2) == 0 && old_beats_left(seq) >= 2000) begin
        command(CMD_WAVE_COMMIT, err);
        check(err, "waveform commit into the retired slot with records in flight refused");
        expect_cause(CAUSE_SLOT_BUSY);
        t_refused[CAUSE_SLOT_BUSY]++;
        g_refused = {g_refused, " SLOT_BUSY"};
      end
    endtask

    function bit risen_after(longint unsigned after);
      return env.irq_rises.size() > 0 && env.irq_rises[$] > after;
    endfunction

    // A record leaving egress, with more predicted
    function bit output_running();
      return env.model.expected.size() > 0 && env.sb.bin > 0;
    endfunction

    // The driver holds a PRI back for its spacing. Nothing is queued behind it, so it is the last one pushed.
    function bit driver_waiting();
      return env.in_drv.busy && env.in_drv.tuser_pending && env.in_drv.pending.size() == 0 && last_pushed != null;
    endfunction

    // Predicted beats of PRIs before the swap PRI still to leave egress
    function int unsigned old_beats_left(int seq);
      int unsigned n;
      n = 0;
      foreach (env.model.expected[i]) begin
        bit [15:0] d;
        d = 16'(seq) - seq_of(env.model.expected[i].tuser);
        if (d != 0 && d < 16'h8000) n++;
      end
      return n;
    endfunction

    // Output held low from a bin of a record until a PRI has started during the hold
    task stall_burst(int unsigned length);
      longint unsigned start;
      int unsigned     seq0;
      int unsigned     own_epoch;
      own_epoch = epoch;
      start = cycle;
      while (env.model.expected.size() == 0 && cycle - start < 400000) wait_cycles(8);
      wait_cycles($urandom_range(3000));
      if (paused || epoch != own_epoch) return;
      env.out_mon.hold_low = 1;
      start = cycle;
      seq0 = env.in_mon.next_seq;
      while ((cycle - start < length || env.in_mon.next_seq == seq0) && cycle - start < 4 * length + 400000 && !paused)
        wait_cycles(8);
      env.out_mon.hold_low = 0;
      if (env.in_mon.next_seq != seq0) begin
        t_stalls++;
        feature_hits[FEAT_STALL]++;
      end
    endtask

    // Block reset with traffic on every port, and a transfer on each port in the first cycle after it
    task do_reset();
      fbk_axi_burst b;
      fbk_pri       pri;
      bit [31:0]    value[9];
      bit [31:0]    data;
      bit           err;
      bit           write_first;
      pause();

      // This epoch's counts, for the tally
      read_counters(value);
      tally_epoch(value);

      // A slow table burst cut by the reset
      if ($urandom_range(1)) begin
        b = replica_burst(rep_last, 0, 32);
        foreach (b.gap[i]) b.gap[i] = 3;
        env.axi_drv.aw_queue.push_back(b);
        wait_cycles($urandom_range(80, 10));
      end
      env.out_mon.hold_low = 0;
      env.out_mon.bp_pct = 0;
      info($sformatf("soak: reset with %0d output beats predicted and an input PRI %s", env.model.expected.size(),
                     env.in_mon.open ? "open" : "closed"));
      env.reset(.settle(RESET_LATENCY));
      foreach (rec_out[c]) rec_out[c] = 0;
      last_need = 0;

      env.axi_drv.aw_gap_pct = 0;
      env.apb_drv.max_idle = 0;
      stim.gap_pct = 0;
      pri = stim.make_pri($urandom_range(4, 1), 0);
      b = replica_burst(rep_last, 0, $urandom_range(4, 1));
      foreach (b.gap[i]) b.gap[i] = 0;
      write_first = $urandom_range(1);
      fork
        send_pri(pri);
        env.axi_drv.write(b);
        if (write_first) write_reg(REG_SH_GATE_LEN, 32'd77, err);
        else read(REG_ID, data);
        begin
          @(negedge env.sys.clk_i);
          check(env.in_vif.tvalid && env.in_vif.tready, "input beat taken in the first cycle after reset");
          check(env.axi_vif.awvalid && env.axi_vif.awready, "AW taken in the first cycle after reset");
          check(env.apb_vif.psel && !env.apb_vif.penable, "APB setup phase in the first cycle after reset");
          check(env.out_vif.tready && !env.out_vif.tvalid,
                "AXIS out ready with TVALID low in the first cycle after reset");
        end
      join
      if (write_first) check(!err, "SH_GATE_LEN write right after reset completes without error");
      else check(data == ID_VALUE, $sformatf("ID read right after reset gives %08h", data));
      check(b.bresp == RESP_OKAY, "table burst right after reset gets OKAY");
      env.axi_drv.aw_gap_pct = 30;
      env.apb_drv.max_idle = 2;
      wait_input_done();
      expect_reg(REG_CNT_INACT, 1, "CNT_INACT after a PRI with nothing active");
      t_resets++;
      epoch++;
      feature_hits[FEAT_RESET]++;
      feed_left = 0;
      feed_until_swap = 0;
      paused = 0;
    endtask

    // Counts of the epoch that a reset ends, or of the last one
    function void tally_epoch(bit [31:0] value[9]);
      t_overrun += value[0];
      t_inact += value[1];
      t_framing += value[2];
      t_short += value[3];
      t_starts += env.in_mon.next_seq;
      t_accepted += env.in_mon.next_seq - value[0] - value[1];
    endfunction

    // Output drained. PRIs still predicted once the output has gone quiet count as overrun drops only
    // when CNT_OVERRUN has counted exactly that many more than the scoreboard has already taken.
    task settle();
      longint unsigned start;
      bit [31:0]       overrun;
      int unsigned     left;
      bit [15:0]       seq;
      bit [15:0]       last_seq;
      while (feed_left > 0 || feed_until_swap || !env.in_drv.idle_now()) wait_cycles(16);
      feeding = 0;
      start = cycle;
      forever begin
        wait_cycles(64);
        if (env.model.expected.size() == 0 && env.out_mon.seen.size() == 0) break;
        if (env.out_mon.seen.size() == 0 && cycle - env.out_mon.last_beat_cycle > 6000 &&
            cycle - env.in_drv.last_start > 6000) begin
          read(REG_CNT_OVERRUN, overrun);
          left = 0;
          foreach (env.model.expected[i]) begin
            seq = seq_of(env.model.expected[i].tuser);
            if (i == 0 || seq != last_seq) left++;
            last_seq = seq;
          end
          if (overrun - env.model.overrun_known == left) begin
            env.sb.flush_drops();
            break;
          end
        end
        if (cycle - start > 6000000) begin
          check(0, $sformatf("output drains, %0d beats still predicted", env.model.expected.size()));
          break;
        end
      end
      wait_cycles(30);
    endtask

    // Every PRI started since reset is accepted or counted as dropped, and every accepted PRI has left a
    // record on each of its channels
    task account(string where);
      bit [31:0]   seq;
      bit [31:0]   overrun;
      bit [31:0]   inact;
      bit [31:0]   records;
      int unsigned accepted;
      int unsigned per_channel[NUM_CH];
      int unsigned total;
      // A record counts once its whole frame has left egress, up to U·N_fft cycles after its TLAST beat
      total = 0;
      foreach (rec_out[c]) total += rec_out[c];
      for (int i = 0; i < 200; i++) begin
        read(REG_CNT_RECORDS, records);
        if (records == total) break;
        wait_cycles(100);
      end
      read(REG_PRI_SEQ, seq);
      read(REG_CNT_OVERRUN, overrun);
      read(REG_CNT_INACT, inact);
      accepted = 0;
      foreach (per_channel[c]) per_channel[c] = 0;
      foreach (env.model.pris[i]) begin
        if (env.model.pris[i].dropped) continue;
        accepted++;
        foreach (env.model.pris[i].record_chan[r]) per_channel[env.model.pris[i].record_chan[r]]++;
      end
      check(seq[15:0] == env.in_mon.next_seq[15:0],
            $sformatf("%s: PRI_SEQ %0d, PRI starts seen %0d", where, seq, env.in_mon.next_seq));
      check(seq == accepted + overrun + inact,
            $sformatf("%s: PRI_SEQ %0d is %0d accepted + %0d overrun + %0d inactive", where, seq, accepted, overrun,
                      inact));
      check(overrun == env.model.overrun_known,
            $sformatf("%s: CNT_OVERRUN %0d, PRIs missing at the output %0d", where, overrun, env.model.overrun_known));
      foreach (rec_out[c])
        check(rec_out[c] == per_channel[c],
              $sformatf("%s: channel %0d has %0d records out for %0d accepted PRIs with it enabled", where, c,
                        rec_out[c], per_channel[c]));
      check(records == total, $sformatf("%s: CNT_RECORDS %0d, records out %0d", where, records, total));
    endtask

    // Noise registers of every channel against the model, read once drained (verification document, Models)
    task check_noise();
      bit [31:0] word[4];
      wide_t     sum;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int w = 0; w < 4; w++) read(REG_NOISE_BASE + 16 * c + 4 * w, word[w]);
        sum = {word[2][13:0], word[1], word[0]};
        check(sum == env.model.noise_sum[c] && word[3] == env.model.noise_count[c],
              $sformatf("channel %0d noise sum %0h count %0d, model %0h count %0d", c, sum, word[3],
                        env.model.noise_sum[c], env.model.noise_count[c]));
      end
    endtask

    // Group plan: the given feature forced, the rest at random
    function soak_plan_t make_plan(int forced);
      soak_plan_t plan;
      plan.wave = $urandom_range(99) < 45;
      plan.in_burst = $urandom_range(1);
      plan.refusals = ($urandom_range(99) < 35) ? $urandom_range(2, 1) : 0;
      plan.abort = $urandom_range(99) < 15;
      plan.stall = $urandom_range(99) < 25;
      plan.framing = $urandom_range(99) < 25;
      plan.overrun = $urandom_range(99) < 15;
      plan.reset = $urandom_range(99) < 5;
      plan.pris = $urandom_range(4, 2);
      plan.bp_pct = 0;
      case (pick(5, 2, 2, 1))
        1: plan.bp_pct = 5;
        2: plan.bp_pct = 25;
        3: plan.bp_pct = 50;
        default: ;
      endcase
      case (forced)
        FEAT_REG_COMMIT: plan.wave = 0;
        FEAT_SWAP: begin
          plan.wave = 1;
          plan.abort = 0;
          plan.reset = 0;
        end
        FEAT_BURST_COMMIT: plan.in_burst = 1;
        FEAT_REFUSE: plan.refusals = 2;
        FEAT_ABORT: plan.abort = 1;
        FEAT_STALL: plan.stall = 1;
        FEAT_FRAMING: plan.framing = 1;
        FEAT_OVERRUN: plan.overrun = 1;
        FEAT_RESET: plan.reset = 1;
        default: ;
      endcase
      return plan;
    endfunction

    task run_group(int g, soak_plan_t plan);
      fbk_soak_cfg cfg;
      bit          wave;
      bit          clean;
      bit          reset_done;
      bit [31:0]   overrun_before;
      bit [31:0]   overrun_after;
      int unsigned seq0;
      int unsigned records0;
      int unsigned framing0;
      wave = plan.wave || !env.model.act_valid;
      cfg = draw(wave);
      check_budget_rule(cfg);
      if (cfg.pri_cycles == cfg.budget()) t_edge_commits++;
      g_commit = "none";
      g_refused = "";
      swap_seq = -1;
      clean = !wave && !plan.stall && !plan.framing && !plan.overrun && !plan.reset && plan.bp_pct <= 5;
      if (clean) t_clean_groups++;

      bp_pct = plan.bp_pct;
      env.out_mon.bp_pct = plan.bp_pct;
      stim.randomize_mix(rep_last, cfg.n_rec);
      stim.gap_pct = clean ? 0 : 10;
      if (!wave) random_enable();
      read(REG_CNT_OVERRUN, overrun_before);
      seq0 = starts_total;
      records0 = rec_total;
      framing0 = t_framing_injected;

      // Traffic under the old set, then the commit
      feed_left = $urandom_range(2, plan.in_burst ? 1 : 0);
      feeding = 1;
      if (!plan.in_burst) while (!env.in_drv.idle_now() || feed_left > 0) wait_cycles(16);
      reset_done = 0;
      if (wave) wave_commit(cfg, plan, reset_done);
      else reg_commit(cfg, plan);

      // Traffic under the new set, with stalls, framing errors, an overrun burst or a reset
      if (!reset_done) begin
        if (!wave) random_enable();
        feed_left += plan.pris;
        if (plan.framing) inject_framing = $urandom_range(3, 1);
        if (plan.overrun) inject_overrun = $urandom_range(6, 4);
        fork
          if (plan.stall) stall_burst($urandom_range(3 * cfg.pri_cycles / 2, 2000));
          if (plan.reset) begin
            wait_cycles($urandom_range(cfg.pri_cycles * plan.pris / 2, 1000));
            if (!paused) begin
              do_reset();
              reset_done = 1;
            end
          end
        join
      end
      settle();
      if (inject_framing > 0 || inject_overrun > 0) info("soak: an injection was left over at the end of the group");
      inject_framing = 0;
      inject_overrun = 0;
      if (t_framing_injected > framing0) feature_hits[FEAT_FRAMING]++;

      // Swap PRI started while the PRI before it was still leaving egress
      if (swap_seq >= 1 && !reset_done && env.out_mon.seq_last_cycle.exists(swap_seq - 1) &&
          env.in_mon.tuser_cycle.exists(swap_seq) &&
          env.out_mon.seq_last_cycle[swap_seq-1] > env.in_mon.tuser_cycle[swap_seq]) begin
        t_swaps_in_flight++;
        feature_hits[FEAT_SWAP]++;
        g_commit = {g_commit, " with old records in flight"};
      end
      if (plan.refusals > 0 && g_refused != "") feature_hits[FEAT_REFUSE]++;
      account($sformatf("group %0d", g));
      check_noise();

      read(REG_CNT_OVERRUN, overrun_after);
      if (!reset_done && overrun_after > overrun_before) feature_hits[FEAT_OVERRUN]++;
      if (clean && !reset_done)
        check(overrun_after == overrun_before,
              $sformatf("group %0d: no PRI dropped with PRIs PRI_CYCLES apart and 5%% backpressure at most (%0d dropped)",
                        g, overrun_after - overrun_before));
      info($sformatf("soak group %0d: %s %s PRI_CYCLES %0d%s | %s | refused:%s | PRIs %0d, records %0d, overrun drops %0d | bp %0d%%%s%s%s%s",
                     g, wave ? "wave" : "reg", cfg.sprint(), cfg.pri_cycles,
                     (cfg.pri_cycles == cfg.budget()) ? " (edge)" : "", g_commit, (g_refused == "") ? " none" : g_refused,
                     starts_total - seq0, rec_total - records0,
                     reset_done ? 0 : overrun_after - overrun_before, plan.bp_pct, plan.stall ? ", stall" : "",
                     plan.framing ? ", framing" : "", plan.overrun ? ", overrun burst" : "",
                     reset_done ? ", reset" : ""));
    endtask

    task body();
      soak_plan_t  plan;
      int          order[$];
      int          forced;
      bit [31:0]   value[9];
      if (!$value$plusargs("SOAK_GROUPS=%d", num_groups) || num_groups == 0) num_groups = 24;
      for (int f = 0; f < SOAK_FEATURES; f++) order.push_back(f);
      order.shuffle();
      rep_last = random_replica(64);
      env.sb.allow_drops = 1;
      fork
        count_records();
        check_irq();
        reader();
        feeder();
      join_none

      // Each group forces the first feature of the shuffled list that has not come up yet
      for (int g = 0; g < num_groups; g++) begin
        forced = -1;
        foreach (order[i])
          if (feature_hits[order[i]] == 0) begin
            forced = order[i];
            break;
          end
        plan = make_plan(forced);
        run_group(g, plan);
      end

      // Tally and the checks that every feature came up
      pause();
      account("end");
      read_counters(value);
      tally_epoch(value);
      info($sformatf("soak tally: %0d groups, %0d PRIs started, %0d accepted, %0d records out, drops %0d overrun and %0d inactive, framing %0d, short %0d",
                     num_groups, t_starts, t_accepted, rec_total, t_overrun, t_inact, t_framing, t_short));
      info($sformatf("soak tally: commits %0d register and %0d waveform accepted (%0d at the budget edge), refused BUDGET %0d RANGE %0d FILL %0d MASK %0d GAIN_LEN %0d NOT_LOADED %0d PENDING %0d SLOT_BUSY %0d",
                     t_reg_ok, t_wave_ok, t_edge_commits, t_refused[CAUSE_BUDGET], t_refused[CAUSE_RANGE],
                     t_refused[CAUSE_FILL], t_refused[CAUSE_MASK], t_refused[CAUSE_GAIN_LEN],
                     t_refused[CAUSE_NOT_LOADED], t_refused[CAUSE_PENDING], t_refused[CAUSE_SLOT_BUSY]));
      info($sformatf("soak tally: %0d swaps (%0d with old records in flight), %0d aborts, %0d resets, %0d stalls across a PRI start, %0d commits in a PRI, %0d overrun bursts, %0d framing injections, %0d clean groups",
                     t_swaps, t_swaps_in_flight, t_aborts, t_resets, t_stalls, t_burst_commits, t_overrun_bursts,
                     t_framing_injected, t_clean_groups));
      info($sformatf("soak tally: irq_o checked in %0d cycles, %0d off the model", irq_checked, irq_missed));
      info($sformatf("soak tally: enabled bits rising in checked cycles: DROP_INACTIVE %0d FRAMING %0d REFUSED_WRITE %0d WLAST %0d COMMIT_REFUSED %0d SWAP_DONE %0d",
                     irq_rises[IRQ_DROP_INACTIVE], irq_rises[IRQ_FRAMING], irq_rises[IRQ_REFUSED_WRITE],
                     irq_rises[IRQ_WLAST], irq_rises[IRQ_COMMIT_REFUSE], irq_rises[IRQ_SWAP_DONE]));
      for (int f = 0; f < SOAK_FEATURES; f++) begin
        soak_feature_e feature;
        feature = soak_feature_e'(f);
        check(feature_hits[f] > 0, $sformatf("feature %s came up in this seed", feature.name()));
      end
    endtask
  endclass

  function automatic fbk_test create_soak_test(string name, fbk_env env);
    fbk_test_random_soak random_soak;
    case (name)
      "random_soak": begin random_soak = new(env); return random_soak; end
      default: return null;
    endcase
  endfunction

endpackage
