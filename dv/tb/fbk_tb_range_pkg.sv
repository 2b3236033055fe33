// Directed tests of the waveform unit and the table port at the ends of their ranges
package fbk_tb_range_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_model_pkg::*;
  import fbk_tb_pkg::*;
  import fbk_tb_feature_pkg::*;

  // The largest replica at the largest frame, every sample at -32768 in I and Q, so that E_u reaches
  // 2^45 and the energy carry runs on almost every sample. Then N_fft 256 with U 8 and M at its
  // largest for that size. Outputs and slot registers are scored by the model.
  class fbk_test_range_ends extends fbk_feature_test;
    function new(fbk_env env);
      super.new(env, 40_000_000);
    endfunction

    task read_slot_regs(int unsigned slot, output longint energy, output bit [31:0] g);
      bit [31:0] lo;
      bit [31:0] hi;
      bit [11:0] base;
      base = (slot == 0) ? REG_SLOT0_EU_LO : REG_SLOT1_EU_LO;
      read(base, lo);
      read(base + 12'h4, hi);
      read(base + 12'h8, g);
      energy = {hi[13:0], lo};
    endtask

    task run_one(fbk_cfg cfg, fbk_replica replica, string what);
      int unsigned slot;
      longint      energy;
      bit [31:0]   g;
      fbk_axi_burst b;
      bit [63:0]   data[$];

      check(cfg.legal(), $sformatf("%s: %s is legal", what, cfg.sprint()));
      cfg.pri_cycles = spacing_for(cfg, 0);
      wait_shadow_free();
      shadow_slot(slot);

      // The last table beat again on its own, at the end of the replica table
      if (replica.length() == 16384) begin
        for (int unsigned i = 0; i < 8192; i++) data.push_back(replica.beat(i));
        b = table_burst(32'h0, data, 8191, 1);
        env.axi_drv.write(b);
        check(b.bresp == RESP_OKAY, $sformatf("%s: single beat at the replica's last address gets OKAY", what));
      end

      info($sformatf("%s: %s in slot %0d", what, cfg.sprint(), slot));
      run_config(cfg, replica, 2);
      read_slot_regs(slot, energy, g);
      info($sformatf("%s: E_u %0d, SLOT_G %08h", what, energy, g));
      check(energy == replica.energy(), $sformatf("%s: E_u %0d, expected %0d", what, energy, replica.energy()));
    endtask

    task body();
      fbk_cfg     cfg;
      fbk_replica replica;

      cfg = new();
      cfg.set(11, 3, 16384, 0, 2048, 0, 8'h01);
      replica = new();
      replica.make_const(16384, -32768, -32768);
      run_one(cfg, replica, "full replica, N_fft 2048, U 8");

      cfg = new();
      cfg.set(12, 2, 16384, 0, 4096, 0, 8'h81);
      replica = new();
      replica.make_const(16384, -32768, 32767);
      run_one(cfg, replica, "full replica, N_fft 4096, U 4");

      cfg = new();
      cfg.set(8, 3, 9, 255, 256, 0, 8'h01);
      replica = random_replica(cfg.l_u);
      run_one(cfg, replica, "N_fft 256, U 8, M 255");

      expect_no_overrun();
    endtask
  endclass

  function automatic fbk_test create_range_test(string name, fbk_env env);
    fbk_test_range_ends range_ends;
    case (name)
      "range_ends": begin range_ends = new(env); return range_ends; end
      default: return null;
    endcase
  endfunction

endpackage
