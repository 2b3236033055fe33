// Top-level tests aimed at cover points that the feature tests leave unhit
package fbk_tb_cover_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_model_pkg::*;
  import fbk_tb_pkg::*;
  import fbk_tb_feature_pkg::*;

  // ABORT swept in single cycles across the end of a waveform computation, so that one lands in
  // the post-pass and one in the very cycle the computation reports done
  class fbk_test_abort_race extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 3_000_000);
    endfunction

    task body();
      fbk_cfg          cfg;
      fbk_replica      replica;
      bit              err;
      bit [31:0]       status;
      longint unsigned start;
      longint unsigned compute_time;
      int unsigned     freed_ready;
      int unsigned     freed_computing;

      // Accesses start on the next cycle, so that the sweep steps one cycle at a time
      env.apb_drv.max_idle = 0;
      cfg = new();
      cfg.set(8, 0, $urandom_range(64, 16), 10, 200);
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget();
      replica = random_replica(cfg.l_u);

      // Length of an undisturbed computation, to a few cycles
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "first waveform commit accepted");
      start = cycle;
      do read_status(status); while (slot_state(status, 0) != SLOT_READY && cycle - start < 200000);
      compute_time = cycle - start;
      info($sformatf("abort_race: computation of %s takes about %0d cycles", cfg.sprint(), compute_time));
      command(CMD_ABORT, err);
      check(!err, "ABORT of the READY slot accepted");

      freed_ready = 0;
      freed_computing = 0;
      for (int offset = -40; offset <= 8; offset++) begin
        load_replica(replica);
        command(CMD_WAVE_COMMIT, err);
        check(!err, $sformatf("waveform commit for an ABORT %0d cycles from the end accepted", offset));
        if (err) continue;
        wait_cycles(int'(compute_time) + offset);
        read_status(status);
        if (slot_state(status, 0) == SLOT_READY) freed_ready++;
        else freed_computing++;
        command(CMD_ABORT, err);
        check(!err, "ABORT accepted");
        wait_slot(0, SLOT_FREE);
      end
      info($sformatf("abort_race: %0d ABORTs met a READY slot, %0d a computing one", freed_ready, freed_computing));
      check(freed_ready > 0 && freed_computing > 0, "the sweep reaches both sides of the end of the computation");

      // The slot still works after the sweep
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit after the sweep accepted");
      wait_slot(0, SLOT_READY);
      stim.randomize_mix(replica, cfg.n_rec);
      send_pris(cfg, 2, cfg.pri_cycles);
      drain();
      expect_no_overrun();
    endtask
  endclass

  // NOISE_LO of one channel read back to back while its records publish estimates, so that a
  // capture meets a publish in the same cycle
  class fbk_test_noise_race extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 3_000_000);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit [31:0]   word;
      int unsigned chan;
      bit          reading;

      cfg = new();
      chan = $urandom_range(NUM_CH - 1);
      cfg.set(8, 0, $urandom_range(48, 8), 4, 200, 0, 8'(1 << chan));
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget() + $urandom_range(40);
      cfg.gate_start = $urandom_range(20);
      cfg.gate_len = $urandom_range(200, 1);
      replica = random_replica(cfg.l_u);
      setup_wave(cfg, replica);
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = GEN_NOISE;
        stim.gen[c].rms = real'($urandom_range(4000, 4));
      end
      info($sformatf("noise_race: channel %0d, %s", chan, cfg.sprint()));

      // NOISE_READY alone on irq_o gives the model each publish cycle. We clear it as soon as irq_o
      // shows it, so that the next publish shows too.
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_NOISE_READY);
      reading = 1;
      fork
        while (reading) begin
          env.apb_drv.max_idle = $urandom_range(2);
          if (env.irq_last) write(REG_IRQ_STATUS, 32'd1 << IRQ_NOISE_READY);
          else read(REG_NOISE_BASE + 16 * chan, word);
        end
      join_none
      send_pris(cfg, 24, cfg.pri_cycles);
      drain();
      reading = 0;
      wait_cycles(20);
      env.apb_drv.max_idle = 2;
      for (int w = 0; w < 4; w++) read(REG_NOISE_BASE + 16 * chan + 4 * w, word);
      check(env.model.noise_tracked && env.model.noise_applied == env.model.records_pushed(),
            $sformatf("irq_o showed every publish (%0d of %0d records)", env.model.noise_applied,
                      env.model.records_pushed()));
      check(env.model.noise_meets > 0, $sformatf("%0d NOISE_LO reads met a publish of their channel",
                                                 env.model.noise_meets));
      expect_no_overrun();
    endtask
  endclass

  // Register port and table port at their edges: an access whose setup phase falls in the last
  // cycle of the synchronized reset, a W1C clear in the cycle of a FRAMING event, and a table beat
  // with a partial strobe
  class fbk_test_port_edges extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 2_000_000);
    endfunction

    // Setup phase driven on the pins one cycle before the block leaves reset
    task access_at_release();
      int unsigned waited;
      while (env.apb_drv.requests.size() != 0) wait_cycles(1);
      env.reset(.settle(RESET_LATENCY - 1));
      #0.1;
      env.apb_vif.psel = 1'b1;
      env.apb_vif.penable = 1'b0;
      env.apb_vif.pwrite = 1'b0;
      env.apb_vif.paddr = REG_ID;
      env.apb_vif.pwdata = '0;
      env.apb_vif.pstrb = '0;
      @(posedge env.sys.clk_i);
      #0.1;
      env.apb_vif.penable = 1'b1;
      waited = 0;
      do begin
        @(negedge env.sys.clk_i);
        waited++;
      end while (env.apb_vif.pready !== 1'b1 && waited < 20);
      check(env.apb_vif.pready === 1'b1 && env.apb_vif.prdata == ID_VALUE,
            $sformatf("read of ID set up in the last reset cycle completes with %08h", env.apb_vif.prdata));
      @(posedge env.sys.clk_i);
      #0.1;
      env.apb_drv.idle();
    endtask

    // Stray beats set FRAMING on every cycle while clears of the bit are written
    task clear_during_events();
      fbk_pri    pri;
      bit [31:0] count_before;
      bit [31:0] count_after;
      bit [31:0] data;
      int unsigned beats;
      read(REG_CNT_FRAMING, count_before);
      beats = 64;
      stim.gap_pct = 0;
      pri = stim.make_pri(beats, 0, 0, 0);
      send_pri(pri);
      while (env.in_drv.idle_now()) wait_cycles(1);
      repeat (6) begin
        wait_cycles($urandom_range(4));
        write(REG_IRQ_STATUS, 32'd1 << IRQ_FRAMING);
      end
      wait_input_done();
      wait_cycles(8);

      // The model applies a clear after an event of the same cycle, while the engine lets the event
      // win, so the bit is cleared once more with no event before anyone reads it.
      write(REG_IRQ_STATUS, 32'd1 << IRQ_FRAMING);
      read(REG_IRQ_STATUS, data);
      check(!data[IRQ_FRAMING], $sformatf("FRAMING cleared after the stray beats, IRQ_STATUS %03h", data));
      read(REG_CNT_FRAMING, count_after);
      check(count_after == count_before + beats, $sformatf("CNT_FRAMING %0d after %0d stray beats from %0d", count_after, beats,
                                               count_before));
    endtask

    // One beat of a replica burst with a partial strobe
    task partial_strobe();
      fbk_axi_burst b;
      bit [63:0]    data[$];
      repeat (4) data.push_back({$urandom, $urandom});
      b = new();
      b.id = $urandom_range(15);
      b.addr = 32'h0;
      b.add_beats(data, 0);
      b.strb[$urandom_range(3)] = 8'($urandom_range(254));
      env.axi_drv.write(b);
      check(b.bresp == RESP_SLVERR, $sformatf("burst with a partial strobe gets SLVERR, BRESP %0d", b.bresp));
    endtask

    task body();
      bit [31:0] data;
      info("port_edges: access set up in the last reset cycle");
      access_at_release();
      read(REG_STATUS, data);
      info("port_edges: W1C clear during FRAMING events");
      clear_during_events();
      info("port_edges: partial strobe");
      partial_strobe();
      read(REG_IRQ_STATUS, data);
    endtask
  endclass

  // A PRI that starts in the cycle a record of the same slot leaves egress. One channel, no gaps
  // and no backpressure keep the timing fixed, so the first PRI gives the record's latency and the
  // next ones start in single-cycle steps around the end of their predecessor's record.
  class fbk_test_count_both extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 3_000_000);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned seq;
      longint      lat;

      cfg = new();
      // M = 0 and N_rec = N_fft, so that the last emitted bin is the last bin of the frame
      cfg.set(8, 0, $urandom_range(32, 4), 0, 256, 0, 8'(1 << $urandom_range(NUM_CH - 1)));
      check(cfg.legal(), $sformatf("%s is legal", cfg.sprint()));
      cfg.pri_cycles = cfg.budget();
      replica = random_replica(cfg.l_u);
      setup_wave(cfg, replica);
      stim.randomize_mix(replica, cfg.n_rec);
      default_gap_pct = 0;
      env.out_mon.bp_pct = 0;

      seq = env.in_mon.next_seq;
      send_pris(cfg, 1, cfg.pri_cycles);
      drain();
      lat = latency(seq);
      check(lat > 0, $sformatf("latency of the first PRI measured (%0d cycles)", lat));
      info($sformatf("count_both: %s, TLAST to last output beat %0d cycles", cfg.sprint(), lat));
      if (lat <= 0) return;

      stim.gap_pct = 0;
      send_pri(stim.make_pri(cfg.n_rec, cfg.pri_cycles));
      for (int offset = -12; offset <= 8; offset++)
        send_pri(stim.make_pri(cfg.n_rec, cfg.n_rec - 1 + int'(lat) + offset));
      drain();
      expect_no_overrun();
    endtask
  endclass

  // ZMF blind-range gains under heavy output backpressure, so that gain reads follow stalls
  class fbk_test_zmf_stall extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 3_000_000);
    endfunction

    task body();
      fbk_cfg     cfg;
      fbk_replica replica;
      cfg = new();
      random_sizes(cfg, 8, $urandom_range(1), 1, 0, 8'h0F, 200);
      random_gains(cfg.gain_entries(), gain_values);
      replica = random_replica(cfg.l_u);
      info($sformatf("zmf_stall: %s", cfg.sprint()));
      run_config(cfg, replica, 2, 60);
      expect_no_overrun();
    endtask
  endclass

  function automatic fbk_test create_cover_test(string name, fbk_env env);
    fbk_test_abort_race abort_race;
    fbk_test_noise_race noise_race;
    fbk_test_port_edges port_edges;
    fbk_test_count_both count_both;
    fbk_test_zmf_stall  zmf_stall;
    case (name)
      "abort_race": begin abort_race = new(env); return abort_race; end
      "noise_race": begin noise_race = new(env); return noise_race; end
      "port_edges": begin port_edges = new(env); return port_edges; end
      "count_both": begin count_both = new(env); return count_both; end
      "zmf_stall": begin zmf_stall = new(env); return zmf_stall; end
      default: return null;
    endcase
  endfunction

endpackage
