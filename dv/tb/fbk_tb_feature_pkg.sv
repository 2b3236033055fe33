// Top-level tests of UMF, real mode, swaps, ABORT, budget, gain table, noise, interrupts and reset
package fbk_tb_feature_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_model_pkg::*;
  import fbk_tb_pkg::*;

  // Helpers shared by the feature tests
  class fbk_feature_test extends fbk_test;
    bit polling;
    longint unsigned ready_seen[2];
    bit [31:0]       poll_status;
    bit              poll_fresh;
    int unsigned     ready_seq[2];

    function new(fbk_env env, longint unsigned watchdog = 20_000_000);
      super.new(env, watchdog);
    endfunction

    // Random legal sizes for one N_fft and U
    task random_sizes(fbk_cfg cfg, int unsigned n, int unsigned u, bit zmf, bit real_mode = 0,
                      bit [7:0] mask = 8'hFF, int unsigned max_l_u = 16384);
      if (!cfg.randomize() with {
            nfft_log2 == n;
            u_log2 == u;
            zmf == local::zmf;
            ch_mask == mask;
            l_u <= max_l_u;
          })
        $fatal(1, "no legal configuration for N_fft %0d U %0d", 1 << n, 1 << u);
      cfg.real_mode = real_mode;
      check(cfg.legal(), $sformatf("random configuration %s is legal", cfg.sprint()));
    endtask

    // STATUS read back to back, so that the model sees every slot transition before the next PRI start.
    // Close to a PRI start the TUSER beat is held until one read has completed, because the model takes a
    // read that completes in the cycle of a PRI start as seeing the start. A transition in the two cycles
    // between that read and the TUSER beat can still reach the model late.
    task start_poller();
      bit [31:0] status;
      read_status(status);
      ready_seen = '{0, 0};
      ready_seq = '{0, 0};
      polling = 1;
      fork
        begin
          bit [31:0] status;
          while (polling) begin
            if (env.in_drv.tuser_pending && env.in_drv.tuser_due <= cycle + 12) begin
              env.in_drv.hold = 1;
              read_status(status);
              wait_cycles(1);
              env.in_drv.hold = 0;
              poll_status = status;
              poll_fresh = 1;
              note_ready(status);
              while (env.in_drv.tuser_pending && polling) wait_cycles(1);
              wait_cycles(2);
              continue;
            end
            read_status(status);
            poll_status = status;
            poll_fresh = 1;
            note_ready(status);
          end
        end
      join_none
    endtask

    function void note_ready(bit [31:0] status);
      for (int s = 0; s < 2; s++)
        if (slot_state(status, s) == SLOT_READY && ready_seen[s] == 0) begin
          ready_seen[s] = cycle;
          ready_seq[s] = env.in_mon.next_seq;
        end
    endfunction

    task stop_poller();
      polling = 0;
      wait_cycles(8);
    endtask

    task wait_state(int unsigned slot, int unsigned state, output longint unsigned seen,
                    input int unsigned timeout = 4000000);
      bit [31:0]       status;
      longint unsigned start;
      start = cycle;
      forever begin
        if (polling) begin
          poll_fresh = 0;
          while (!poll_fresh) wait_cycles(1);
          status = poll_status;
        end else begin
          read_status(status);
        end
        if (slot_state(status, slot) == state) break;
        if (cycle - start > timeout) begin
          check(0, $sformatf("slot %0d reaches state %0d within %0d cycles, STATUS %08h", slot, state, timeout,
                             status));
          break;
        end
      end
      seen = cycle;
    endtask

    // Active slot as seen by the poller
    task wait_active(int unsigned slot, output bit [31:0] status);
      longint unsigned start;
      start = cycle;
      forever begin
        poll_fresh = 0;
        while (!poll_fresh) wait_cycles(1);
        status = poll_status;
        if (status[0] && status[2] == slot) break;
        if (cycle - start > 4000000) begin
          check(0, $sformatf("slot %0d becomes active, STATUS %08h", slot, status));
          break;
        end
      end
    endtask

    // Gain entries into the shadow slot, four to a beat
    task load_gain_values(bit [15:0] gains[$], int unsigned first_beat = 0, int unsigned last_beat = 0);
      bit [63:0] data[$];
      bit [63:0] beat;
      for (int unsigned b = 0; b < (gains.size() + 3) / 4; b++) begin
        beat = '0;
        for (int e = 0; e < 4; e++) if (4 * b + e < gains.size()) beat[16*e+:16] = gains[4*b+e];
        data.push_back(beat);
      end
      if (last_beat == 0) last_beat = data.size();
      load_table(GAIN_BASE, data, first_beat, last_beat);
    endtask

    function void random_gains(int unsigned entries, ref bit [15:0] gains[$]);
      gains.delete();
      for (int unsigned i = 0; i < entries; i++) begin
        case ($urandom_range(5))
          0: gains.push_back(16'h0000);
          1: gains.push_back(16'hFFFF);
          2: gains.push_back(GAIN_UNITY);
          default: gains.push_back($urandom_range(65535));
        endcase
      end
    endfunction

    // Sizes, registers and replica into the shadow slot, then the waveform commit
    task commit_wave(fbk_cfg cfg, fbk_replica replica, output bit err, input bit with_gain = 1);
      bit [31:0] status;
      if (polling) begin
        poll_fresh = 0;
        while (!poll_fresh) wait_cycles(1);
      end else begin
        read_status(status);
      end
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      if (with_gain && cfg.gain_entries() > 0) load_gain(cfg.gain_entries());
      command(CMD_WAVE_COMMIT, err);
    endtask

    // Waveform commit that must pass, or fail with the given cause; a
    // passing one is computed and then aborted to free the slot again
    task try_wave_commit(fbk_cfg cfg, fbk_replica replica, bit expect_ok, cause_e cause, string what);
      bit              err;
      longint unsigned seen;
      int unsigned     slot;
      shadow_slot(slot);
      commit_wave(cfg, replica, err);
      check(err == !expect_ok, $sformatf("%s %s", what, expect_ok ? "accepted" : "refused"));
      if (!expect_ok) begin
        expect_cause(cause);
        return;
      end
      if (err) return;
      wait_state(slot, SLOT_READY, seen);
      command(CMD_ABORT, err);
      wait_state(slot, SLOT_FREE, seen);
    endtask

    function fbk_replica chirp(int unsigned l_u);
      fbk_replica r;
      r = new();
      r.make_chirp(l_u, real'($urandom_range(32767, 8000)), 0.3 + 0.6 * uniform01(), l_u / 8);
      return r;
    endfunction

    // Latency from a PRI's TLAST to its last output beat
    function longint latency(int seq);
      if (!env.in_mon.tlast_cycle.exists(seq) || !env.out_mon.seq_last_cycle.exists(seq)) return -1;
      return longint'(env.out_mon.seq_last_cycle[seq]) - longint'(env.in_mon.tlast_cycle[seq]);
    endfunction

    task expect_irq(int unsigned bit_index, bit value, string what);
      bit [31:0] data;
      read(REG_IRQ_STATUS, data);
      check(data[bit_index] == value, $sformatf("%s: IRQ_STATUS %03h bit %0d is %0d", what, data, bit_index,
                                                value));
    endtask

    // First rise of irq_o after the given cycle
    task wait_ready(longint unsigned after, output longint unsigned at, input int unsigned timeout = 4000000);
      longint unsigned start;
      start = cycle;
      at = 0;
      forever begin
        foreach (env.irq_rises[i]) if (env.irq_rises[i] > after) begin
          at = env.irq_rises[i];
          return;
        end
        if (cycle - start > timeout) begin
          check(0, $sformatf("irq_o shows SHADOW_READY within %0d cycles", timeout));
          return;
        end
        wait_cycles(16);
      end
    endtask

    // First PRI to take a slot that irq_o first shows READY in the given cycle, or -1. A TUSER beat
    // one cycle before irq_o rises already takes it.
    function int first_pri_from(longint unsigned at);
      int first;
      first = -1;
      foreach (env.in_mon.tuser_cycle[seq])
        if (env.in_mon.tuser_cycle[seq] + 1 >= at && (first < 0 || seq < first)) first = seq;
      return first;
    endfunction
  endclass

  // U = 2, 4 and 8 over a spread of sizes, MF and ZMF
  class fbk_test_umf_sizes extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned pick[$];
      int unsigned n;
      bit [7:0]    mask;
      bit          zmf;
      for (int unsigned u = 1; u <= 3; u++) begin
        pick.delete();
        for (n = 8; n + u <= 14 && n <= 12; n++) pick.push_back(n);
        pick.shuffle();
        while (pick.size() > 3) void'(pick.pop_back());

        // N_fft 256 with U 8 always, for the corner case
        if (u == 3 && !(8 inside {pick})) pick[0] = 8;
        foreach (pick[i]) begin
          n = pick[i];
          zmf = $urandom_range(1);
          mask = (n + u >= 13) ? 8'(1 << $urandom_range(7)) | 8'(1 << $urandom_range(7)) : 8'($urandom_range(255, 1));
          cfg = new();
          random_sizes(cfg, n, u, zmf, 0, mask);
          replica = random_replica(cfg.l_u);
          info($sformatf("umf_sizes: %s", cfg.sprint()));
          run_config(cfg, replica, 2);
        end
      end
      expect_no_overrun();
    endtask
  endclass

  // Real-input split at several sizes: mixed data, DC, Nyquist and a clipped full-scale tone
  class fbk_test_real_mode extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    function void levels(bit nyquist);
      int level[8] = '{0, 1, -1, 32767, -32768, 1000, -12345, 20000};
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = GEN_DC;
        stim.gen[c].level_i = level[c];
        stim.gen[c].level_q = nyquist ? -level[c] : level[c];
      end
    endfunction

    function void clipped_tone(fbk_cfg cfg);
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = GEN_REAL_TONE;
        stim.gen[c].amp = 32767.0 * (1.0 + 0.2 * c);
        stim.gen[c].freq = real'($urandom_range(2 * cfg.nfft() - 1)) / real'(4 * cfg.nfft()) + 0.013 * c;
        stim.gen[c].phase = 2.0 * PI * uniform01();
      end
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned spacing;
      int unsigned sizes[4][3] = '{'{8, 3, 0}, '{10, 1, 1}, '{12, 0, 0}, '{11, 2, 0}};
      bit [31:0]   sat;
      foreach (sizes[i]) begin
        cfg = new();
        if (i == 2) begin
          cfg.set(12, 0, $urandom_range(2000, 1), 0, 4096);
          cfg.real_mode = 1;
        end else begin
          random_sizes(cfg, sizes[i][0], sizes[i][1], sizes[i][2], 1);
        end
        replica = (i % 2) ? chirp(cfg.l_u) : random_replica(cfg.l_u);
        spacing = spacing_for(cfg, 0);
        cfg.pri_cycles = spacing;
        info($sformatf("real_mode: %s", cfg.sprint()));
        setup_wave(cfg, replica);
        if (i != 2) begin
          stim.randomize_mix(replica, cfg.n_rec);
          send_pris(cfg, 1, spacing);
        end
        if (i != 1) begin
          levels(0);
          send_pris(cfg, 1, spacing);
          levels(1);
          send_pris(cfg, 1, spacing);
        end
        clipped_tone(cfg);
        send_pris(cfg, 1, spacing);
        drain();
      end
      read(REG_CNT_SAT, sat);
      check(sat == env.out_mon.sat_beats, $sformatf("CNT_SAT %0d, saturated bins seen %0d", sat, env.out_mon.sat_beats));
      expect_no_overrun();
    endtask
  endclass

  // Waveform and register commits while PRIs run. SHADOW_READY is the only enabled cause, so the
  // rise of irq_o gives the model and the test the exact cycle at which a slot becomes READY.
  class fbk_test_swap_traffic extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // Clear SHADOW_READY before a commit, so that its next rise on irq_o marks READY
    task clear_ready();
      write(REG_IRQ_STATUS, 32'd1 << IRQ_SHADOW_READY);
    endtask

    // The swap PRI, once it has started, and STATUS a few cycles into it
    task wait_swap(longint unsigned ready_at, output int seq, output bit [31:0] status);
      seq = first_pri_from(ready_at);
      while (seq < 0) begin
        wait_cycles(16);
        seq = first_pri_from(ready_at);
      end
      while (cycle < env.in_mon.tuser_cycle[seq] + 8) wait_cycles(1);
      read_status(status);
      info($sformatf("swap_traffic: READY at cycle %0d, PRI %0d starts at %0d, STATUS %08h", ready_at, seq,
                     env.in_mon.tuser_cycle[seq], status));
    endtask

    // Once drained: the swap PRI carries the new sizes, the PRI before it the old ones, and that
    // PRI's records were still leaving egress when the swap came
    task check_swap(int seq, fbk_cfg old_cfg, fbk_cfg new_cfg, string what);
      int unsigned beats_old;
      int unsigned beats_new;
      beats_old = env.out_mon.seq_beats.exists(seq - 1) ? env.out_mon.seq_beats[seq-1] : 0;
      beats_new = env.out_mon.seq_beats.exists(seq) ? env.out_mon.seq_beats[seq] : 0;
      check(beats_new == new_cfg.num_ch() * new_cfg.out_bins(),
            $sformatf("%s: PRI %0d, the first after READY, has the new sizes (%0d beats, expected %0d)", what, seq,
                      beats_new, new_cfg.num_ch() * new_cfg.out_bins()));
      check(beats_old == old_cfg.num_ch() * old_cfg.out_bins(),
            $sformatf("%s: PRI %0d has the old sizes (%0d beats, expected %0d)", what, seq - 1, beats_old,
                      old_cfg.num_ch() * old_cfg.out_bins()));
      check(env.out_mon.seq_last_cycle.exists(seq - 1) &&
            env.out_mon.seq_last_cycle[seq-1] > env.in_mon.tuser_cycle[seq],
            $sformatf("%s: records of the old slot in flight at the swap (last at %0d, swap at %0d)", what,
                      env.out_mon.seq_last_cycle.exists(seq - 1) ? env.out_mon.seq_last_cycle[seq-1] : 0,
                      env.in_mon.tuser_cycle[seq]));
    endtask

    task body();
      fbk_cfg      cfg_a;
      fbk_cfg      cfg_b;
      fbk_cfg      cfg_s;
      fbk_cfg      cfg_c;
      fbk_replica  rep_a;
      fbk_replica  rep_b;
      fbk_replica  rep_s;
      fbk_replica  rep_c;
      int unsigned seq_s;
      int          swap_ab;
      int unsigned m_old;
      int          swap_sc;
      bit          err;
      bit [31:0]   status;
      bit [31:0]   data;
      int unsigned spacing;
      longint unsigned seen;
      longint unsigned ready_at;
      longint unsigned commit_at;
      longint unsigned last_out;

      // Real mode at N_fft 4096 runs close to the forward side's limit. PRI_CYCLES passes the whole
      // budget, but the PRIs come at the pace of the inverse and forward sides alone, faster than
      // PRI_CYCLES promises, so that PRIs overlap and the swap always meets old records in flight.
      cfg_a = new();
      cfg_a.set(12, 0, $urandom_range(1000, 100), 0, 4096);
      cfg_a.real_mode = 1;
      cfg_b = new();
      random_sizes(cfg_b, 10, 2, 0, 0, 8'hFF);
      spacing = (cfg_a.budget_throughput() > cfg_b.budget_throughput()) ? cfg_a.budget_throughput() :
                                                                          cfg_b.budget_throughput();
      spacing += 1000;
      cfg_a.pri_cycles = (cfg_a.budget() > cfg_b.budget()) ? cfg_a.budget() : cfg_b.budget();
      cfg_b.pri_cycles = cfg_a.pri_cycles;
      rep_a = chirp(cfg_a.l_u);
      rep_b = random_replica(cfg_b.l_u);
      info($sformatf("swap_traffic: A %s, B %s, PRIs every %0d cycles, PRI_CYCLES %0d", cfg_a.sprint(), cfg_b.sprint(),
                     spacing, cfg_a.pri_cycles));
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);
      setup_wave(cfg_a, rep_a);

      info("swap_traffic: load and commit B under traffic, N_fft and U change");
      stim.randomize_mix(rep_a, 4096);
      send_pris(cfg_a, 2, spacing);
      wait_cycles(spacing / 2);
      send_pris(cfg_a, 8, spacing);
      clear_ready();
      commit_at = cycle;
      commit_wave(cfg_b, rep_b, err);
      check(!err, "waveform commit of B under traffic accepted");

      info("swap_traffic: requests while the commit is pending");
      command(CMD_WAVE_COMMIT, err);
      check(err, "second waveform commit while pending refused");
      expect_cause(CAUSE_PENDING);
      command(CMD_REG_COMMIT, err);
      check(err, "register commit while pending refused");
      expect_cause(CAUSE_PENDING);
      write_reg(REG_SH_NFFT, 9, err);
      check(err, "SH_NFFT write refused while the shadow slot is busy");
      write_reg(REG_SH_U, 1, err);
      check(err, "SH_U write refused while the shadow slot is busy");

      // The swap comes at the first PRI start after READY, with the previous PRI still in flight
      wait_ready(commit_at, ready_at);
      wait_swap(ready_at, swap_ab, status);
      check(status[0] && status[2] == 1 && slot_state(status, 0) == SLOT_RETIRED,
            $sformatf("slot 1 ACTIVE and slot 0 RETIRED with records in flight, STATUS %08h", status));
      expect_irq(IRQ_SWAP_DONE, 1, "SWAP_DONE after the swap");
      wait_state(0, SLOT_FREE, seen);
      wait_input_done();
      drain();
      check_swap(swap_ab, cfg_a, cfg_b, "A to B");
      read(REG_ACT_WAVE, data);
      check(data[3:0] == 10 && data[5:4] == 2, $sformatf("ACT_WAVE %08h after the swap", data));

      info("swap_traffic: register commit under traffic takes effect at the next PRI start");
      m_old = cfg_b.m;
      cfg_b.m = m_old / 2;
      // Where half of M breaks the fill rule, take the smallest legal M below the old one
      for (int m = 0; m < m_old && !cfg_b.legal(); m++) cfg_b.m = m;
      check(cfg_b.legal() && cfg_b.m != m_old, $sformatf("register commit with M %0d, was %0d: %s", cfg_b.m, m_old,
                                                         cfg_b.sprint()));
      cfg_b.ch_mask = 8'h3C;
      cfg_b.gate_start = $urandom_range(200);
      cfg_b.gate_len = $urandom_range(2000);
      stim.randomize_mix(rep_b, cfg_b.n_rec);
      send_pris(cfg_b, 3, spacing);
      wait_cycles(spacing + spacing / 3);
      write_regset(cfg_b);
      command(CMD_REG_COMMIT, err);
      check(!err, "register commit under traffic accepted");
      expect_reg(REG_ACT_CHMASK, 8'hFF, "ACT_CHMASK before the next PRI start");
      drain();
      expect_reg(REG_ACT_CHMASK, 8'h3C, "ACT_CHMASK after the next PRI start");
      expect_reg(REG_ACT_M, cfg_b.m, "ACT_M after the next PRI start");

      info("swap_traffic: small window in a 16,384-bin frame, then an immediate reload of its slot");
      cfg_s = new();
      cfg_s.set(12, 2, $urandom_range(401, 200), 0, 100, 0, 8'h03);
      check(cfg_s.legal(), $sformatf("%s is legal", cfg_s.sprint()));
      cfg_s.pri_cycles = cfg_s.budget();
      cfg_c = new();
      random_sizes(cfg_c, 8, 1, 0, 0, 8'hFF, 200);
      cfg_c.pri_cycles = cfg_s.pri_cycles;
      rep_s = random_replica(cfg_s.l_u);
      rep_c = random_replica(cfg_c.l_u);
      clear_ready();
      setup_wave(cfg_s, rep_s);
      stim.randomize_mix(rep_s, cfg_s.n_rec);
      send_pris(cfg_s, 1, cfg_s.pri_cycles);
      drain();
      wait_state(1, SLOT_FREE, seen);

      // C is committed during a small-window PRI, so its 512-word frame follows that PRI's last channel
      // frame, at most 41,104 cycles after its TLAST. The next PRI ends about 45,000 cycles after that
      // TLAST. None of its spectra is ready at that boundary, and it starts well before READY, which
      // comes about 18,000 cycles after the waveform frame starts. Its frames follow the waveform frame
      // and leave egress long after READY, so the PRI sent just after READY swaps with them in flight.
      seq_s = env.in_mon.next_seq;
      send_pris(cfg_s, 1, cfg_s.pri_cycles);
      send_pris(cfg_s, 1, 45000);
      while (!env.in_mon.tlast_cycle.exists(seq_s)) wait_cycles(16);
      clear_ready();
      commit_at = cycle;
      commit_wave(cfg_c, rep_c, err);
      check(!err, "waveform commit of C during a small-window PRI accepted");
      wait_ready(commit_at, ready_at);
      check(first_pri_from(ready_at) < 0 && env.in_mon.tuser_cycle.exists(seq_s + 1),
            $sformatf("C READY at cycle %0d, after PRI %0d started", ready_at, seq_s + 1));
      wait_cycles($urandom_range(200, 20));
      send_pris(cfg_c, 1, 1);
      wait_swap(ready_at, swap_sc, status);
      check(swap_sc == seq_s + 2, $sformatf("swap to C at PRI %0d, the first after READY, expected %0d", swap_sc,
                                            seq_s + 2));
      check(status[0] && status[2] == 1 && slot_state(status, 0) == SLOT_RETIRED,
            $sformatf("small-window slot RETIRED with records in flight, STATUS %08h", status));
      wait_input_done();
      wait_state(0, SLOT_FREE, seen);
      last_out = env.out_mon.seq_last_cycle.exists(swap_sc - 1) ? env.out_mon.seq_last_cycle[swap_sc-1] : 0;
      info($sformatf("swap_traffic: slot 0 FREE at cycle %0d, last output beat of PRI %0d at cycle %0d", seen,
                     swap_sc - 1, last_out));
      check(last_out != 0 && seen > last_out && seen - last_out >= 15000,
            "slot 0 stays RETIRED until the last frame has left egress");
      rep_s = random_replica(cfg_s.l_u);
      clear_ready();
      commit_wave(cfg_s, rep_s, err);
      check(!err, "immediate reload and commit of slot 0 accepted");
      wait_state(0, SLOT_READY, seen);
      send_pris(cfg_s, 2, cfg_s.pri_cycles);
      wait_input_done();
      wait_state(1, SLOT_FREE, seen);
      drain();
      check_swap(swap_sc, cfg_s, cfg_c, "small window to C");
      read_status(status);
      check(status[2] == 0 && slot_state(status, 0) == SLOT_ACTIVE && slot_state(status, 1) == SLOT_FREE,
            $sformatf("STATUS %08h after the reload", status));
      expect_no_overrun();
    endtask
  endclass

  // ABORT of a waveform frame in the inverse, of a READY slot, and with nothing pending
  class fbk_test_abort_frame extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  rep_old;
      fbk_replica  rep_new;
      bit          err;
      bit [31:0]   status;
      bit [31:0]   data;
      longint unsigned start;
      longint unsigned seen;
      longint unsigned compute_time;
      longint unsigned frame_due;
      longint unsigned offset[4];
      int unsigned seq;
      int unsigned held;

      cfg = new();
      cfg.set(12, 2, $urandom_range(300, 100), 10, 1000, 0, 8'h01);
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget();

      // Duration of an undisturbed computation
      rep_old = random_replica(cfg.l_u);
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(rep_old);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "first waveform commit accepted");
      start = cycle;
      wait_state(0, SLOT_READY, seen);
      compute_time = seen - start;
      info($sformatf("abort_frame: computation of %s takes %0d cycles", cfg.sprint(), compute_time));
      stim.randomize_mix(rep_old, cfg.n_rec);
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();

      // A later waveform frame follows a PRI's last channel frame. With one channel that frame starts at
      // most F = N_fft + 4,240 cycles after TLAST and takes U·N_fft cycles at the inverse input, and the
      // waveform frame then stays in the inverse for more than 2·U·N_fft cycles. The first ABORT comes
      // before the PRI's channel frame, the others while the waveform frame is in the inverse.
      frame_due = cfg.nfft() + 4240 + cfg.upsample() * cfg.nfft();
      offset = '{1000, frame_due + 1000, frame_due + 8000, frame_due + 20000};
      held = 0;
      foreach (offset[i]) begin
        rep_old = random_replica(cfg.l_u);
        rep_new = random_replica(cfg.l_u);
        load_replica(rep_old);
        command(CMD_WAVE_COMMIT, err);
        check(!err, "waveform commit to be aborted accepted");
        seq = env.in_mon.next_seq;
        send_pris(cfg, 1, cfg.pri_cycles);
        while (!env.in_mon.tlast_cycle.exists(seq)) wait_cycles(1);
        start = env.in_mon.tlast_cycle[seq];
        while (cycle < start + offset[i]) wait_cycles(1);
        command(CMD_ABORT, err);
        check(!err, "ABORT accepted");
        read_status(status);
        info($sformatf("abort_frame: ABORT %0d cycles after TLAST, slot 1 state %0d", cycle - start,
                       slot_state(status, 1)));
        if (i > 0 && slot_state(status, 1) == SLOT_COMPUTING) begin
          held++;
          if (held == 1) begin
            command(CMD_WAVE_COMMIT, err);
            check(err, "waveform commit while the aborted frame drains refused");
            expect_cause(CAUSE_SLOT_BUSY);
          end
        end

        // Reload and commit as soon as the slot is FREE
        wait_state(1, SLOT_FREE, seen);
        drain();
        read(REG_CAUSE, data);
        info($sformatf("abort_frame: CAUSE %0d once the aborted slot is FREE", data));
        load_replica(rep_new);
        command(CMD_WAVE_COMMIT, err);
        check(!err, "commit of the new replica accepted");
        wait_state(1, SLOT_READY, seen);
        read(REG_SLOT1_EU_LO, data);
        check(data == rep_new.energy() % (64'd1 << 32), $sformatf("SLOT1_EU_LO %08h is the new replica's energy", data));

        // The next PRI swaps, and its records show the new spectrum bit for bit
        send_pris(cfg, 1, cfg.pri_cycles);
        drain();
        wait_state(0, SLOT_FREE, seen);

        // Swap back so that slot 1 is the shadow slot again for the next try
        load_replica(rep_new);
        command(CMD_WAVE_COMMIT, err);
        check(!err, "commit back into slot 0 accepted");
        wait_state(0, SLOT_READY, seen);
        send_pris(cfg, 1, cfg.pri_cycles);
        drain();
        wait_state(1, SLOT_FREE, seen);
      end
      check(held == 3, $sformatf("an ABORT met a waveform frame in flight (%0d of 3 tries)", held));

      info("abort_frame: ABORT of a READY slot");
      load_replica(rep_old);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit accepted");
      wait_state(1, SLOT_READY, seen);
      command(CMD_ABORT, err);
      check(!err, "ABORT of a READY slot accepted");
      read_status(status);
      check(slot_state(status, 1) == SLOT_FREE && !status[1], $sformatf("READY slot FREE at once, STATUS %08h", status));

      info("abort_frame: ABORT with nothing pending");
      command(CMD_ABORT, err);
      check(!err, "ABORT with nothing pending completes without error");
      read_status(data);
      check(data == status, $sformatf("STATUS %08h unchanged by ABORT with nothing pending, was %08h", data, status));
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      expect_no_overrun();
    endtask
  endclass

  // COMMIT during the W beats of a long replica burst
  class fbk_test_commit_mid_burst extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg       cfg;
      fbk_replica   replica;
      fbk_axi_burst b;
      fbk_axi_burst b_next;
      bit           err;
      bit           watching;
      int unsigned  awready_high;
      int unsigned  wait_cycles_seen;
      longint unsigned done_cycle;
      int unsigned  first;

      cfg = new();
      cfg.set(10, 1, 1000, 100, 600);
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget();
      replica = random_replica(cfg.l_u);
      write_sizes(cfg);
      write_regset(cfg);
      first = (cfg.l_u + 1) / 2 - 256;
      load_replica_range(replica, 0, first);

      // Last 256 beats in one slow burst
      b = replica_burst(replica, first, 256);
      foreach (b.gap[i]) b.gap[i] = 2;
      env.axi_drv.aw_queue.push_back(b);
      while (b.aw_cycle == 0 && !b.cut) wait_cycles(1);
      wait_cycles(200);
      b_next = replica_burst(replica, 0, 4);
      env.apb_drv.max_idle = 0;
      watching = 1;
      awready_high = 0;
      wait_cycles_seen = 0;
      fork
        begin
          command(CMD_WAVE_COMMIT, err);
          watching = 0;
        end
        begin
          wait_cycles(3);
          env.axi_drv.aw_queue.push_back(b_next);
        end
        begin
          // AWREADY is watched from the second cycle of the access phase
          while (!(env.apb_vif.psel && env.apb_vif.penable)) @(negedge env.sys.clk_i);
          @(negedge env.sys.clk_i);
          while (watching && !env.apb_vif.pready) begin
            wait_cycles_seen++;
            if (env.axi_vif.awready) awready_high++;
            @(negedge env.sys.clk_i);
          end
        end
      join
      done_cycle = env.apb_drv.done_cycle;
      env.apb_drv.max_idle = 2;
      while (!b_next.done && !b_next.cut) wait_cycles(1);
      info($sformatf("commit_mid_burst: COMMIT waited %0d cycles, B at %0d, COMMIT done at %0d, next AW at %0d",
                     wait_cycles_seen, b.b_cycle, done_cycle, b_next.aw_cycle));
      check(b.done && b.bresp == RESP_OKAY, "long burst ends with OKAY");
      check(wait_cycles_seen > 100, "PREADY held low while the burst's W beats run");
      check(done_cycle >= b.b_cycle, "COMMIT completes after the burst's B response");
      check(awready_high == 0, $sformatf("AWREADY low while the COMMIT waits (%0d cycles high)", awready_high));
      check(b_next.aw_cycle >= done_cycle, "next burst's AW taken only after the COMMIT");
      check(!err, "commit with the whole replica accepted");
      wait_slot(0, SLOT_READY);
      stim.randomize_mix(replica, cfg.n_rec);
      send_pris(cfg, 2, cfg.pri_cycles);
      drain();
      expect_no_overrun();
    endtask
  endclass

  // Compute budget at the mission point and one cycle below the side that binds, for each side
  // that can bind
  class fbk_test_budget extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task try_commit(fbk_cfg cfg, fbk_replica replica, bit expect_ok, string what);
      try_wave_commit(cfg, replica, expect_ok, CAUSE_BUDGET,
                      $sformatf("%s: %s at PRI_CYCLES %0d", what, cfg.sprint(), cfg.pri_cycles));
    endtask

    task try_reg_commit(fbk_cfg cfg, bit expect_ok, string what);
      bit err;
      write_regset(cfg);
      command(CMD_REG_COMMIT, err);
      check(err == !expect_ok, $sformatf("%s: register commit at PRI_CYCLES %0d %s", what, cfg.pri_cycles,
                                         expect_ok ? "accepted" : "refused"));
      if (expect_ok) command(CMD_ABORT, err);
      else expect_cause(CAUSE_BUDGET);
    endtask

    // Accepted at the given PRI_CYCLES and refused one cycle below
    task edge_commit(fbk_cfg cfg, fbk_replica replica, int unsigned limit, string what);
      cfg.pri_cycles = limit;
      try_commit(cfg, replica, 1, $sformatf("%s at its limit", what));
      cfg.pri_cycles = limit - 1;
      try_commit(cfg, replica, 0, $sformatf("%s one cycle short", what));
    endtask

    task edge_reg_commit(fbk_cfg cfg, int unsigned limit, string what);
      cfg.pri_cycles = limit;
      try_reg_commit(cfg, 1, $sformatf("%s at its limit", what));
      cfg.pri_cycles = limit - 1;
      try_reg_commit(cfg, 0, $sformatf("%s one cycle short", what));
    endtask

    function void show(fbk_cfg cfg);
      info($sformatf("budget: %s needs %0d cycles on the inverse side, %0d on the forward side, %0d on the latency side",
                     cfg.sprint(), cfg.budget_inverse(), cfg.budget_forward(), cfg.budget_latency()));
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_cfg      probe_cfg;
      fbk_replica  replica;
      int unsigned forward_binds;

      // Mission point: 8 channels, N_fft 2,048, U 8, N_rec 2,000, real mode, PRI_CYCLES 159,900
      cfg = new();
      cfg.set(11, 3, 800, 80, 2000);
      cfg.real_mode = 1;
      cfg.pri_cycles = 159900;
      replica = chirp(cfg.l_u);
      show(cfg);
      check(cfg.budget_inverse() == 155217, $sformatf("inverse-side minimum %0d, 155,217 by the formula",
                                                      cfg.budget_inverse()));
      check(cfg.budget_latency() == 159584, $sformatf("latency-side minimum %0d, 159,584 by the formula",
                                                      cfg.budget_latency()));
      try_commit(cfg, replica, 1, "mission point");
      edge_commit(cfg, replica, cfg.budget_latency(), "latency side");

      // Shorter records: the inverse side binds
      cfg.set(11, 3, 800, 80, 1000);
      cfg.real_mode = 0;
      show(cfg);
      check(cfg.budget() == cfg.budget_inverse() && cfg.budget_latency() < cfg.budget_inverse(), "inverse side binds");
      edge_commit(cfg, replica, cfg.budget_inverse(), "inverse side");

      // Register commits against an active slot of the mission sizes
      probe_cfg = new();
      probe_cfg.set(11, 3, 800, 80, 2000, 0, 8'h01);
      probe_cfg.real_mode = 1;
      probe_cfg.pri_cycles = 159900;
      setup_wave(probe_cfg, replica);
      stim.randomize_mix(replica, probe_cfg.n_rec);
      send_pris(probe_cfg, 1, probe_cfg.pri_cycles);
      drain();
      cfg.set(11, 3, 800, 80, 2000);
      cfg.real_mode = 1;
      cfg.pri_cycles = 159900;
      try_reg_commit(cfg, 1, "mission point");
      edge_reg_commit(cfg, cfg.budget_latency(), "latency side");
      cfg.real_mode = 0;
      check(cfg.budget_latency() == 157536, $sformatf("complex-mode latency-side minimum %0d, 157,536 by the formula",
                                                      cfg.budget_latency()));
      edge_reg_commit(cfg, cfg.budget(), "complex mode");
      cfg.n_rec = 1000;
      edge_reg_commit(cfg, cfg.budget_inverse(), "inverse side with shorter records");

      // One channel, N_fft 4,096, U 4 in complex mode: the condition with a waveform frame binds
      cfg = new();
      cfg.set(12, 2, 400, 40, 1000, 0, 8'h10);
      cfg.real_mode = 0;
      replica = chirp(cfg.l_u);
      show(cfg);
      check(cfg.budget() == cfg.budget_latency() && cfg.budget_latency() > cfg.budget_inverse(),
            "latency side binds through the waveform-frame condition");
      edge_commit(cfg, replica, cfg.budget(), "waveform-frame condition");

      // The forward side binds nowhere: the latency side exceeds it at every size, mode and channel count
      forward_binds = 0;
      for (int c = 1; c <= NUM_CH; c++)
        for (int n = 8; n <= 12; n++)
          for (int u = 0; u <= 3 && n + u <= 14; u++)
            for (int r = 0; r < 2; r++) begin
              cfg.set(n, u, 1, 0, 1, 0, 8'((1 << c) - 1));
              cfg.real_mode = r;
              if (cfg.budget_forward() >= cfg.budget()) forward_binds++;
            end
      info($sformatf("budget: the forward side binds in %0d configurations", forward_binds));

      // N_fft 4,096 with U 1 in real mode met the forward side alone before the latency side came in
      cfg = new();
      cfg.set(12, 0, 500, 0, 4096);
      cfg.real_mode = 1;
      replica = chirp(cfg.l_u);
      show(cfg);
      check(cfg.budget_forward() == 65792 && cfg.budget_inverse() < cfg.budget_forward(), "forward side above the inverse side");
      cfg.pri_cycles = cfg.budget_forward();
      try_commit(cfg, replica, 0, "forward side met, latency side short");
      edge_commit(cfg, replica, cfg.budget(), "latency side");
      cfg.real_mode = 0;
      edge_commit(cfg, replica, cfg.budget(), "complex mode");
    endtask
  endclass

  // Budget edge and latency over a spread of N_fft, U, channel counts and modes: refused one cycle
  // below the need with cause BUDGET, accepted at it, and then every PRI's last output beat within
  // PRI_CYCLES of its TLAST without output backpressure
  class fbk_test_budget_latency extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // Channel mask with the given number of channels, at random places
    function bit [7:0] random_mask(int unsigned chans);
      int unsigned order[NUM_CH];
      bit [7:0]    mask;
      foreach (order[c]) order[c] = c;
      order.shuffle();
      mask = '0;
      for (int unsigned i = 0; i < chans; i++) mask[order[i]] = 1'b1;
      return mask;
    endfunction

    function string binding(fbk_cfg cfg);
      if (cfg.budget() == cfg.budget_inverse()) return "inverse";
      if (cfg.budget() == cfg.budget_forward()) return "forward";
      return "latency";
    endfunction

    // Refused at need - 1, then accepted at need with the replica already loaded
    task commit_at_need(fbk_cfg cfg, fbk_replica replica, output bit ok);
      bit          err;
      int unsigned slot;
      int unsigned need;
      need = cfg.budget();
      wait_shadow_free();
      shadow_slot(slot);
      cfg.pri_cycles = need - 1;
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(err, $sformatf("commit at PRI_CYCLES %0d, one below the need, refused", need - 1));
      expect_cause(CAUSE_BUDGET);
      expect_irq(IRQ_COMMIT_REFUSE, 1, "COMMIT_REFUSED after the budget refusal");
      write(REG_IRQ_STATUS, 32'd1 << IRQ_COMMIT_REFUSE);
      expect_irq(IRQ_COMMIT_REFUSE, 0, "COMMIT_REFUSED cleared");

      cfg.pri_cycles = need;
      write(REG_SH_PRI_CYC, need);
      command(CMD_WAVE_COMMIT, err);
      check(!err, $sformatf("commit at PRI_CYCLES %0d, the need, accepted", need));
      ok = !err;
      if (ok) wait_slot(slot, SLOT_READY);
    endtask

    task body();
      // N_fft log2, U log2, channels, real mode, and N_rec range
      int unsigned points[12][6] = '{
        '{8, 0, 1, 0, 1, 256},
        '{8, 3, 2, 1, 1, 256},
        '{9, 1, 3, 0, 1, 512},
        '{9, 2, 8, 1, 1, 512},
        '{10, 0, 5, 1, 1, 1024},
        '{10, 1, 8, 0, 1, 1024},
        '{10, 3, 6, 0, 1, 512},
        '{11, 1, 4, 1, 1, 2048},
        '{11, 3, 8, 0, 100, 1000},
        '{12, 0, 2, 0, 1, 4096},
        '{12, 1, 7, 1, 1, 4096},
        '{12, 2, 1, 0, 850, 1900}
      };
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit [7:0]    mask;
      bit          ok;
      int unsigned seq0;
      int unsigned num_pri;
      longint      lat;
      longint      worst;
      real         ratio;
      real         worst_ratio;

      // The coverage run measures one PRI per point
      if (!$value$plusargs("BUDGET_PRIS=%d", num_pri) || num_pri == 0) num_pri = 3;

      // overload_wave's first configuration at the PRI_CYCLES the inverse and forward sides alone allowed
      cfg = new();
      cfg.set(10, 1, 100, 40, 1000);
      cfg.pri_cycles = cfg.budget_throughput();
      check(cfg.pri_cycles == 34493 && cfg.budget() > cfg.pri_cycles,
            $sformatf("overload_wave's configuration needs %0d cycles, more than %0d", cfg.budget(), cfg.pri_cycles));
      try_wave_commit(cfg, random_replica(cfg.l_u), 0, CAUSE_BUDGET,
                      $sformatf("overload_wave's configuration at PRI_CYCLES %0d", cfg.pri_cycles));

      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;
      worst_ratio = 0.0;
      foreach (points[i]) begin
        cfg = new();
        mask = random_mask(points[i][2]);
        if (!cfg.randomize() with {
              nfft_log2 == points[i][0];
              u_log2 == points[i][1];
              zmf == 0;
              ch_mask == mask;
              n_rec inside {[points[i][4]:points[i][5]]};
              l_u <= 300;
            })
          $fatal(1, "no legal configuration for sweep point %0d", i);
        cfg.real_mode = points[i][3];
        check(cfg.legal(), $sformatf("sweep configuration %s is legal", cfg.sprint()));
        replica = random_replica(cfg.l_u);
        info($sformatf("budget_latency: %s needs %0d cycles (inverse %0d, forward %0d, latency %0d), %s side binds",
                       cfg.sprint(), cfg.budget(), cfg.budget_inverse(), cfg.budget_forward(), cfg.budget_latency(),
                       binding(cfg)));
        commit_at_need(cfg, replica, ok);
        if (!ok) continue;

        // PRIs at exactly PRI_CYCLES, without gaps, so that TLAST beats are PRI_CYCLES apart
        stim.randomize_mix(replica, cfg.n_rec);
        seq0 = env.in_mon.next_seq;
        send_pris(cfg, num_pri, cfg.pri_cycles);
        drain();
        worst = 0;
        for (int s = seq0; s < seq0 + num_pri; s++) begin
          lat = latency(s);
          check(lat > 0 && lat <= cfg.pri_cycles, $sformatf("PRI %0d: TLAST to last output beat %0d cycles, PRI_CYCLES %0d",
                                                            s, lat, cfg.pri_cycles));
          if (lat > worst) worst = lat;
        end
        ratio = real'(worst) / real'(cfg.pri_cycles);
        if (ratio > worst_ratio) worst_ratio = ratio;
        info($sformatf("budget_latency: worst latency %0d cycles of %0d (%0.3f)", worst, cfg.pri_cycles, ratio));
      end
      info($sformatf("budget_latency: highest latency over PRI_CYCLES %0.3f", worst_ratio));
      expect_no_overrun();
    endtask
  endclass

  // Blind-range gain table: values, GAIN_LEN and a table with a hole
  class fbk_test_gain_table extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit [15:0]   gains[$];
      bit          err;
      longint unsigned seen;
      int unsigned sizes[2][2] = '{'{9, 2}, '{10, 3}};
      int unsigned slot;

      foreach (sizes[i]) begin
        cfg = new();
        if (!cfg.randomize() with {
              nfft_log2 == sizes[i][0];
              u_log2 == sizes[i][1];
              zmf == 1;
              ch_mask == 8'hFF;
              m >= 16;
              l_u <= 600;
            })
          $fatal(1, "no ZMF configuration");
        cfg.pri_cycles = cfg.budget();
        replica = random_replica(cfg.l_u);
        random_gains(cfg.gain_entries(), gains);
        gains[0] = 16'hFFFF;
        gains[gains.size() - 1] = 16'h0000;
        info($sformatf("gain_table: %s with %0d gain entries", cfg.sprint(), gains.size()));
        shadow_slot(slot);

        // One beat short of U*M entries
        write_sizes(cfg);
        write_regset(cfg);
        load_replica(replica);
        if (gains.size() > 4) begin
          load_gain_values(gains, 0, (gains.size() + 3) / 4 - 1);
          command(CMD_WAVE_COMMIT, err);
          check(err, "waveform commit with a short gain table refused");
          expect_cause(CAUSE_GAIN_LEN);
        end
        load_gain_values(gains);
        command(CMD_WAVE_COMMIT, err);
        check(!err, "waveform commit with the whole gain table accepted");
        wait_state(slot, SLOT_READY, seen);

        // Targets in the blind range and mixed data
        stim.randomize_mix(replica, cfg.m);
        send_pris(cfg, 2, cfg.pri_cycles);
        drain();
      end

      info("gain_table: a gain table with a hole is refused");
      shadow_slot(slot);
      cfg.set(10, 3, cfg.l_u, cfg.m, cfg.n_rec, 1);
      write_sizes(cfg);
      load_replica(replica);
      load_gain_values(gains);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "commit accepted");
      wait_state(slot, SLOT_READY, seen);

      // Bursts refused while the slot is READY, then ABORT frees it and only the later part lands
      begin
        fbk_axi_burst b;
        bit [63:0]    data[$];
        data.push_back(64'h0001_0002_0003_0004);
        data.push_back(64'h0005_0006_0007_0008);
        b = table_burst(GAIN_BASE, data, 0, 2);
        env.axi_drv.write(b);
        check(b.bresp == RESP_SLVERR, "gain burst to a READY slot refused");
      end
      command(CMD_ABORT, err);
      wait_state(slot, SLOT_FREE, seen);
      load_replica(replica);
      load_gain_values(gains, 2, (gains.size() + 3) / 4);
      command(CMD_WAVE_COMMIT, err);
      check(err, "waveform commit with a hole at the start of the gain table refused");
      expect_cause(CAUSE_GAIN_LEN);
      load_gain_values(gains, 0, 2);
      command(CMD_WAVE_COMMIT, err);
      check(err, "gain table still short: the earlier bursts started past the loaded length");
      expect_cause(CAUSE_GAIN_LEN);
      load_gain_values(gains);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit after the whole gain table accepted");
      wait_state(slot, SLOT_READY, seen);
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      expect_no_overrun();
    endtask
  endclass

  // Noise estimator registers, gates, backpressure, swaps and the NOISE_LO capture
  class fbk_test_noise_est extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // Every channel's four words, each read checked by the model and against its published record
    task read_noise(fbk_cfg cfg, string what);
      bit [31:0] word[4];
      wide_t     sum;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int w = 0; w < 4; w++) read(REG_NOISE_BASE + 16 * c + 4 * w, word[w]);
        sum = {word[2][13:0], word[1], word[0]};
        if (cfg.ch_mask[c]) begin
          check(sum == env.model.noise_sum[c] && word[3] == env.model.noise_count[c],
                $sformatf("%s: channel %0d noise sum %0h count %0d, model %0h count %0d", what, c, sum, word[3],
                          env.model.noise_sum[c], env.model.noise_count[c]));
        end
      end
    endtask

    task run_gate(fbk_cfg cfg, fbk_replica replica, int unsigned start, int unsigned len, string what);
      bit err;
      cfg.gate_start = start;
      cfg.gate_len = len;
      write_regset(cfg);
      command(CMD_REG_COMMIT, err);
      check(!err, $sformatf("%s: register commit accepted", what));
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      wait_cycles(20);
      read_noise(cfg, what);
    endtask

    task body();
      fbk_cfg      cfg;
      fbk_cfg      cfg_b;
      fbk_replica  replica;
      fbk_replica  rep_b;
      bit [31:0]   first[4];
      bit [31:0]   word;
      bit          err;
      int unsigned frame;

      cfg = new();
      random_sizes(cfg, 9, 1, 0, 0, 8'hFF, 600);
      cfg.pri_cycles = cfg.budget() * 2;
      cfg.gate_start = cfg.upsample() * cfg.m + 10;
      cfg.gate_len = 100;
      replica = random_replica(cfg.l_u);
      frame = cfg.upsample() * cfg.n_rec;
      setup_wave(cfg, replica);
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = GEN_NOISE;
        stim.gen[c].rms = 4.0 * (1 << (2 * c));
      end
      info($sformatf("noise_est: %s", cfg.sprint()));
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      wait_cycles(20);
      expect_irq(IRQ_NOISE_READY, 1, "NOISE_READY after the first records");
      read_noise(cfg, "gate in the window");

      info("noise_est: NOISE_READY clears and rises again");
      write(REG_IRQ_STATUS, 32'd1 << IRQ_NOISE_READY);
      expect_irq(IRQ_NOISE_READY, 0, "NOISE_READY cleared");
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      wait_cycles(20);
      expect_irq(IRQ_NOISE_READY, 1, "NOISE_READY after the next records");

      info("noise_est: NOISE_LO captures the other words of its channel");
      for (int w = 0; w < 4; w++) read(REG_NOISE_BASE + 16 * 3 + 4 * w, first[w]);
      read(REG_NOISE_BASE + 16 * 3, word);
      stim.gen[3].rms = 3000.0;
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      wait_cycles(20);
      for (int w = 1; w < 4; w++) begin
        read(REG_NOISE_BASE + 16 * 3 + 4 * w, word);
        check(word == first[w], $sformatf("noise word %0d holds the captured %08h after a new record, read %08h", w,
                                          first[w], word));
      end
      read(REG_NOISE_BASE + 16 * 3, word);
      read(REG_NOISE_BASE + 16 * 3 + 4, word);
      check(word != first[1], $sformatf("new record's NOISE_MID %08h differs from the captured one", word));
      read_noise(cfg, "after the capture");

      info("noise_est: gates");
      run_gate(cfg, replica, 0, 0, "empty gate");
      run_gate(cfg, replica, frame, 500, "gate past the window");
      run_gate(cfg, replica, 0, 16384, "full window");
      run_gate(cfg, replica, 0, cfg.upsample() * cfg.m + 5, "gate ending just past the blanked bins");
      run_gate(cfg, replica, frame - 3, 20, "gate over the last bins");

      info("noise_est: backpressure");
      env.out_mon.bp_pct = 40;
      cfg.pri_cycles = spacing_for(cfg, 40);
      run_gate(cfg, replica, $urandom_range(frame / 2), $urandom_range(frame, 1), "random gate under backpressure");
      env.out_mon.bp_pct = 0;

      info("noise_est: across a waveform swap with a new gate");
      cfg_b = new();
      random_sizes(cfg_b, 10, 0, 0, 0, 8'hA5, 800);
      cfg_b.pri_cycles = cfg.pri_cycles > cfg_b.budget() ? cfg.pri_cycles : cfg_b.budget();
      cfg_b.gate_start = cfg_b.m + 7;
      cfg_b.gate_len = 333;
      rep_b = random_replica(cfg_b.l_u);
      send_pris(cfg, 2, cfg_b.pri_cycles);
      start_poller();
      commit_wave(cfg_b, rep_b, err);
      check(!err, "waveform commit with a new gate accepted");
      while (ready_seen[1] == 0) wait_cycles(16);
      send_pris(cfg_b, 2, cfg_b.pri_cycles);
      wait_input_done();
      stop_poller();
      drain();
      wait_cycles(20);
      read_noise(cfg_b, "after the swap");
      expect_no_overrun();
    endtask
  endclass

  // Every interrupt cause, its clear, its enable and irq_o
  class fbk_test_irq_causes extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task clear_all();
      write(REG_IRQ_STATUS, 32'h7FF);
    endtask

    // Status bit set by its event, irq_o only with the enable, cleared by W1C
    task observe(int unsigned bit_index, string name);
      bit [31:0] data;
      wait_cycles(4);
      read(REG_IRQ_STATUS, data);
      check(data[bit_index], $sformatf("%s sets IRQ_STATUS bit %0d (%03h)", name, bit_index, data));
      write(REG_IRQ_ENABLE, 0);
      wait_cycles(2);
      check(env.sys.irq === 1'b0, $sformatf("irq_o low with %s set but not enabled", name));
      write(REG_IRQ_ENABLE, 32'd1 << bit_index);
      wait_cycles(2);
      check(env.sys.irq === 1'b1, $sformatf("irq_o high with %s set and enabled", name));
      write(REG_IRQ_STATUS, 32'd1 << bit_index);
      wait_cycles(2);
      read(REG_IRQ_STATUS, data);
      check(!data[bit_index], $sformatf("%s cleared by writing one", name));
      check(env.sys.irq === 1'b0, $sformatf("irq_o low after %s cleared", name));
      write(REG_IRQ_ENABLE, 0);
    endtask

    // Stray beat placed so that FRAMING is set at a given edge against an IRQ_STATUS clear. The clear
    // takes effect at the edge that ends its second access cycle (edge c), and a stray beat in cycle t
    // sets FRAMING at edge t + 2. With the beat in the clear's setup cycle (lead 2) both meet at edge c
    // and the event must win, while a beat a cycle earlier (lead 3) is cleared.
    task framing_at_clear(int unsigned lead);
      bit [31:0] data;
      bit [31:0] count;
      bit [31:0] count_after;
      bit        ready;
      bit        expect_set;
      int unsigned waited;
      expect_set = lead <= 2;
      read(REG_CNT_FRAMING, count);
      while (env.apb_drv.requests.size() != 0 || !env.in_drv.idle_now()) wait_cycles(1);
      wait_cycles(4);

      // stray beat, lead - 2 cycles before the clear's setup cycle
      @(posedge env.sys.clk_i);
      #0.1;
      env.in_vif.tdata = {8{32'h0001_0001}};
      env.in_vif.tuser = 1'b0;
      env.in_vif.tlast = 1'b0;
      env.in_vif.tvalid = 1'b1;
      repeat (lead - 2) begin
        @(posedge env.sys.clk_i);
        #0.1;
        env.in_drv.idle();
      end

      // setup and first access cycle of the clear
      env.apb_vif.psel = 1'b1;
      env.apb_vif.penable = 1'b0;
      env.apb_vif.pwrite = 1'b1;
      env.apb_vif.paddr = REG_IRQ_STATUS;
      env.apb_vif.pwdata = 32'd1 << IRQ_FRAMING;
      env.apb_vif.pstrb = 4'hF;
      @(negedge env.sys.clk_i);
      check(env.in_vif.tready === 1'b1, "stray beat taken");
      @(posedge env.sys.clk_i);
      #0.1;
      env.in_drv.idle();
      env.apb_vif.penable = 1'b1;
      @(negedge env.sys.clk_i);
      check(env.apb_vif.pready === 1'b0, "PREADY low in the first access cycle of the clear");
      ready = env.apb_vif.pready === 1'b1;
      @(posedge env.sys.clk_i);
      #0.1;

      // End the access only with PREADY, as APB requires, should the wait state differ
      waited = 0;
      while (!ready && waited < 16) begin
        @(negedge env.sys.clk_i);
        ready = env.apb_vif.pready === 1'b1;
        if (waited == 0) check(ready, "clear completes in its second access cycle");
        @(posedge env.sys.clk_i);
        #0.1;
        waited++;
      end
      env.apb_drv.idle();
      read(REG_IRQ_STATUS, data);
      if (expect_set)
        check(data[IRQ_FRAMING], $sformatf("FRAMING set at the edge of its clear wins, IRQ_STATUS %03h", data));
      else
        check(!data[IRQ_FRAMING], $sformatf("FRAMING set an edge before its clear is cleared, IRQ_STATUS %03h",
                                            data));
      read(REG_CNT_FRAMING, count_after);
      check(count_after == count + 1, "stray beat counted");
    endtask

    task body();
      fbk_cfg      cfg;
      fbk_cfg      cfg_b;
      fbk_replica  replica;
      fbk_replica  full;
      fbk_axi_burst b;
      bit [63:0]   data[$];
      bit [15:0]   gains[$];
      bit          err;
      bit [31:0]   value;
      longint unsigned seen;

      info("irq_causes: nothing set after reset");
      read(REG_IRQ_STATUS, value);
      check(value == 0, $sformatf("IRQ_STATUS %03h after reset", value));
      check(env.sys.irq === 1'b0, "irq_o low after reset");

      cfg = new();
      cfg.set(10, 0, 512, 300, 800, 1);
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget();
      stim.set_all(GEN_ZERO);

      info("irq_causes: DROP_INACTIVE");
      send_pris(cfg, 1, 0);
      wait_input_done();
      observe(IRQ_DROP_INACTIVE, "DROP_INACTIVE");

      info("irq_causes: REFUSED_WRITE");
      write_reg(REG_ID, 0, err);
      observe(IRQ_REFUSED_WRITE, "REFUSED_WRITE");

      info("irq_causes: WLAST");
      b = new();
      repeat (4) data.push_back({$urandom, $urandom});
      b.add_beats(data, 0);
      b.len = 5;
      env.axi_drv.write(b);
      observe(IRQ_WLAST, "WLAST");

      info("irq_causes: COMMIT_REFUSED");
      cfg_b = new();
      cfg_b.set(10, 0, 512, 300, 800, 1, 8'h00);
      write_regset(cfg_b);
      write_sizes(cfg_b);
      command(CMD_WAVE_COMMIT, err);
      check(err, "commit with an empty channel mask refused");
      observe(IRQ_COMMIT_REFUSE, "COMMIT_REFUSED");

      info("irq_causes: SHADOW_READY");
      full = new();
      full.make_const(cfg.l_u, 32767, 32767);
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(full);
      gains.delete();
      repeat (cfg.gain_entries()) gains.push_back(16'hFFFF);
      load_gain_values(gains);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit accepted");
      wait_state(0, SLOT_READY, seen);
      observe(IRQ_SHADOW_READY, "SHADOW_READY");

      info("irq_causes: SWAP_DONE, SATURATION, NOISE_READY");
      stim.set_all(GEN_DC);
      foreach (stim.gen[c]) begin
        stim.gen[c].level_i = 32767;
        stim.gen[c].level_q = 32767;
      end
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      observe(IRQ_SWAP_DONE, "SWAP_DONE");
      check(env.out_mon.sat_beats > 0, "full-scale DC with gain 16 in the blind range saturates");
      observe(IRQ_SATURATION, "SATURATION");
      observe(IRQ_NOISE_READY, "NOISE_READY");

      info("irq_causes: FRAMING and SHORT_PRI");
      send_pri(stim.make_pri(10, cfg.pri_cycles));
      wait_input_done();
      drain();
      observe(IRQ_SHORT_PRI, "SHORT_PRI");
      send_pri(stim.make_pri(1, 0, 0, 0));
      wait_input_done();
      observe(IRQ_FRAMING, "FRAMING");

      info("irq_causes: DROP_OVERRUN");
      env.sb.allow_drops = 1;
      default_gap_pct = 0;
      send_pris(cfg, 6, cfg.n_rec + 20);
      drain(.quiet(20000));
      env.sb.flush_drops();
      observe(IRQ_DROP_OVERRUN, "DROP_OVERRUN");
      env.sb.allow_drops = 0;

      info("irq_causes: event in the cycle of its clear");
      send_pri(stim.make_pri(1, 0, 0, 0));
      wait_input_done();
      wait_cycles(4);
      framing_at_clear(2);
      framing_at_clear(3);
    endtask
  endclass

  // Reset of the block alone in mid-traffic, an access on every port in the first cycle after it, and the
  // hazard of a table master that is neither reset nor drained
  class fbk_test_reset_ports extends fbk_test_reset_traffic;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task expect_clean();
      bit [31:0] status;
      bit [31:0] value;
      read(REG_STATUS, status);
      check(status == 0, $sformatf("STATUS %08h after reset, both slots FREE and nothing active", status));
      read(REG_IRQ_ENABLE, value);
      check(value == 0, "IRQ_ENABLE clear after reset");
    endtask

    // Hand-driven inputs change just after a rising edge. One raised at a falling edge is taken at the next
    // rising edge, while the handshake loops and the monitors, which sample at falling edges, miss it.
    task align();
      if (env.sys.clk_i !== 1'b1) @(posedge env.sys.clk_i);
      #0.1;
    endtask

    // One AXI beat driven by hand
    task w_beat(bit [63:0] data, bit last);
      bit taken;
      align();
      env.axi_vif.wdata = data;
      env.axi_vif.wstrb = 8'hFF;
      env.axi_vif.wlast = last;
      env.axi_vif.wvalid = 1'b1;
      do begin
        @(negedge env.sys.clk_i);
        taken = env.axi_vif.wready && env.sys.rst_ni;
        @(posedge env.sys.clk_i);
        #0.1;
      end while (!taken);
      env.axi_vif.wvalid = 1'b0;
      env.axi_vif.wlast = 1'b0;
    endtask

    task aw_beat(fbk_axi_burst b);
      bit taken;
      align();
      env.axi_vif.awid = b.id;
      env.axi_vif.awaddr = b.addr;
      env.axi_vif.awlen = b.len;
      env.axi_vif.awsize = 3;
      env.axi_vif.awburst = BURST_INCR;
      env.axi_vif.awvalid = 1'b1;
      do begin
        @(negedge env.sys.clk_i);
        taken = env.axi_vif.awready;
        @(posedge env.sys.clk_i);
        #0.1;
      end while (!taken);
      env.axi_vif.awvalid = 1'b0;
      env.axi_drv.b_queue.push_back(b);
    endtask

    // What the testbench knows of the block, forgotten at its reset
    function void forget_block();
      env.model.reset();
      env.in_mon.next_seq = 0;
      env.in_mon.open = 0;
      env.axi_mon.clear();
      env.axi_drv.b_queue.delete();
      env.out_mon.seen.delete();
      env.sb.bin = 0;
    endfunction

    // Block reset while the table master keeps going
    task reset_block_only();
      env.sys.rst_ni = 1'b0;
      forget_block();
      repeat (5) @(posedge env.sys.clk_i);
      #0.5;
      env.sys.rst_ni = 1'b1;
      repeat (2) @(posedge env.sys.clk_i);
    endtask

    // Beside first_cycle: the consumer is ready in the first cycle after reset and the block has nothing
    // to send, and the APB access set up in that cycle completes after the one wait state of a normal
    // access
    task first_cycle_more();
      @(negedge env.sys.clk_i);
      check(env.out_vif.tready && !env.out_vif.tvalid,
            $sformatf("AXIS out ready in the first cycle after reset with TVALID low, TREADY %b TVALID %b",
                      env.out_vif.tready, env.out_vif.tvalid));
      @(negedge env.sys.clk_i);
      check(env.apb_vif.psel && env.apb_vif.penable && !env.apb_vif.pready,
            $sformatf("APB access set up in the first cycle after reset waits in its first access cycle, PSEL %b PENABLE %b PREADY %b",
                      env.apb_vif.psel, env.apb_vif.penable, env.apb_vif.pready));
      @(negedge env.sys.clk_i);
      check(env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready,
            $sformatf("APB access set up in the first cycle after reset completes in its second access cycle, PSEL %b PENABLE %b PREADY %b",
                      env.apb_vif.psel, env.apb_vif.penable, env.apb_vif.pready));
    endtask

    // PRIs never closer than PRI_CYCLES until an input record and an output record are open together.
    // Within the latency side of the budget a PRI's last output beat comes before the next PRI's beats,
    // so the consumer holds TREADY low from the first bins of an output record until the next PRI's beats
    // run, as output backpressure may.
    task open_records(fbk_cfg cfg, int unsigned max_pris = 6);
      int unsigned     sent;
      longint unsigned start;
      bit              due;
      start = cycle;
      sent = 0;
      forever begin
        wait_cycles(1);
        if (env.in_mon.open && env.in_vif.tvalid && cycle - env.in_drv.last_start > 8 && env.sb.bin > 0) break;
        due = !env.in_drv.started || cycle >= env.in_drv.last_start + cfg.pri_cycles;
        if (env.in_drv.idle_now() && due && sent < max_pris &&
            ((env.sb.bin > 0 && env.sb.bin < cfg.out_bins() / 4) || env.model.expected.size() == 0)) begin
          stim.gap_pct = default_gap_pct;
          send_pri(stim.make_pri(cfg.n_rec, 0));
          sent++;
        end
        if (sent > 0 && sent < max_pris && env.in_drv.idle_now() && env.sb.bin > 0 && env.sb.bin < cfg.out_bins() / 4)
          env.out_mon.hold_low = 1;
        if (cycle - start > 2000000 || (sent == max_pris && env.in_drv.idle_now())) break;
      end
      env.out_mon.hold_low = 0;
      info($sformatf("reset_ports: records open on both streams after %0d PRIs, %0d bins out", sent, env.sb.bin));
    endtask

    // Block reset alone with a transfer offered on every port through it. The stream source and the APB
    // master are not reset, the table master has drained and offers its next burst, AW and W together,
    // and the stream consumer is reset with the block and keeps TREADY high.
    task reset_with_ports_held(fbk_replica replica);
      fbk_axi_burst    b;
      bit [31:0]       id;
      string           port[5] = '{"AXIS in", "APB", "AW", "W", "AXIS out"};
      bit              offer[5];
      bit              accept[5];
      bit              offered[5];
      int unsigned     taken[5];
      int unsigned     hold;
      int unsigned     waited;
      longint unsigned first;
      longint unsigned w_cycle;
      longint unsigned apb_cycle;

      b = replica_burst(replica, 0, 4);
      hold = $urandom_range(8, 3);
      env.apb_drv.max_idle = 0;
      env.out_mon.bp_pct = 0;
      align();
      env.sys.rst_ni = 1'b0;
      forget_block();
      fork
        read(REG_ID, id);
        aw_beat(b);
        foreach (b.data[i]) w_beat(b.data[i], b.last[i]);
        begin
          repeat (hold) @(posedge env.sys.clk_i);
          #0.5;
          env.sys.rst_ni = 1'b1;
        end

        // Offers and handshakes until the synchronized release, then the first cycle
        begin
          forever begin
            @(negedge env.sys.clk_i);
            if (env.sys.rst_ni && env.cycles_out_of_reset >= RESET_LATENCY) break;
            offer = '{env.in_vif.tvalid, env.apb_vif.psel && env.apb_vif.penable, env.axi_vif.awvalid,
                      env.axi_vif.wvalid, env.out_vif.tready};
            accept = '{env.in_vif.tready, env.apb_vif.pready, env.axi_vif.awready, env.axi_vif.wready,
                       env.out_vif.tvalid};
            foreach (port[p]) begin
              offered[p] |= offer[p];
              if (offer[p] && accept[p]) taken[p]++;
            end
          end
          first = cycle;
          check(env.in_vif.tvalid && env.in_vif.tready, "AXIS in beat held through reset taken in the first cycle after it");
          check(env.apb_vif.psel && env.apb_vif.penable, "APB access phase held into the first cycle after reset");
          check(env.axi_vif.awvalid && env.axi_vif.awready, "AW held through reset taken in the first cycle after it");
          check(env.out_vif.tready && !env.out_vif.tvalid, "AXIS out ready in the first cycle after reset with TVALID low");
          w_cycle = 0;
          apb_cycle = 0;
          waited = 0;
          forever begin
            if (w_cycle == 0 && env.axi_vif.wvalid && env.axi_vif.wready) w_cycle = cycle;
            if (apb_cycle == 0 && env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready) begin
              apb_cycle = cycle;
              check(!env.apb_vif.pslverr, "APB access held through reset completes without error");
            end
            if ((w_cycle != 0 && apb_cycle != 0) || waited == 16) break;
            @(negedge env.sys.clk_i);
            waited++;
          end
        end
      join
      info($sformatf("reset_ports: reset held %0d cycles, first cycle after it %0d, first W beat taken at %0d, APB access done at %0d",
                     hold, first, w_cycle, apb_cycle));
      foreach (port[p]) begin
        check(offered[p], $sformatf("%s offered a transfer during reset", port[p]));
        check(taken[p] == 0, $sformatf("%s took no transfer before the synchronized release (%0d taken)", port[p],
                                       taken[p]));
      end
      check(w_cycle > first, "first W beat taken after its AW, not before or with it");

      // The block saw no setup phase in reset, so the first cycle after it serves as one, followed by the
      // wait state of a normal access
      check(apb_cycle == first + 2,
            $sformatf("APB access held through reset completes in the third cycle after it (%0d)",
                      apb_cycle - first + 1));
      check(id == ID_VALUE, $sformatf("ID read held through reset gives %08h", id));
      waited = 0;
      while (!b.done && waited < 200) begin
        wait_cycles(1);
        waited++;
      end
      check(b.done && b.bresp == RESP_OKAY && b.bid == b.id,
            $sformatf("burst offered during reset ends with OKAY, BID %0d, AWID %0d", b.bid, b.id));
      env.apb_drv.max_idle = 2;
    endtask

    task body();
      fbk_cfg       cfg;
      fbk_cfg       big;
      fbk_replica   replica;
      fbk_axi_burst b;
      fbk_axi_burst b2;
      fbk_axi_burst b3;
      fbk_cfg       probe_cfg;
      int unsigned  early;
      bit [63:0]    words[$];
      bit [63:0]    own[$];
      bit           err;
      bit [31:0]    lo;
      bit [31:0]    hi;
      bit [31:0]    status;
      bit [31:0]    framing;
      longint       energy;

      cfg = new();
      if (!cfg.randomize() with {
            nfft_log2 == 9;
            u_log2 == 1;
            zmf == 0;
            ch_mask == 8'hFF;
            l_u <= 400;
            n_rec >= 200;
          })
        $fatal(1, "no legal configuration");
      cfg.pri_cycles = spacing_for(cfg, 20);
      replica = random_replica(cfg.l_u);

      // The table master and the consumer are reset with the block, the burst is cut and gets no B
      info("reset_ports: mid-record on AXIS in and out and mid-burst on AXI4 at once");
      setup_wave(cfg, replica);
      env.out_mon.bp_pct = 20;
      stim.randomize_mix(replica, cfg.n_rec);
      open_records(cfg);
      b = replica_burst(replica, 0, 100);
      foreach (b.gap[i]) b.gap[i] = 2;
      env.axi_drv.aw_queue.push_back(b);
      while (b.aw_cycle == 0 && !b.cut) wait_cycles(1);
      wait_cycles(40);
      check(env.in_drv.busy, "input PRI open at the reset");
      check(env.in_mon.open, "input record open at the reset");
      check(env.sb.bin > 0, $sformatf("output record open at the reset, %0d bins out", env.sb.bin));
      check(b.aw_cycle != 0 && !b.done, "table burst open at the reset");
      env.out_mon.bp_pct = 0;
      env.reset(.settle(RESET_LATENCY));
      fork
        first_cycle(replica);
        first_cycle_more();
      join
      check(!b.done, "burst cut by the reset gets no B response");
      expect_clean();
      cfg.pri_cycles = spacing_for(cfg, 0);
      setup_wave(cfg, replica);
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();

      info("reset_ports: mid-computation of a waveform");
      big = new();
      big.set(12, 2, 300, 10, 1000, 0, 8'h01);
      big.pri_cycles = big.budget();
      write_sizes(big);
      write_regset(big);
      load_replica(random_replica(big.l_u));
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit accepted");
      wait_cycles(5000);
      read(REG_STATUS, status);
      check(slot_state(status, 1) == SLOT_COMPUTING, $sformatf("slot 1 computing at the reset, STATUS %08h", status));
      env.reset(.settle(RESET_LATENCY));
      fork
        first_cycle(replica);
        first_cycle_more();
      join
      expect_clean();
      setup_wave(cfg, replica);
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();

      // Source and APB master not reset, table master drained, consumer reset with the block
      info("reset_ports: block reset alone in mid-record, a transfer offered on every port through it");
      env.out_mon.bp_pct = 5;
      default_gap_pct = 0;
      stim.randomize_mix(replica, cfg.n_rec);
      open_records(cfg);
      default_gap_pct = 10;
      check(env.in_mon.open && env.in_vif.tvalid, "input record open, a beat offered, at the reset");
      check(env.sb.bin > 0, $sformatf("output record open at the reset, %0d bins out", env.sb.bin));
      check(env.axi_drv.aw_queue.size() == 0 && env.axi_drv.w_queue.size() == 0 && env.axi_drv.b_queue.size() == 0,
            "table master drained before the reset");
      reset_with_ports_held(replica);
      send_pris(cfg, 1, cfg.pri_cycles);
      wait_input_done();
      wait_cycles(100);
      expect_clean();
      check(env.in_mon.next_seq == 1, $sformatf("one PRI started after the reset (%0d)", env.in_mon.next_seq));
      expect_reg(REG_PRI_SEQ, 1, "PRI_SEQ after the reset and one PRI");
      expect_reg(REG_CNT_INACT, 1, "CNT_INACT, the PRI after the reset dropped with nothing active");
      read(REG_CNT_FRAMING, framing);
      check(framing > 0, $sformatf("beats of the cut PRI after the reset counted as framing errors (%0d)", framing));
      env.out_mon.bp_pct = 0;
      setup_wave(cfg, replica);
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      expect_no_overrun();

      // Outside the integration rule: the table master is neither reset nor drained, and its leftover W beats
      // become the next burst's data, as the interface document warns
      info("reset_ports: block reset alone in mid-burst, table master left running");
      env.reset(.settle(RESET_LATENCY));
      b = new();
      b.id = 1;
      b.addr = 0;
      b.len = 15;
      for (int i = 0; i < 16; i++) words.push_back({$urandom, $urandom});
      aw_beat(b);
      for (int i = 0; i < 6; i++) w_beat(words[i], 0);
      reset_block_only();

      // Next burst: AW at sample 0, while the master still owes beats 6 to 15 of the cut burst
      b2 = new();
      b2.id = 2;
      b2.addr = 0;
      b2.len = 9;
      early = 0;
      fork
        for (int i = 6; i < 16; i++) w_beat(words[i], i == 15);
        begin
          repeat (10) begin
            @(negedge env.sys.clk_i);
            if (env.axi_vif.wvalid && env.axi_vif.wready) early++;
          end
          aw_beat(b2);
          b2.aw_cycle = cycle;
        end
      join
      check(early == 0, $sformatf("no W beat taken after the reset before the next AW (%0d taken)", early));
      info($sformatf("reset_ports: %0d W beats taken before the next AW, its AW at cycle %0d", early, b2.aw_cycle));
      wait_cycles(200);
      info($sformatf("reset_ports: second burst B %0d BRESP %0d", b2.done, b2.bresp));
      check(b2.done && b2.bresp == RESP_OKAY, "burst after the reset ends with OKAY on the leftover beats");

      // The master's own data for the second burst goes out under one more AW
      b3 = new();
      b3.id = 3;
      b3.addr = 80;
      b3.len = 9;
      for (int i = 0; i < 10; i++) own.push_back({$urandom, $urandom});
      fork
        aw_beat(b3);
        for (int i = 0; i < 10; i++) w_beat(own[i], i == 9);
      join
      wait_cycles(200);
      check(b3.done, "third burst gets its B response");
      env.axi_drv.idle();

      // E_u of samples 0 to 39 shows which data landed where
      energy = 0;
      for (int i = 0; i < 10; i++)
        for (int h = 0; h < 2; h++) begin
          energy += longint'($signed(words[6+i][32*h+:16])) ** 2 + longint'($signed(words[6+i][32*h+16+:16])) ** 2;
          energy += longint'($signed(own[i][32*h+:16])) ** 2 + longint'($signed(own[i][32*h+16+:16])) ** 2;
        end
      probe_cfg = new();
      probe_cfg.set(9, 0, 40, 0, 512);
      probe_cfg.pri_cycles = probe_cfg.budget();
      write_sizes(probe_cfg);
      write_regset(probe_cfg);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "commit of the replica written after the cut accepted");
      wait_slot(0, SLOT_READY);
      read(REG_SLOT0_EU_LO, lo);
      read(REG_SLOT0_EU_HI, hi);
      info($sformatf("reset_ports: E_u %0d, expected %0d with the cut burst's leftover beats at sample 0",
                     {hi[13:0], lo}, energy));
      check({hi[13:0], lo} == energy, "leftover W beats of the cut burst were written as the next burst's data");
    endtask
  endclass

  // Overload: the waveform frame still starts, and a frame in the gap does not delay records
  class fbk_test_overload_wave extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_cfg      cfg_b;
      fbk_replica  replica;
      fbk_replica  rep_b;
      bit          err;
      longint unsigned start;
      longint unsigned seen;
      longint      lat;
      longint      base_max;
      longint      load_max;
      int unsigned seq0;
      int unsigned bound;

      // Overload: PRI_CYCLES passes the budget, but the PRIs come as fast as the input allows, far
      // faster than it promises, so a channel frame is always ready
      cfg = new();
      cfg.set(10, 1, 100, 40, 1000);
      cfg.pri_cycles = cfg.budget();
      replica = random_replica(cfg.l_u);
      setup_wave(cfg, replica);
      stim.randomize_mix(replica, cfg.n_rec);
      env.sb.allow_drops = 1;
      default_gap_pct = 0;
      send_pris(cfg, 40, cfg.n_rec + 50);
      wait_cycles(5 * cfg.n_rec);
      cfg_b = new();
      cfg_b.set(11, 2, 1500, 40, 1000);
      cfg_b.pri_cycles = cfg_b.budget();
      rep_b = random_replica(cfg_b.l_u);
      start_poller();
      commit_wave(cfg_b, rep_b, err);
      check(!err, "waveform commit under overload accepted");
      start = cycle;
      while (ready_seen[1] == 0 && cycle - start < 4000000) wait_cycles(16);
      bound = 2 * cfg.pri_cycles + 4 * cfg_b.nfft() * cfg_b.upsample() + 8 * cfg.nfft() * cfg.upsample() + 20000;
      info($sformatf("overload_wave: READY %0d cycles after the commit under overload, bound %0d",
                     ready_seen[1] - start, bound));
      check(ready_seen[1] != 0 && ready_seen[1] - start <= bound, "waveform commit completes within the bound");
      wait_input_done();
      send_pris(cfg, 2, cfg_b.pri_cycles);
      wait_input_done();
      wait_state(0, SLOT_FREE, seen);
      stop_poller();
      drain(.quiet(30000));
      env.sb.flush_drops();
      env.sb.allow_drops = 0;
      default_gap_pct = 10;
      info($sformatf("overload_wave: %0d PRIs dropped under overload", env.sb.dropped_pris));

      // Latency from TLAST to the last output beat, without and with a waveform load in the gap
      cfg = new();
      cfg.set(10, 1, 100, 40, 1000);
      cfg.pri_cycles = cfg.budget();
      cfg_b = new();
      cfg_b.set(12, 2, 400, 40, 1000, 0, 8'h01);
      cfg_b.pri_cycles = cfg.pri_cycles;
      check(cfg_b.budget() <= cfg.pri_cycles, "second waveform fits the same PRI");
      rep_b = random_replica(cfg_b.l_u);
      setup_wave(cfg, replica);
      seq0 = env.in_mon.next_seq;
      send_pris(cfg, 4, cfg.pri_cycles);
      drain();
      wait_slot(1, SLOT_FREE);
      base_max = 0;
      for (int s = seq0 + 1; s < seq0 + 4; s++) begin
        lat = latency(s);
        info($sformatf("overload_wave: PRI %0d latency %0d cycles without a load", s, lat));
        if (lat > base_max) base_max = lat;
      end

      // The commit comes in the gap after a PRI's last output
      seq0 = env.in_mon.next_seq;
      send_pris(cfg, 3, cfg.pri_cycles);
      while (!env.out_mon.seq_last_cycle.exists(seq0) || env.model.expected.size() > 0) wait_cycles(16);
      start_poller();
      commit_wave(cfg_b, rep_b, err);
      check(!err, "waveform commit in the gap accepted");
      wait_input_done();
      stop_poller();
      drain();
      load_max = 0;
      for (int s = seq0 + 1; s < seq0 + 3; s++) begin
        lat = latency(s);
        info($sformatf("overload_wave: PRI %0d latency %0d cycles", s, lat));
        if (lat > load_max) load_max = lat;
      end
      info($sformatf("overload_wave: TLAST to last output beat %0d cycles without a load, %0d with one, PRI %0d",
                     base_max, load_max, cfg.pri_cycles));
      check(base_max > 0 && load_max > 0 && load_max <= base_max + 64,
            "a waveform frame started in the gap does not delay the next PRI's records");
    endtask
  endclass

  // Mission point: latency per PRI and a long run under 5% backpressure
  class fbk_test_mission_latency extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 40_000_000);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit          err;
      longint      lat;
      longint      worst[2];
      int unsigned seq0;
      int unsigned num_pri;
      int unsigned num_latency;
      bit [31:0]   records;

      if (!$value$plusargs("PRIS=%d", num_pri)) num_pri = 16;
      if (!$value$plusargs("LATENCY_PRIS=%d", num_latency)) num_latency = 3;
      cfg = new();
      cfg.set(11, 3, 800, 80, 2000);
      cfg.pri_cycles = 159900;
      replica = chirp(cfg.l_u);

      for (int mode = 0; mode < 2; mode++) begin
        cfg.real_mode = (mode == 0);
        if (mode == 0) begin
          setup_wave(cfg, replica);
        end else begin
          write_regset(cfg);
          command(CMD_REG_COMMIT, err);
          check(!err, "register commit to complex mode accepted");
        end
        stim.randomize_mix(replica, cfg.n_rec);
        seq0 = env.in_mon.next_seq;
        send_pris(cfg, num_latency + 1, cfg.pri_cycles);
        drain();
        worst[mode] = 0;
        for (int s = seq0 + 1; s <= seq0 + num_latency; s++) begin
          lat = latency(s);
          check(lat > 0 && lat <= cfg.pri_cycles, $sformatf("PRI %0d: TLAST to last output beat %0d cycles, within one PRI of %0d",
                                                            s, lat, cfg.pri_cycles));
          if (lat > worst[mode]) worst[mode] = lat;
        end
        info($sformatf("mission_latency: %s mode, TLAST to last output beat at most %0d cycles (%0.1f us), target %0d",
                       mode ? "complex" : "real", worst[mode], real'(worst[mode]) / 533.0, cfg.pri_cycles));
      end

      // Throughput in real mode under 5% random output backpressure
      cfg.real_mode = 1;
      write_regset(cfg);
      command(CMD_REG_COMMIT, err);
      env.out_mon.bp_pct = 5;
      stim.randomize_mix(replica, cfg.n_rec);
      seq0 = env.sb.matched_records;
      send_pris(cfg, num_pri, cfg.pri_cycles);
      drain();
      records = env.sb.matched_records - seq0;
      info($sformatf("mission_latency: %0d PRIs under 5%% backpressure, %0d records", num_pri, records));
      check(records == 8 * num_pri, $sformatf("no record dropped over %0d PRIs", num_pri));
      expect_no_overrun();
    endtask
  endclass

  // Waveform commits at the mission's point, issued late in the gap between PRIs and at other points of a
  // PRI, while PRIs come exactly PRI_CYCLES apart. SHADOW_READY is the only enabled cause, so that irq_o
  // tells the model when each slot becomes READY.
  class fbk_test_wave_gap_latency extends fbk_test_swap_traffic;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // First PRI at or after seq whose TLAST plus offset still lies ahead, and the cycle of its commit
    task commit_point(int unsigned seq, int unsigned offset, output int unsigned at_seq,
                      output longint unsigned at);
      at_seq = seq;
      forever begin
        while (!env.in_mon.tlast_cycle.exists(at_seq)) wait_cycles(1);
        at = env.in_mon.tlast_cycle[at_seq] + offset;
        if (at > cycle + 16) return;
        at_seq++;
      end
    endtask

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      // Late in the gap, just after TLAST, among the channel frames and during the last of them
      int unsigned offset[4] = '{151000, 1000, 70000, 128000};
      int unsigned points;
      int unsigned num_pri;
      int unsigned seq0;
      int unsigned seq;
      int unsigned at_seq;
      int unsigned active;
      int          swap = 0;
      bit          err;
      bit [31:0]   status;
      longint unsigned at;
      longint unsigned commit_at;
      longint unsigned ready_at;
      longint unsigned seen;
      longint      lat;
      longint      worst;

      cfg = new();
      cfg.set(11, 3, 800, 80, 2000);
      cfg.real_mode = 1;
      cfg.pri_cycles = 159900;
      check(cfg.budget() <= cfg.pri_cycles, $sformatf("%s passes the budget at PRI_CYCLES %0d (needs %0d)",
                                                      cfg.sprint(), cfg.pri_cycles, cfg.budget()));
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);
      replica = chirp(cfg.l_u);
      setup_wave(cfg, replica);
      active = 0;

      // Every PRI queued at once, without gaps between beats, so that TLAST beats are exactly PRI_CYCLES
      // apart
      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;
      stim.randomize_mix(replica, cfg.n_rec);
      // The coverage run takes only the first point, the one late in the gap
      if (!$value$plusargs("WAVE_POINTS=%d", points) || points == 0 || points > 4) points = 4;
      num_pri = 3 + 2 * points;
      seq0 = env.in_mon.next_seq;
      send_pris(cfg, num_pri, cfg.pri_cycles);

      seq = seq0;
      foreach (offset[i]) begin
        if (i >= points) break;
        wait_state(1 - active, SLOT_FREE, seen);
        replica = chirp(cfg.l_u);
        write_sizes(cfg);
        write_regset(cfg);
        load_replica(replica);
        commit_point(seq, offset[i], at_seq, at);
        while (cycle < at) wait_cycles(1);
        clear_ready();
        command(CMD_WAVE_COMMIT, err);
        commit_at = cycle;
        check(!err, $sformatf("waveform commit %0d cycles after the TLAST of PRI %0d accepted", offset[i], at_seq));
        wait_ready(commit_at, ready_at, 8 * cfg.pri_cycles);
        info($sformatf("wave_gap_latency: commit %0d cycles after the TLAST of PRI %0d, READY %0d cycles later",
                       offset[i], at_seq, ready_at - commit_at));
        check(ready_at > commit_at && ready_at - commit_at <= 8 * cfg.pri_cycles,
              $sformatf("READY within eight PRIs of the commit (%0d cycles)", ready_at - commit_at));
        if (first_pri_from(ready_at) < 0) begin
          read_status(status);
          if (first_pri_from(ready_at) < 0)
            check(slot_state(status, 1 - active) == SLOT_READY,
                  $sformatf("slot %0d READY before the next PRI start, STATUS %08h", 1 - active, status));
        end
        while (first_pri_from(ready_at) < 0 && !(env.in_drv.idle_now() && cycle > env.in_drv.last_start + cfg.pri_cycles))
          wait_cycles(16);
        if (first_pri_from(ready_at) < 0) begin
          check(0, $sformatf("a PRI starts after READY within the %0d PRIs sent", num_pri));
          break;
        end
        wait_swap(ready_at, swap, status);
        check(status[0] && status[2] == 1 - active && slot_state(status, 1 - active) == SLOT_ACTIVE,
              $sformatf("slot %0d ACTIVE from PRI %0d, STATUS %08h", 1 - active, swap, status));
        active = 1 - active;
        seq = swap;
      end
      check(swap < seq0 + num_pri, $sformatf("every swap within the %0d PRIs sent (last at PRI %0d)", num_pri, swap));
      wait_input_done();
      drain();

      worst = 0;
      for (int s = seq0; s < seq0 + num_pri; s++) begin
        lat = latency(s);
        check(lat > 0 && lat <= cfg.pri_cycles, $sformatf("PRI %0d: TLAST to last output beat %0d cycles, within PRI_CYCLES %0d",
                                                          s, lat, cfg.pri_cycles));
        if (lat > worst) worst = lat;
        if (s > seq0)
          check(env.in_mon.tlast_cycle[s] - env.in_mon.tlast_cycle[s-1] == cfg.pri_cycles,
                $sformatf("PRI %0d ends exactly PRI_CYCLES after the one before", s));
      end
      info($sformatf("wave_gap_latency: TLAST to last output beat at most %0d cycles over %0d PRIs, PRI_CYCLES %0d",
                     worst, num_pri, cfg.pri_cycles));
      expect_no_overrun();
    endtask
  endclass

  // A counter stops at its maximum
  class fbk_test_counter_saturation extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 2_000_000);
    endfunction

    task body();
      bit [31:0] data;
      bit        err;

      // Refused writes to the read-only ID register, past the counter's range
      for (int i = 0; i < 65540; i++) begin
        write_reg(REG_ID, 32'h0, err);
        if (i == 65533) begin
          read(REG_CNT_REFUSED, data);
          check(data == 65534, $sformatf("CNT_REFUSED %0d one below its maximum", data));
        end
      end
      read(REG_CNT_REFUSED, data);
      check(data == 65535, $sformatf("CNT_REFUSED %0d stops at 65,535", data));
    endtask
  endclass

  // Commit checks at the exact edges of the fill conditions
  class fbk_test_fill_edge extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task try_fill(fbk_cfg cfg, bit expect_ok, string what);
      cfg.pri_cycles = cfg.budget();
      try_wave_commit(cfg, random_replica(cfg.l_u), expect_ok, CAUSE_FILL,
                      $sformatf("%s: %s", what, cfg.sprint()));
    endtask

    task body();
      fbk_cfg cfg;

      // N_rec + F = N_fft + M, then one more fill position
      cfg = new();
      cfg.set(9, 0, 53, 40, 500);
      try_fill(cfg, 1, "MF with N_rec + F equal to N_fft + M");
      cfg.set(9, 0, 54, 40, 500);
      try_fill(cfg, 0, "MF with N_rec + F one above N_fft + M");
      cfg.set(9, 0, 53, 40, 500, 1);
      try_fill(cfg, 1, "ZMF with N_rec + F equal to N_fft + M");
      cfg.set(9, 0, 54, 40, 500, 1);
      try_fill(cfg, 0, "ZMF with N_rec + F one above N_fft + M");

      // F = N_rec - M, then one more
      cfg.set(9, 0, 91, 10, 100);
      try_fill(cfg, 1, "MF with F equal to N_rec - M");
      cfg.set(9, 0, 92, 10, 100);
      try_fill(cfg, 0, "MF with F one above N_rec - M");

      // At U = 4 the fill counts upsampled samples in groups of U
      cfg.set(9, 2, 4 * 52 + 1, 40, 500);
      try_fill(cfg, 1, "UMF with N_rec + F equal to N_fft + M");
      cfg.set(9, 2, 4 * 52 + 2, 40, 500);
      try_fill(cfg, 0, "UMF with N_rec + F one above N_fft + M");
    endtask
  endclass

  // A TUSER beat placed at each offset from -3 to +3 cycles around the first cycle irq_o shows
  // SHADOW_READY, with STATUS read back to back around the PRI start and around READY. The computation
  // time of each configuration is measured first and corrected after every commit, and an attempt
  // that lands elsewhere is kept as a case of the offset it hit and then retried.
  class fbk_test_swap_window extends fbk_test_swap_traffic;
    fbk_cfg          cfg[2];
    fbk_replica      rep[2];
    longint          duration[2];
    longint          release_lag;
    bit              offset_hit[int];
    bit              start_lag_hit[int];
    bit              ready_lag_hit[int];
    longint          read_cycle[$];
    bit [31:0]       read_value[$];
    int unsigned     attempts;
    longint          read_delay;
    longint          read_period;

    function new(fbk_env env);
      super.new(env);
    endfunction

    function int unsigned pri_beats(int unsigned slot);
      return cfg[slot].num_ch() * cfg[slot].out_bins();
    endfunction

    task wait_until(longint unsigned at);
      do begin
        @(posedge env.sys.clk_i);
        #0.01;
      end while (cycle < at);
    endtask

    // STATUS back to back from one cycle to another, each read kept with the cycle it completed in
    task read_window(longint unsigned from, longint unsigned to);
      bit [31:0] status;
      read_cycle.delete();
      read_value.delete();
      wait_until(from);
      while (cycle < to) begin
        read_status(status);
        read_cycle.push_back(longint'(env.apb_drv.done_cycle) - 1);
        read_value.push_back(status);
      end
    endtask

    // Expected STATUS for a read completing in cycle c, after the text of the interface
    function bit check_read(longint c, bit [31:0] v, int unsigned old_slot, longint t, longint ready_at,
                            bit swaps, ref string why);
      int unsigned new_slot;
      bit          started;
      bit          ready;
      new_slot = 1 - old_slot;
      started = swaps && c >= t + 3;
      ready = c >= ready_at + 1;
      why = "";
      if (!v[0]) why = "no active set";
      if (started) begin
        if (v[1] || v[2] != new_slot || slot_state(v, new_slot) != SLOT_ACTIVE ||
            !(slot_state(v, old_slot) inside {SLOT_RETIRED, SLOT_FREE}))
          why = "start not shown";
      end else begin
        if (!v[1] || v[2] != old_slot || slot_state(v, old_slot) != SLOT_ACTIVE) why = "start shown early";
        else if (slot_state(v, new_slot) != (ready ? SLOT_READY : SLOT_COMPUTING))
          why = ready ? "READY not shown" : "READY shown early";
      end
      if (v[9] != !v[2]) why = "shadow slot";
      return why == "";
    endfunction

    // One commit of slot s with its TUSER beat wanted at an offset from the rise of irq_o, or with no
    // beat before READY when place is 0. One of the STATUS reads is aimed to complete the given number
    // of cycles after the beat. Returns the landing offset, or 99 when no beat was placed.
    task attempt(int unsigned s, bit place, int want, int aim, output int landed);
      bit              err;
      longint unsigned t_cmd;
      longint unsigned target;
      longint unsigned ready_at;
      longint          r;
      longint          t;
      longint          predicted;
      int unsigned     seq;
      longint          from;
      bit [31:0]       status;
      bit              swaps;
      string           why;
      fbk_pri          pri;

      attempts++;
      landed = 99;
      clear_ready();
      commit_wave(cfg[s], rep[s], err);
      t_cmd = env.apb_drv.done_cycle;
      check(!err, $sformatf("swap_window: waveform commit of slot %0d accepted", s));
      predicted = longint'(t_cmd) + duration[s];
      seq = env.in_mon.next_seq;

      if (place) begin
        stim.gap_pct = 0;
        pri = stim.make_pri(cfg[s].n_rec, 1);
        env.in_drv.hold = 1;
        send_pri(pri);
        target = predicted + want - release_lag;
        check(target > cycle + 40, $sformatf("swap_window: beat for offset %0d lies ahead (cycle %0d)", want, target));

        // The reads start about 14 cycles before the predicted rise, in step with the aimed cycle
        from = longint'(target) + release_lag + aim - read_delay;
        from -= read_period * ((from - (predicted - 16)) / read_period);
        fork
          read_window(from, predicted + 14);
          begin
            wait_until(target);
            env.in_drv.hold = 0;
          end
        join
      end

      wait_ready(t_cmd, ready_at);
      info($sformatf("swap_window: slot %0d READY %0d cycles after its commit, %0d predicted", s, ready_at - t_cmd,
                     duration[s]));
      duration[s] = longint'(ready_at) - longint'(t_cmd);
      if (place) begin
        while (!env.in_mon.tuser_cycle.exists(seq)) wait_cycles(1);
        t = env.in_mon.tuser_cycle[seq];
        r = ready_at;
        release_lag = t - longint'(target);
        if (read_cycle.size() > 1) begin
          read_delay = read_cycle[0] - from;
          read_period = read_cycle[1] - read_cycle[0];
        end
        landed = t - r;
        swaps = landed >= -1;
        info($sformatf("swap_window: offset %0d wanted, TUSER beat of PRI %0d in cycle %0d, irq_o from %0d, offset %0d",
                       want, seq, t, ready_at, landed));

        // STATUS around the start and around READY
        foreach (read_cycle[i]) begin
          check(check_read(read_cycle[i], read_value[i], 1 - s, t, r, swaps, why),
                $sformatf("swap_window: offset %0d, STATUS %08h in cycle %0d (%0d from the start, %0d from READY) %s",
                          landed, read_value[i], read_cycle[i], read_cycle[i] - t, read_cycle[i] - r, why));
          if (landed >= -3 && landed <= 3) begin
            if (swaps) start_lag_hit[int'(read_cycle[i] - t)] = 1;
            ready_lag_hit[int'(read_cycle[i] - r)] = 1;
          end
        end
      end

      // A second PRI well after READY swaps if the first did not
      wait_input_done();
      wait_cycles(64);
      stim.gap_pct = 0;
      send_pri(stim.make_pri(cfg[s].n_rec, 1));
      wait_input_done();
      wait_cycles(16);
      read_status(status);
      check(status[0] && status[2] == s && slot_state(status, s) == SLOT_ACTIVE && !status[1],
            $sformatf("swap_window: slot %0d ACTIVE after the second PRI, STATUS %08h", s, status));
      expect_irq(IRQ_SWAP_DONE, 1, "swap_window: SWAP_DONE after the swap");
      write(REG_IRQ_STATUS, 32'd1 << IRQ_SWAP_DONE);
      drain();
      wait_state(1 - s, SLOT_FREE, ready_at);

      // The output shows which set each PRI ran on
      if (place) begin
        check(env.out_mon.seq_beats.exists(seq) &&
              env.out_mon.seq_beats[seq] == pri_beats(swaps ? s : 1 - s),
              $sformatf("swap_window: PRI %0d at offset %0d runs on slot %0d (%0d beats, expected %0d)", seq, landed,
                        swaps ? s : 1 - s, env.out_mon.seq_beats.exists(seq) ? env.out_mon.seq_beats[seq] : 0,
                        pri_beats(swaps ? s : 1 - s)));
        if (landed >= -3 && landed <= 3) offset_hit[landed] = 1;
      end
      check(env.out_mon.seq_beats.exists(seq + (place ? 1 : 0)) &&
            env.out_mon.seq_beats[seq+(place ? 1 : 0)] == pri_beats(s),
            $sformatf("swap_window: PRI after READY runs on slot %0d", s));
    endtask

    task body();
      int          landed;
      int unsigned slot;
      int unsigned tries;
      string       list;

      // Two sets told apart by their channels, each always committed to the same slot
      cfg[0] = new();
      cfg[0].set(8, 0, 64, 16, 200, 0, 8'h01);
      cfg[1] = new();
      cfg[1].set(8, 0, 64, 16, 200, 0, 8'h06);
      foreach (cfg[s]) begin
        cfg[s].pri_cycles = cfg[s].budget();
        check(cfg[s].legal(), $sformatf("swap_window: %s is legal", cfg[s].sprint()));
        rep[s] = chirp(cfg[s].l_u);
      end
      stim.randomize_mix(rep[0], cfg[0].n_rec);
      env.apb_drv.max_idle = 0;
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);

      // Computation time of each set, with the engine idle and the other slot active. A slot committed
      // with nothing active computes sooner, so slot 0 is measured a second time.
      duration = '{0, 0};
      release_lag = 0;
      read_delay = 2;
      read_period = 4;
      attempt(0, 0, 0, 0, landed);
      attempt(1, 0, 0, 0, landed);
      attempt(0, 0, 0, 0, landed);
      slot = 1;

      for (int want = -3; want <= 3; want++) begin
        tries = 0;
        while (!offset_hit.exists(want) && tries < 4) begin
          attempt(slot, 1, want, want + 3, landed);
          slot = 1 - slot;
          tries++;
        end
        check(offset_hit.exists(want), $sformatf("swap_window: TUSER beat placed at offset %0d", want));
      end

      // More starts, each aimed at a cycle around the start or around READY not yet read
      tries = 0;
      while (tries < 12) begin
        int want;
        int aim;
        bit found;
        want = $urandom_range(4) - 1;
        found = 0;
        for (int k = 0; k <= 5 && !found; k++)
          if (!start_lag_hit.exists(k)) begin
            aim = k;
            found = 1;
          end
        for (int k = -2; k <= 3 && !found; k++)
          if (!ready_lag_hit.exists(k)) begin
            aim = k + want;
            found = 1;
          end
        if (!found) break;
        attempt(slot, 1, want, aim, landed);
        slot = 1 - slot;
        tries++;
      end

      list = "";
      foreach (offset_hit[k]) list = {list, $sformatf(" %0d", k)};
      info($sformatf("swap_window: offsets hit:%s, in %0d commits", list, attempts));
      list = "";
      foreach (start_lag_hit[k]) list = {list, $sformatf(" %0d", k)};
      info($sformatf("swap_window: STATUS read at cycles after a swapping start:%s", list));
      list = "";
      foreach (ready_lag_hit[k]) list = {list, $sformatf(" %0d", k)};
      info($sformatf("swap_window: STATUS read at cycles from irq_o rising:%s", list));
      for (int k = 0; k <= 5; k++)
        check(start_lag_hit.exists(k), $sformatf("swap_window: STATUS read %0d cycles after a swapping start", k));
      for (int k = -2; k <= 3; k++)
        check(ready_lag_hit.exists(k), $sformatf("swap_window: STATUS read %0d cycles from irq_o rising", k));
      expect_no_overrun();
    endtask
  endclass

  // Waveform frame after a pause at the mission's point. The input stops until a waveform commit has
  // waited 2·PRI_CYCLES, and the stream resumes in the frame's first cycles with 16 PRIs exactly
  // PRI_CYCLES apart. No record may drop, and each PRI stays within the latency bound plus the
  // frame's length.
  class fbk_test_wave_after_wait extends fbk_test_swap_traffic;
    int unsigned slot_new;

    function new(fbk_env env);
      super.new(env);
    endfunction

    // Latency side of the budget: TLAST to the last output beat
    function longint latency_bound(fbk_cfg cfg);
      longint frame, first, spread;
      frame = longint'(cfg.upsample()) * cfg.nfft();
      first = (1 + cfg.real_mode) * cfg.nfft() + 4240;
      spread = ((cfg.num_ch() - 1) / 2) * (frame + ((frame > first) ? frame : first)) +
               ((cfg.num_ch() - 1) % 2) * frame;
      return first + spread + longint'(FWD_MAX_N) + longint'(cfg.upsample()) * cfg.n_rec + 16464;
    endfunction

    // TLAST to the first channel frame at the inverse input, without the margin the budget adds
    function longint first_frame(fbk_cfg cfg);
      return cfg.real_mode ? 2 * cfg.nfft() + 4240 - 23 : cfg.nfft() + 4240 - 34;
    endfunction

    // Waveform commit into the free slot, with the engine empty. Returns the cycle the CMD write ended.
    task commit_idle(fbk_cfg cfg, output longint unsigned at);
      fbk_replica replica;
      bit         err;
      wait_shadow_free();
      shadow_slot(slot_new);
      replica = chirp(cfg.l_u);
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      drain();
      clear_ready();
      command(CMD_WAVE_COMMIT, err);
      at = env.apb_drv.done_cycle;
      check(!err, $sformatf("waveform commit of %s with the engine empty accepted", cfg.sprint()));
    endtask

    // PRI whose TUSER beat is taken at the given cycle
    task send_at(fbk_cfg cfg, longint unsigned at);
      check(env.in_drv.idle_now() && at > cycle + 2 && at > env.in_drv.last_start,
            $sformatf("PRI can still start at cycle %0d", at));
      stim.gap_pct = 0;
      send_pri(stim.make_pri(cfg.n_rec, at - env.in_drv.last_start));
    endtask

    // Where the frame started, from the delay it gave the first channel frame of a PRI that met it.
    // Without a waveform frame that channel frame enters the inverse first_frame() cycles after
    // TLAST. A frame that started at S holds it back until S + U·N_fft, so the excess latency over a
    // PRI that met no frame gives S. Returns 0 when the PRI did not meet the frame that way.
    function longint frame_start(fbk_cfg cfg, int seq, longint reference);
      longint excess;
      longint frame;
      frame = longint'(cfg.upsample()) * cfg.nfft();
      excess = latency(seq) - reference;
      if (excess <= 0 || excess >= frame) return 0;
      return longint'(env.in_mon.tlast_cycle[seq]) + first_frame(cfg) - frame + excess;
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit          err;
      int unsigned seq0;
      int unsigned seq;
      int          swap;
      bit [31:0]   status;
      longint unsigned commit_at;
      longint unsigned ready_at;
      longint unsigned wait_end;
      longint      reference;
      longint      start;
      longint      offset;
      longint      lat;
      longint      worst[2];
      longint      bound;
      int unsigned over;
      int unsigned modes;
      int unsigned num_pri;

      // The coverage run takes real mode alone, with two PRIs after the pause
      if (!$value$plusargs("WAIT_MODES=%d", modes) || modes == 0 || modes > 2) modes = 2;
      if (!$value$plusargs("WAIT_PRIS=%d", num_pri) || num_pri == 0) num_pri = 16;
      cfg = new();
      cfg.set(11, 3, 800, 80, 2000);
      cfg.pri_cycles = 159900;
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);
      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;

      worst = '{0, 0};
      for (int mode = 0; mode < modes; mode++) begin
        cfg.real_mode = (mode == 0);
        check(cfg.budget() <= cfg.pri_cycles, $sformatf("%s passes the budget at PRI_CYCLES %0d", cfg.sprint(),
                                                        cfg.pri_cycles));

        // Set up and two PRIs for the latency without a frame
        if (mode == 0) begin
          replica = chirp(cfg.l_u);
          setup_wave(cfg, replica);
        end else begin
          write_regset(cfg);
          command(CMD_REG_COMMIT, err);
          check(!err, "register commit to complex mode accepted");
        end
        stim.randomize_mix(replica, cfg.n_rec);
        seq0 = env.in_mon.next_seq;
        send_pris(cfg, 2, cfg.pri_cycles);
        drain();
        reference = latency(seq0 + 1);
        info($sformatf("wave_after_wait: %s mode, latency %0d cycles without a frame", mode ? "complex" : "real",
                       reference));

        // The frame waits 2·PRI_CYCLES of adv, which are clock cycles here because TREADY stays high,
        // but the wait starts at the end of the pre-pass, whose length the documents do not give. One
        // PRI placed U·N_fft after the wait, counted from the commit, meets the frame before its first
        // channel frame, and its delay tells the cycle the frame started.
        commit_idle(cfg, commit_at);
        wait_end = commit_at + 2 * longint'(cfg.pri_cycles);
        seq = env.in_mon.next_seq;
        send_at(cfg, wait_end + cfg.upsample() * cfg.nfft());
        wait_ready(commit_at, ready_at);
        send_pris(cfg, 1, cfg.pri_cycles);
        wait_swap(ready_at, swap, status);
        drain();
        start = frame_start(cfg, seq, reference);
        if (start > 0) offset = start - longint'(commit_at);
        else offset = 2 * longint'(cfg.pri_cycles) + cfg.upsample() * cfg.nfft();
        info($sformatf("wave_after_wait: frame started %0d cycles after the commit (%s), PRI %0d latency %0d",
                       offset, (start > 0) ? "seen from the delay of a PRI" : "not seen, taken as the wait plus one frame",
                       seq, latency(seq)));

        // The pause proper: the first PRI comes 16 cycles into the frame, the others PRI_CYCLES apart
        commit_idle(cfg, commit_at);
        seq0 = env.in_mon.next_seq;
        send_at(cfg, commit_at + offset + 16);
        send_pris(cfg, num_pri - 1, cfg.pri_cycles);
        wait_ready(commit_at, ready_at);
        wait_input_done();
        if (first_pri_from(ready_at) < 0) begin
          check(0, $sformatf("a PRI starts after READY within the %0d PRIs sent", num_pri));
        end else begin
          wait_swap(ready_at, swap, status);
          check(status[0] && status[2] == slot_new && swap > int'(seq0),
                $sformatf("slot %0d ACTIVE from PRI %0d, STATUS %08h", slot_new, swap, status));
        end
        drain();

        start = frame_start(cfg, seq0, reference);
        if (start > 0)
          info($sformatf("wave_after_wait: first PRI after the pause arrived %0d cycles after the frame started",
                         longint'(env.in_mon.tuser_cycle[seq0]) - start));
        else
          info($sformatf("wave_after_wait: first PRI after the pause met no frame before its first channel frame"));

        // Every record out, each PRI within the latency bound plus one frame
        bound = latency_bound(cfg) + cfg.upsample() * cfg.nfft();
        worst[mode] = 0;
        over = 0;
        for (int s = seq0; s < seq0 + num_pri; s++) begin
          lat = latency(s);
          check(env.out_mon.seq_beats.exists(s) && env.out_mon.seq_beats[s] == cfg.num_ch() * cfg.out_bins(),
                $sformatf("PRI %0d: every record out", s));
          check(lat > 0 && lat <= bound, $sformatf("PRI %0d: TLAST to last output beat %0d cycles, bound %0d", s, lat,
                                                   bound));
          if (s > seq0)
            check(env.in_mon.tlast_cycle[s] - env.in_mon.tlast_cycle[s-1] == cfg.pri_cycles,
                  $sformatf("PRI %0d ends exactly PRI_CYCLES after the one before", s));
          if (lat > worst[mode]) worst[mode] = lat;
          if (lat > cfg.pri_cycles) over++;
        end
        info($sformatf("wave_after_wait: %s mode, TLAST to last output beat at most %0d cycles over %0d PRIs, first PRI %0d, %0d PRIs above PRI_CYCLES %0d",
                       mode ? "complex" : "real", worst[mode], num_pri, latency(seq0), over, cfg.pri_cycles));
        expect_no_overrun();
        expect_reg(REG_CNT_INACT, 0, "CNT_INACT");
      end
      info($sformatf("wave_after_wait: worst latency %0d cycles in real mode, %0d in complex mode, PRI_CYCLES %0d",
                     worst[0], worst[1], cfg.pri_cycles));
    endtask
  endclass

  // Real and complex mode in turn, one register commit per PRI, at the mission's point and at a
  // configuration whose PRI_CYCLES is the smallest the budget accepts, with the latency side binding
  class fbk_test_mode_switch extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // Pending set with the given mode and window, for the next PRI start
    task set_mode(fbk_cfg cfg, bit real_mode, bit zmf);
      bit err;
      cfg.real_mode = real_mode;
      cfg.zmf = zmf;
      write(REG_SH_MODE, {30'd0, cfg.zmf, cfg.real_mode});
      command(CMD_REG_COMMIT, err);
      check(!err, $sformatf("register commit to %s mode, %s accepted", real_mode ? "real" : "complex",
                            zmf ? "ZMF" : "MF"));
    endtask

    // Pending set with the other mode
    task switch_mode(fbk_cfg cfg);
      set_mode(cfg, !cfg.real_mode, cfg.zmf);
    endtask

    // One PRI, back from its TUSER beat once the swap it makes is past
    task next_pri(fbk_cfg cfg, int unsigned spacing, output int unsigned seq);
      seq = env.in_mon.next_seq;
      stim.gap_pct = 0;
      send_pri(stim.make_pri(cfg.n_rec, spacing));
      while (!env.in_mon.tuser_cycle.exists(seq) || env.in_mon.next_seq == seq) wait_cycles(1);
      wait_cycles(16);
    endtask

    // A PRI whose TLAST comes less than PRI_CYCLES after the one before is due PRI_CYCLES after that
    // TLAST, and its bound runs from there
    function longint due_cycle(int seq, int unsigned pri_cycles);
      longint own;
      longint due;
      own = longint'(env.in_mon.tlast_cycle[seq]);
      if (!env.in_mon.tlast_cycle.exists(seq - 1)) return own;
      due = longint'(env.in_mon.tlast_cycle[seq-1]) + pri_cycles;
      return (due > own) ? due : own;
    endfunction

    function longint latency_from_due(int seq, int unsigned pri_cycles);
      if (!env.in_mon.tlast_cycle.exists(seq) || !env.out_mon.seq_last_cycle.exists(seq)) return -1;
      return longint'(env.out_mon.seq_last_cycle[seq]) - due_cycle(seq, pri_cycles);
    endfunction

    // Refused one cycle below the need, accepted at it
    task commit_at_need(fbk_cfg cfg, fbk_replica replica);
      bit          err;
      int unsigned slot;
      shadow_slot(slot);
      cfg.pri_cycles = cfg.budget() - 1;
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(err, $sformatf("commit at PRI_CYCLES %0d, one below the need, refused", cfg.pri_cycles));
      expect_cause(CAUSE_BUDGET);
      cfg.pri_cycles++;
      write(REG_SH_PRI_CYC, cfg.pri_cycles);
      command(CMD_WAVE_COMMIT, err);
      check(!err, $sformatf("commit at PRI_CYCLES %0d, the need, accepted", cfg.pri_cycles));
      wait_slot(slot, SLOT_READY);
    endtask

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      string       point;
      int unsigned seq;
      int unsigned seq0;
      int unsigned num_pri;
      int unsigned hazard_seq[$];
      int          early[$];
      bit          mode_of[int];
      longint      lat;
      longint      from_due;
      longint      worst[2];
      longint      reference[2];
      int unsigned land;

      if (!$value$plusargs("SWITCH_POINT=%s", point)) point = "mission";
      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;
      cfg = new();
      replica = new();
      if (point == "mission") begin
        cfg.set(11, 3, 800, 80, 2000);
        cfg.real_mode = 1;
        cfg.pri_cycles = 159900;
        replica = chirp(cfg.l_u);
        setup_wave(cfg, replica);
        // The coverage run takes three PRIs
        if (!$value$plusargs("SWITCH_PRIS=%d", num_pri) || num_pri == 0) num_pri = 10;
      end else begin
        // One channel, N_fft 1,024, U 2: the latency side binds in both modes, and the real mode's need
        // is the larger, so PRI_CYCLES at that need passes every commit of either mode
        cfg.set(10, 1, 100, 40, 1000, 0, 8'h10);
        cfg.real_mode = 1;
        check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
        check(cfg.budget_latency() > cfg.budget_throughput(),
              $sformatf("latency side binds: %0d against %0d", cfg.budget_latency(), cfg.budget_throughput()));
        replica = chirp(cfg.l_u);
        commit_at_need(cfg, replica);
        num_pri = (point == "hazard") ? 4 : 16;
      end
      info($sformatf("mode_switch: %s point, %s, PRI_CYCLES %0d", point, cfg.sprint(), cfg.pri_cycles));
      stim.randomize_mix(replica, cfg.n_rec);

      // Every PRI exactly PRI_CYCLES after the one before, the mode switched for each
      seq0 = env.in_mon.next_seq;
      for (int unsigned k = 0; k < num_pri; k++) begin
        mode_of[seq0 + k] = cfg.real_mode;
        next_pri(cfg, cfg.pri_cycles, seq);
        switch_mode(cfg);
      end

      // A complex record read just before a real record lands. This cannot happen while TLAST beats are
      // PRI_CYCLES apart, because the latency side then lets every record leave before the next TLAST,
      // and not at the mission's point at all, where the spectrum buffer that the next record needs is
      // held until one more 16,384-word frame has entered the inverse. With one channel the real
      // record is read about 10 cycles after its TLAST and lands (last bin written) 4,143 + N_fft cycles
      // after its read. The next PRI's record is read as long after its own TLAST, into the other
      // buffer, so a complex PRI whose TLAST comes 4,143 + N_fft - early cycles after the real one is
      // read that many cycles before the real record lands. Negative values read it after.
      if (point == "hazard") begin
        early = '{-16, -1, 1, 2, 3, 4, 6, 8, 12, 16, 32, 64, 256, 1024, 4096};
        land = 4143 + cfg.nfft();
        foreach (early[i]) begin
          check(cfg.real_mode, "hazard pair starts with a real PRI");
          mode_of[env.in_mon.next_seq] = 1;
          next_pri(cfg, cfg.pri_cycles, seq);
          hazard_seq.push_back(seq);
          switch_mode(cfg);
          mode_of[env.in_mon.next_seq] = 0;
          next_pri(cfg, land - early[i], seq);
          switch_mode(cfg);
        end
      end
      wait_input_done();
      drain();

      // Latency of every PRI, with its mode, from its TLAST or from the time it was due
      worst = '{0, 0};
      reference = '{0, 0};
      foreach (mode_of[s]) begin
        lat = latency(s);
        from_due = latency_from_due(s, cfg.pri_cycles);
        check(env.out_mon.seq_beats.exists(s) && env.out_mon.seq_beats[s] == cfg.num_ch() * cfg.out_bins(),
              $sformatf("PRI %0d: every record out", s));
        check(lat > 0 && from_due <= longint'(cfg.pri_cycles),
              $sformatf("PRI %0d (%s): last output beat %0d cycles after TLAST, %0d after the time it was due, PRI_CYCLES %0d",
                        s, mode_of[s] ? "real" : "complex", lat, from_due, cfg.pri_cycles));
        if (from_due > worst[mode_of[s]]) worst[mode_of[s]] = from_due;
        if (s > seq0 && s < seq0 + num_pri) begin
          check(env.in_mon.tlast_cycle[s] - env.in_mon.tlast_cycle[s-1] == cfg.pri_cycles,
                $sformatf("PRI %0d ends exactly PRI_CYCLES after the one before", s));
          if (lat > reference[mode_of[s]]) reference[mode_of[s]] = lat;
        end
      end
      foreach (hazard_seq[i])
        info($sformatf("mode_switch: complex record read %0d cycles before the real one lands, real PRI %0d (TLAST at cycle %0d) latency %0d (%0d above real PRIs PRI_CYCLES apart), complex PRI %0d (TLAST %0d cycles later) latency %0d from its TLAST, %0d from the time it was due",
                       early[i], hazard_seq[i], env.in_mon.tlast_cycle[hazard_seq[i]], latency(hazard_seq[i]),
                       latency(hazard_seq[i]) - reference[1], hazard_seq[i] + 1,
                       env.in_mon.tlast_cycle[hazard_seq[i]+1] - env.in_mon.tlast_cycle[hazard_seq[i]],
                       latency(hazard_seq[i] + 1), latency_from_due(hazard_seq[i] + 1, cfg.pri_cycles)));
      info($sformatf("mode_switch: %s point, worst latency from the time each PRI was due %0d cycles in real mode, %0d in complex mode, PRI_CYCLES %0d",
                     point, worst[1], worst[0], cfg.pri_cycles));
      expect_no_overrun();
    endtask
  endclass

  // Output backpressure held across PRI boundaries: long runs of TREADY low placed across input PRI
  // starts and ends, output record ends and the waveform frame, between runs of short random
  // backpressure, in real and complex mode at a small and a mid size. Every beat is compared, and every
  // PRI sent either comes out whole or is counted in CNT_OVERRUN.
  class fbk_test_stall_headroom extends fbk_test_swap_traffic;
    bit          stalling;
    bit          computing;
    int unsigned stalls[6];
    longint unsigned stalled_cycles;
    int unsigned pri_beats;
    bit          committing;
    longint unsigned commit_at;
    int unsigned flowing;

    function new(fbk_env env);
      super.new(env);
    endfunction

    // Hundreds to tens of thousands of cycles
    function int unsigned long_stall();
      case ($urandom_range(3))
        0, 1: return $urandom_range(999, 100);
        2: return $urandom_range(9999, 1000);
        default: return $urandom_range(40000, 10000);
      endcase
    endfunction

    // TREADY low for the given cycles, cut short when the test stops stalling. A long hold that starts
    // with a beat on the output is counted, since it fills the output FIFO while words still arrive.
    task hold(int unsigned cycles);
      if (cycles >= 100 && env.out_vif.tvalid) flowing++;
      env.out_mon.hold_low = 1;
      for (int unsigned i = 0; i < cycles && stalling; i++) wait_cycles(1);
      env.out_mon.hold_low = 0;
      stalled_cycles += cycles;
    endtask

    // Wait for the given cycle, or give up when the test stops stalling
    task wait_until(longint unsigned at);
      while (cycle < at && stalling) wait_cycles(1);
    endtask

    task stall_loop();
      int unsigned len;
      int unsigned kind;
      longint unsigned due;
      longint unsigned start;
      while (stalling) begin
        kind = (computing && $urandom_range(1)) ? 5 : $urandom_range(4);
        stalls[kind]++;
        case (kind)
          // Short random backpressure
          0: begin
            env.out_mon.bp_pct = $urandom_range(60, 5);
            wait_cycles($urandom_range(4000, 200));
            env.out_mon.bp_pct = 0;
          end

          // Across the next input PRI start
          1: begin
            start = cycle;
            while (!env.in_drv.tuser_pending && stalling && cycle - start < 200000) wait_cycles(1);
            if (env.in_drv.tuser_pending) begin
              len = long_stall();
              due = env.in_drv.tuser_due;
              if (due > len) wait_until(due - $urandom_range(len - 1));
              hold(len);
            end
          end

          // Across the end of the PRI that is coming in
          2: begin
            start = cycle;
            while (!env.in_drv.busy && stalling && cycle - start < 200000) wait_cycles(1);
            if (env.in_drv.busy) begin
              len = long_stall();
              due = env.in_drv.last_start + pri_beats - 1;
              if (due > len) wait_until(due - $urandom_range(len - 1));
              hold(len);
            end
          end

          // Across the end of an output record, from the cycle after its TLAST beat
          3: begin
            start = cycle;
            forever begin
              @(negedge env.out_vif.clk_i);
              if (env.out_vif.tvalid && env.out_vif.tready && env.out_vif.tlast) break;
              if (!stalling || cycle - start > 200000) break;
            end
            hold(long_stall());
          end

          // TREADY high for single cycles between short holds, which keeps the output FIFO near full
          4: begin
            hold($urandom_range(2000, 50));
            start = cycle;
            len = $urandom_range(3000, 200);
            while (cycle - start < len && stalling) begin
              wait_cycles(1);
              hold($urandom_range(8, 1));
            end
          end

          // While a waveform computation runs, so that the stall meets its frame
          default: hold(long_stall());
        endcase

        // Short random backpressure until the next stall, so that the engine can drain
        if (kind != 0) begin
          env.out_mon.bp_pct = $urandom_range(30);
          start = cycle;
          len = $urandom_range(20000, 500);
          while (cycle - start < len && stalling) wait_cycles(1);
          env.out_mon.bp_pct = 0;
        end
      end
    endtask

    // The next configuration into the shadow slot once it is FREE, while PRIs go on
    task commit_next(fbk_cfg cfg, fbk_replica replica, string name);
      bit err;
      committing = 1;
      wait_shadow_free();
      clear_ready();
      commit_wave(cfg, replica, err);
      commit_at = cycle;
      check(!err, $sformatf("waveform commit of %s under traffic accepted", name));
      computing = !err;
      committing = 0;
    endtask

    task body();
      fbk_cfg      cfg[4];
      fbk_replica  replica[4];
      string       name[4] = '{"small real", "small complex", "mid real", "mid complex ZMF"};
      int unsigned count[4] = '{18, 18, 4, 4};
      int unsigned first_seq[5];
      int unsigned phase_out;
      int unsigned spacing;
      int unsigned seq;
      int unsigned sent;
      int unsigned out_pris;
      bit [31:0]   data;

      cfg[0] = new();
      cfg[0].set(8, 1, 40, 8, 240);
      cfg[0].real_mode = 1;
      cfg[1] = new();
      cfg[1].set(8, 1, 40, 8, 240);
      cfg[2] = new();
      cfg[2].set(10, 2, 300, 20, 950);
      cfg[2].real_mode = 1;
      cfg[3] = new();
      cfg[3].set(10, 2, 300, 20, 950, 1);
      foreach (cfg[p]) begin
        cfg[p].pri_cycles = cfg[p].budget();
        replica[p] = (p % 2) ? random_replica(cfg[p].l_u) : chirp(cfg[p].l_u);
        check(cfg[p].legal(), $sformatf("%s: %s is legal", name[p], cfg[p].sprint()));
      end

      write(REG_IRQ_ENABLE, 32'd1 << IRQ_SHADOW_READY);
      clear_ready();
      setup_wave(cfg[0], replica[0]);
      env.sb.allow_drops = 1;
      stalling = 1;
      fork
        stall_loop();
      join_none

      // Each configuration's PRIs at the pace of the inverse and forward sides, faster than PRI_CYCLES,
      // so that frames are in flight at every PRI start. The next configuration is committed three
      // PRIs before the end, so its frame runs among channel frames under the stalls, and its PRIs
      // start once the slot is READY.
      sent = 0;
      foreach (cfg[p]) begin
        spacing = cfg[p].budget_throughput();
        stim.randomize_mix(replica[p], cfg[p].n_rec);
        pri_beats = cfg[p].n_rec;
        first_seq[p] = env.in_mon.next_seq;
        info($sformatf("stall_headroom: %s, %s, PRIs every %0d cycles, PRI_CYCLES %0d", name[p], cfg[p].sprint(),
                       spacing, cfg[p].pri_cycles));
        for (int unsigned k = 0; k < count[p] || committing || computing; k++) begin
          seq = env.in_mon.next_seq;
          send_pri(stim.make_pri(cfg[p].n_rec, spacing));
          sent++;
          while (env.in_mon.next_seq == seq) wait_cycles(1);
          if (computing) begin
            foreach (env.irq_rises[i]) if (env.irq_rises[i] > commit_at) computing = 0;
            if (!computing) info($sformatf("stall_headroom: %s READY", name[p+1]));
          end
          if (p < 3 && k == count[p] - 3) begin
            committing = 1;
            fork
              begin
                automatic int unsigned next = p + 1;
                commit_next(cfg[next], replica[next], name[next]);
              end
            join_none
          end
        end
      end
      first_seq[4] = env.in_mon.next_seq;
      wait_input_done();
      stalling = 0;
      wait_cycles(8);
      env.out_mon.hold_low = 0;
      env.out_mon.bp_pct = 0;
      drain(.quiet(30000));
      env.sb.flush_drops();

      // Every PRI out or counted as dropped
      out_pris = 0;
      foreach (cfg[p]) begin
        phase_out = 0;
        for (int unsigned s = first_seq[p]; s < first_seq[p+1]; s++) if (env.out_mon.seq_beats.exists(s)) phase_out++;
        info($sformatf("stall_headroom: %s, %0d PRIs sent, %0d out", name[p], first_seq[p+1] - first_seq[p],
                       phase_out));
        out_pris += phase_out;
      end
      read(REG_CNT_OVERRUN, data);
      info($sformatf("stall_headroom: %0d PRIs sent, %0d out, %0d dropped (CNT_OVERRUN %0d), %0d records, %0d beats, TREADY held low for %0d cycles",
                     sent, out_pris, env.sb.dropped_pris, data, env.sb.matched_records, env.sb.matched_beats,
                     stalled_cycles));
      info($sformatf("stall_headroom: stalls by kind: random %0d, PRI start %0d, PRI end %0d, record end %0d, near full %0d, frame %0d; %0d long holds started with a beat on the output",
                     stalls[0], stalls[1], stalls[2], stalls[3], stalls[4], stalls[5], flowing));
      check(out_pris + env.sb.dropped_pris == sent, "every PRI sent comes out or is dropped");
      check(data == env.sb.dropped_pris, $sformatf("CNT_OVERRUN %0d counts the %0d PRIs dropped", data,
                                                   env.sb.dropped_pris));
      check(out_pris >= sent / 2, "at least half of the PRIs come out");
      check(flowing >= 10, $sformatf("%0d long holds start with a beat on the output, at least 10", flowing));
      expect_reg(REG_CNT_INACT, 0, "CNT_INACT");
    endtask
  endclass


  // Mode and window drawn for every PRI by a register commit, at a mid size at or just inside the
  // compute budget, with TLAST beats PRI_CYCLES apart or up to a few thousand cycles more. The first
  // run of PRIs has 5% output backpressure and the others none. The specification bounds the latency
  // only without backpressure, so the first run reports it and the others check it. The third run also
  // sends PRIs whose TLAST comes early, so that the records of two PRIs meet in the forward transform.
  class fbk_test_mode_mix extends fbk_test_mode_switch;
    fbk_cfg      cfg;
    int unsigned max_extra;
    int unsigned switches;

    function new(fbk_env env);
      super.new(env);
    endfunction

    // PRIs of random mode and window, then the output drained and every PRI checked. An early PRI
    // comes less than PRI_CYCLES after the one before, and the PRI after it comes at least PRI_CYCLES
    // after the time it was due, so that its own bound does not depend on how a run of early PRIs counts.
    task run_mix(int unsigned num_pri, int unsigned bp_pct, bit early, bit last);
      int unsigned spacing;
      int unsigned prev_spacing;
      bit          prev_early;
      bit          early_next;
      bit          early_of[int];
      int unsigned num_early;
      int unsigned eligible;
      int unsigned after_real;
      int unsigned num_pairs;
      longint      worst_pair;
      int unsigned seq;
      int unsigned seq0;
      int unsigned record_beats;
      int unsigned over;
      bit          mode_of[int];
      bit          zmf_of[int];
      longint      gap;
      longint      lat;
      longint      from_due;
      longint      worst[2];
      longint      least;

      env.out_mon.bp_pct = bp_pct;
      seq0 = env.in_mon.next_seq;
      prev_early = 0;
      early_next = 0;
      num_early = 0;
      eligible = 0;
      after_real = 0;
      for (int unsigned k = 0; k < num_pri; k++) begin
        if (early_next) spacing = $urandom_range(cfg.pri_cycles - 1, cfg.n_rec + 64);
        else if (prev_early) spacing = 2 * cfg.pri_cycles - prev_spacing;
        else spacing = cfg.pri_cycles;
        if (!early_next && $urandom_range(3) != 0) spacing += $urandom_range(max_extra);
        prev_early = early_next;
        prev_spacing = spacing;
        early_of[env.in_mon.next_seq] = early_next;
        mode_of[env.in_mon.next_seq] = cfg.real_mode;
        zmf_of[env.in_mon.next_seq] = cfg.zmf;
        if (early_next) num_early++;
        next_pri(cfg, spacing, seq);

        // Set of the next PRI. Early PRIs are placed by count, because drawn ones came out correlated
        // with the drawn mode and rarely followed a real PRI.
        if (k + 1 < num_pri || !last) begin
          early_next = early && !prev_early && k + 1 < num_pri && (eligible++ % 2 == 0);
          if (early_next && cfg.real_mode && (after_real++ % 2 == 0)) set_mode(cfg, 0, $urandom_range(1));
          else set_mode(cfg, $urandom_range(1), $urandom_range(1));
          if (mode_of[seq] && !cfg.real_mode) switches++;
        end
      end
      wait_input_done();
      drain();

      worst = '{0, 0};
      least = -1;
      over = 0;
      num_pairs = 0;
      worst_pair = 0;
      foreach (mode_of[s]) begin
        lat = latency(s);
        from_due = latency_from_due(s, cfg.pri_cycles);
        record_beats = zmf_of[s] ? cfg.upsample() * cfg.n_rec : cfg.upsample() * (cfg.n_rec - cfg.m);
        check(env.out_mon.seq_beats.exists(s) && env.out_mon.seq_beats[s] == cfg.num_ch() * record_beats,
              $sformatf("PRI %0d: every record out", s));
        check(lat > 0, $sformatf("PRI %0d: output seen", s));
        if (bp_pct == 0)
          check(from_due <= longint'(cfg.pri_cycles),
                $sformatf("PRI %0d (%s, %s): last output beat %0d cycles after TLAST, %0d after the time it was due, PRI_CYCLES %0d",
                          s, mode_of[s] ? "real" : "complex", zmf_of[s] ? "ZMF" : "MF", lat, from_due,
                          cfg.pri_cycles));
        else if (from_due > longint'(cfg.pri_cycles))
          info($sformatf("mode_mix: PRI %0d (%s, %s) under %0d%% backpressure ends %0d cycles after TLAST, %0d above PRI_CYCLES",
                         s, mode_of[s] ? "real" : "complex", zmf_of[s] ? "ZMF" : "MF", bp_pct, lat,
                         from_due - cfg.pri_cycles));
        if (from_due > longint'(cfg.pri_cycles)) over++;
        if (from_due > worst[mode_of[s]]) worst[mode_of[s]] = from_due;
        if (s > seq0) begin
          gap = longint'(env.in_mon.tlast_cycle[s]) - longint'(env.in_mon.tlast_cycle[s-1]);
          check(early_of[s] || gap >= cfg.pri_cycles, $sformatf("PRI %0d ends %0d cycles after the one before", s, gap));
          if (least < 0 || gap < least) least = gap;
          if (early_of[s] && mode_of[s-1] && !mode_of[s]) begin
            num_pairs++;
            if (latency(s - 1) > worst_pair) worst_pair = latency(s - 1);
          end
        end
      end
      if (num_early > 0)
        info($sformatf("mode_mix: %0d early complex PRIs after a real one, worst latency of that real PRI %0d cycles",
                       num_pairs, worst_pair));
      info($sformatf("mode_mix: %0d PRIs under %0d%% backpressure, %0d of them early, TLAST beats at least %0d cycles apart, worst latency %0d cycles in real mode, %0d in complex mode, %0d PRIs above PRI_CYCLES %0d",
                     num_pri, bp_pct, num_early, least, worst[1], worst[0], over, cfg.pri_cycles));
    endtask

    task body();
      fbk_replica  replica;
      bit [7:0]    mask;
      int unsigned order[NUM_CH];
      int unsigned chans;
      int unsigned num_pri;
      int unsigned need;
      int unsigned upsample;
      int unsigned u_low;
      int unsigned u_high;

      if (!$value$plusargs("MIX_PRIS=%d", num_pri) || num_pri == 0) num_pri = 40;

      // With two channels or more a record is read at least U*N_fft cycles after the one before it,
      // so the split pass can only pause for a complex record at U below 4
      u_low = 2;
      u_high = 3;
      if ($value$plusargs("MIX_U=%d", upsample)) begin
        u_low = $clog2(upsample);
        u_high = u_low;
      end
      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;

      // Four to eight channels at random places
      chans = $urandom_range(8, 4);
      foreach (order[c]) order[c] = c;
      order.shuffle();
      mask = '0;
      for (int unsigned i = 0; i < chans; i++) mask[order[i]] = 1'b1;

      // Sizes legal in both windows, since the MF fill rule is the stricter one. The need of real mode
      // is the larger, so every commit of either mode passes the budget.
      cfg = new();
      if (!cfg.randomize() with {
            nfft_log2 inside {[9:10]};
            u_log2 inside {[u_low:u_high]};
            zmf == 0;
            ch_mask == mask;
            n_rec >= (32'd1 << nfft_log2) / 4;
            m > 0;
            l_u <= 400;
          })
        $fatal(1, "no legal mid-size configuration for mask %02h", mask);
      cfg.real_mode = 1;
      cfg.zmf = 1;
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      need = cfg.budget();
      cfg.pri_cycles = need + (($urandom_range(1) == 0) ? 0 : $urandom_range(need / 200));
      max_extra = $urandom_range(4096, 1024);
      replica = chirp(cfg.l_u);
      setup_wave(cfg, replica);
      info($sformatf("mode_mix: %s, PRI_CYCLES %0d against a need of %0d (inverse %0d, forward %0d, latency %0d), up to %0d cycles more between TLAST beats",
                     cfg.sprint(), cfg.pri_cycles, need, cfg.budget_inverse(), cfg.budget_forward(),
                     cfg.budget_latency(), max_extra));
      stim.randomize_mix(replica, cfg.n_rec);

      switches = 0;
      run_mix(num_pri, 5, 0, 0);
      run_mix(num_pri, 0, 0, 0);
      run_mix(num_pri, 0, 1, 1);
      info($sformatf("mode_mix: %0d switches from real to complex mode", switches));
      expect_no_overrun();
      expect_reg(REG_CNT_INACT, 0, "CNT_INACT");
    endtask
  endclass


  function automatic fbk_test create_feature_test(string name, fbk_env env);
    fbk_test_umf_sizes        umf_sizes;
    fbk_test_real_mode        real_mode;
    fbk_test_swap_traffic     swap_traffic;
    fbk_test_abort_frame      abort_frame;
    fbk_test_commit_mid_burst commit_mid_burst;
    fbk_test_budget           budget;
    fbk_test_budget_latency   budget_latency;
    fbk_test_gain_table       gain_table;
    fbk_test_noise_est        noise_est;
    fbk_test_irq_causes       irq_causes;
    fbk_test_reset_ports      reset_ports;
    fbk_test_overload_wave    overload_wave;
    fbk_test_mission_latency  mission_latency;
    fbk_test_fill_edge        fill_edge;
    fbk_test_counter_saturation counter_saturation;
    fbk_test_wave_gap_latency wave_gap_latency;
    fbk_test_wave_after_wait  wave_after_wait;
    fbk_test_mode_switch      mode_switch;
    fbk_test_stall_headroom   stall_headroom;
    fbk_test_swap_window      swap_window;
    fbk_test_mode_mix         mode_mix;
    case (name)
      "umf_sizes": begin umf_sizes = new(env); return umf_sizes; end
      "real_mode": begin real_mode = new(env); return real_mode; end
      "swap_traffic": begin swap_traffic = new(env); return swap_traffic; end
      "abort_frame": begin abort_frame = new(env); return abort_frame; end
      "commit_mid_burst": begin commit_mid_burst = new(env); return commit_mid_burst; end
      "budget": begin budget = new(env); return budget; end
      "budget_latency": begin budget_latency = new(env); return budget_latency; end
      "gain_table": begin gain_table = new(env); return gain_table; end
      "noise_est": begin noise_est = new(env); return noise_est; end
      "irq_causes": begin irq_causes = new(env); return irq_causes; end
      "reset_ports": begin reset_ports = new(env); return reset_ports; end
      "overload_wave": begin overload_wave = new(env); return overload_wave; end
      "mission_latency": begin mission_latency = new(env); return mission_latency; end
      "fill_edge": begin fill_edge = new(env); return fill_edge; end
      "wave_gap_latency": begin wave_gap_latency = new(env); return wave_gap_latency; end
      "counter_saturation": begin counter_saturation = new(env); return counter_saturation; end
      "wave_after_wait": begin wave_after_wait = new(env); return wave_after_wait; end
      "mode_switch": begin mode_switch = new(env); return mode_switch; end
      "stall_headroom": begin stall_headroom = new(env); return stall_headroom; end
      "swap_window": begin swap_window = new(env); return swap_window; end
      "mode_mix": begin mode_mix = new(env); return mode_mix; end
      default: return null;
    endcase
  endfunction

endpackage
