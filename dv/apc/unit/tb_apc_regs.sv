// Unit testbench of the register block and the set store together
package tb_apc_regs_pkg;
  import fbk_apc_pkg::*;
  import fbk_apc_regs_pkg::*;
  import fbk_apc_model_pkg::*;

  // A set as the wave unit holds it
  typedef struct {
    apc_set_t  set;
    apc_taps_t taps;
    longint    es;
    int        pri_cycles;
  } image_t;

  // Register-level model: shadow registers, sets, counters and interrupts
  class regs_model;
    int n, k, r0, l, m, pri_cycles;
    bit alpha_half, gc;
    bit [31:0] sigma2;
    bit [7:0] chmask;
    bit [31:0] taps[N_MAX];

    bit pend_valid, act_valid;
    image_t pend, act;
    image_t bank[2];

    int cause, need;
    int cnt[NUM_CNT];
    bit [IRQ_W-1:0] irq_status, irq_enable;

    function new();
      reset();
    endfunction

    function void reset();
      n = 0;
      k = 0;
      r0 = 0;
      l = 0;
      m = 0;
      pri_cycles = 0;
      alpha_half = 0;
      gc = 0;
      sigma2 = 0;
      chmask = 0;
      foreach (taps[i]) taps[i] = 0;
      pend_valid = 0;
      act_valid = 0;
      pend = empty_image();
      act = empty_image();
      bank[0] = empty_image();
      bank[1] = empty_image();
      cause = 0;
      need = 0;
      foreach (cnt[i]) cnt[i] = 0;
      irq_status = 0;
      irq_enable = 0;
    endfunction

    static function image_t empty_image();
      image_t img;
      img.set = '0;
      img.taps = '0;
      img.es = 0;
      img.pri_cycles = 0;
      return img;
    endfunction

    static function csample_t tap_of(bit [31:0] word);
      csample_t t;
      t.re = word[15:0];
      t.im = word[31:16];
      return t;
    endfunction

    function longint energy();
      longint e;
      csample_t t;
      e = 0;
      for (int i = 0; i < n && i < N_MAX; i++) begin
        t = tap_of(taps[i]);
        e += longint'(t.re) * t.re + longint'(t.im) * t.im;
      end
      return e;
    endfunction

    function image_t shadow_image();
      image_t img;
      img.set = '0;
      img.set.n = N_W'(n);
      img.set.k = K_W'(k);
      img.set.alpha_half = alpha_half;
      img.set.gc = gc;
      img.set.sigma2 = fp_t'({sigma2, {(FP_W - 32) {1'b0}}});
      img.set.r0 = POS_W'(r0);
      img.set.l = L_W'(l);
      img.set.m = POS_W'(m);
      img.set.chmask = chmask;
      img.es = energy();
      img.set.inv_es = apc_fp::recip(apc_fp::cvt(img.es));
      img.set.sqrt_es = apc_fp::sqrt(apc_fp::cvt(img.es));
      foreach (taps[i]) img.taps[i] = tap_of(taps[i]);
      img.pri_cycles = pri_cycles;
      return img;
    endfunction

    function bit sigma2_bad();
      int e;
      e = sigma2[30:23];
      return sigma2[31] || e < 111 || e > 167 || (e == 167 && sigma2[22:0] != 0);
    endfunction

    // Cause of a commit checked with the given pending state and budget need
    function int check(bit pending_now, int budget_need);
      if (pending_now) return CAUSE_PENDING;
      if (n < 4 || n > 32 || l < 1 || l > 1024 || r0 + l > 4096) return CAUSE_RANGE;
      if (chmask == 0) return CAUSE_MASK;
      if (sigma2_bad()) return CAUSE_SIGMA2;
      if (energy() == 0) return CAUSE_ZERO_ENERGY;
      if (budget_need > pri_cycles) return CAUSE_BUDGET;
      return CAUSE_NONE;
    endfunction

    function void count(int index, int inc);
      cnt[index] = (cnt[index] + inc > 65535) ? 65535 : cnt[index] + inc;
    endfunction

    function void commit(int result, int budget_need);
      if (result == CAUSE_NONE || result == CAUSE_BUDGET) need = budget_need;
      if (result == CAUSE_NONE) begin
        pend_valid = 1;
        pend = shadow_image();
      end else begin
        cause = result;
        count(CNT_COMMIT_REF, 1);
        irq_status[IRQ_COMMIT_REFUSED] = 1;
      end
    endfunction

    function void refuse();
      count(CNT_REFUSED, 1);
      irq_status[IRQ_REFUSED_WRITE] = 1;
    endfunction

    // Set a PRI start takes
    function apc_set_t next_set();
      apc_set_t s;
      if (pend_valid) return pend.set;
      if (act_valid) return act.set;
      s = '0;
      s.chmask = chmask;
      return s;
    endfunction

    function void pri_start(bit accept, int b, int seq);
      if (accept) begin
        bank[b] = pend_valid ? pend : act;
        bank[b].set.seq = SEQ_W'(seq);
        bank[b].set.n_rec = '0;
      end
      if (pend_valid) begin
        act = pend;
        act_valid = 1;
        pend_valid = 0;
        irq_status[IRQ_SWAP_DONE] = 1;
      end
    endfunction

    function bit writable(int addr);
      if (addr inside {REG_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE}) return 1;
      if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC && addr % 4 == 0) return 1;
      if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0 && addr % 4 == 0) return 1;
      return 0;
    endfunction

    function bit mapped(int addr);
      if (addr % 4 != 0 || addr >= 'h200) return 0;
      if (addr inside {'h01C, ['h044 : 'h05C], ['h084 : 'h08C], ['h0C8 : 'h0FC]}) return 0;
      return 1;
    endfunction

    function void write(int addr, bit [31:0] data);
      case (addr)
        REG_IRQ_STATUS: irq_status &= ~data[IRQ_W-1:0];
        REG_IRQ_ENABLE: irq_enable = data[IRQ_W-1:0];
        REG_SH_N: n = data[5:0];
        REG_SH_K: k = data[1:0];
        REG_SH_MODE: {gc, alpha_half} = data[1:0];
        REG_SH_SIGMA2: sigma2 = data;
        REG_SH_R0: r0 = data[11:0];
        REG_SH_L: l = data[10:0];
        REG_SH_M: m = data[11:0];
        REG_SH_CHMASK: chmask = data[7:0];
        REG_SH_PRI_CYC: pri_cycles = data[23:0];
        default: if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0) taps[(addr - REG_SH_TAP0) / 4] = data;
      endcase
    endfunction

    function bit [31:0] read(int addr, bit [1:0] bank_busy, bit processing, int seq);
      apc_set_t a;
      a = act.set;
      case (addr)
        REG_ID: return ID_VALUE;
        REG_STATUS: return {27'd0, processing, bank_busy, pend_valid, act_valid};
        REG_IRQ_STATUS: return 32'(irq_status);
        REG_IRQ_ENABLE: return 32'(irq_enable);
        REG_CAUSE: return 32'(cause);
        REG_NEED: return 32'(need);
        REG_SH_N: return 32'(n);
        REG_SH_K: return 32'(k);
        REG_SH_MODE: return {30'd0, gc, alpha_half};
        REG_SH_SIGMA2: return sigma2;
        REG_SH_R0: return 32'(r0);
        REG_SH_L: return 32'(l);
        REG_SH_M: return 32'(m);
        REG_SH_CHMASK: return 32'(chmask);
        REG_SH_PRI_CYC: return 32'(pri_cycles);
        REG_ACT_N: return 32'(a.n);
        REG_ACT_K: return 32'(a.k);
        REG_ACT_MODE: return {30'd0, a.gc, a.alpha_half};
        REG_ACT_SIGMA2: return a.sigma2[FP_W-1-:32];
        REG_ACT_R0: return 32'(a.r0);
        REG_ACT_L: return 32'(a.l);
        REG_ACT_M: return 32'(a.m);
        REG_ACT_CHMASK: return 32'(a.chmask);
        REG_ACT_PRI_CYC: return 32'(act.pri_cycles);
        REG_ES_LO: return act.es[31:0];
        REG_ES_HI: return 32'(act.es[36:32]);
        REG_INV_ES: return a.inv_es[FP_W-1-:32];
        REG_SQRT_ES: return a.sqrt_es[FP_W-1-:32];
        REG_PRI_SEQ: return 32'(seq[15:0]);
        default: begin
          if (addr >= REG_CNT_OVERRUN && addr <= REG_CNT_FPSAT) return 32'(cnt[(addr - REG_CNT_OVERRUN) / 4]);
          if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0) return taps[(addr - REG_SH_TAP0) / 4];
          if (addr >= REG_ACT_TAP0 && addr < 'h200) begin
            csample_t t;
            t = act.taps[(addr - REG_ACT_TAP0) / 4];
            return {t.im, t.re};
          end
          return 0;
        end
      endcase
    endfunction
  endclass
endpackage

module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_regs_pkg::*;
  import fbk_apc_model_pkg::*;
  import fbk_apc_unit_tb_pkg::*;
  import tb_apc_regs_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  always @(posedge clk) cycle++;

  // APB
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // Between the units
  apc_set_t sh_set;
  logic [23:0] sh_pri_cycles;
  logic derive_req, derive_done;
  logic [ENERGY_W-1:0] derive_es;
  fp_t derive_inv, derive_sqrt;
  logic budget_req;
  logic budget_done = 1'b0;
  logic [23:0] budget_need = '0;
  logic commit, abort, pending, active_valid, swap;
  logic tap_we;
  logic [TAP_W-1:0] tap_addr;
  csample_t tap_wdata, tap_rdata, act_tap_rdata;
  apc_set_t act_set;
  logic [23:0] act_pri_cycles;
  logic [ENERGY_W-1:0] act_es;
  logic nxt_valid;
  apc_set_t nxt_set;
  apc_set_t [1:0] set;
  apc_taps_t [1:0] taps;

  // Ingress, scheduler and event stand-ins
  logic [1:0] bank_busy = '0;
  logic processing = 1'b0;
  logic [15:0] seq = '0;
  logic pri_start = 1'b0;
  logic pri_accept = 1'b0;
  logic pri_bank = 1'b0;
  logic [15:0] pri_seq = '0;
  logic close_valid = 1'b0;
  logic close_bank = 1'b0;
  logic [13:0] close_nrec = '0;
  logic evt_drop_overrun = 1'b0;
  logic evt_drop_inactive = 1'b0;
  logic [3:0] evt_drop_count = '0;
  logic evt_framing = 1'b0;
  logic evt_sat_beat = 1'b0;
  logic evt_record = 1'b0;
  logic [1:0] evt_clamp_inc = '0;
  logic [2:0] evt_fpsat_inc = '0;

  fbk_apc_regs u_regs (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .paddr_i            (paddr),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (3'b000),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .irq_o              (irq),
      .sh_set_o           (sh_set),
      .sh_pri_cycles_o    (sh_pri_cycles),
      .derive_req_o       (derive_req),
      .derive_done_i      (derive_done),
      .derive_es_i        (derive_es),
      .derive_inv_i       (derive_inv),
      .derive_sqrt_i      (derive_sqrt),
      .budget_req_o       (budget_req),
      .budget_done_i      (budget_done),
      .budget_need_i      (budget_need),
      .commit_o           (commit),
      .abort_o            (abort),
      .pending_i          (pending),
      .active_valid_i     (active_valid),
      .swap_i             (swap),
      .tap_we_o           (tap_we),
      .tap_addr_o         (tap_addr),
      .tap_wdata_o        (tap_wdata),
      .tap_rdata_i        (tap_rdata),
      .act_tap_rdata_i    (act_tap_rdata),
      .act_set_i          (act_set),
      .act_pri_cycles_i   (act_pri_cycles),
      .act_es_i           (act_es),
      .bank_busy_i        (bank_busy),
      .processing_i       (processing),
      .seq_i              (seq),
      .evt_drop_overrun_i (evt_drop_overrun),
      .evt_drop_inactive_i(evt_drop_inactive),
      .evt_drop_count_i   (evt_drop_count),
      .evt_framing_i      (evt_framing),
      .evt_sat_beat_i     (evt_sat_beat),
      .evt_record_i       (evt_record),
      .evt_clamp_inc_i    (evt_clamp_inc),
      .evt_fpsat_inc_i    (evt_fpsat_inc)
  );

  fbk_apc_wave u_wave (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tap_we_i        (tap_we),
      .tap_addr_i      (tap_addr),
      .tap_wdata_i     (tap_wdata),
      .tap_rdata_o     (tap_rdata),
      .act_tap_rdata_o (act_tap_rdata),
      .sh_set_i        (sh_set),
      .sh_pri_cycles_i (sh_pri_cycles),
      .derive_req_i    (derive_req),
      .derive_done_o   (derive_done),
      .derive_es_o     (derive_es),
      .derive_inv_o    (derive_inv),
      .derive_sqrt_o   (derive_sqrt),
      .commit_i        (commit),
      .abort_i         (abort),
      .pending_o       (pending),
      .active_valid_o  (active_valid),
      .swap_o          (swap),
      .nxt_valid_o     (nxt_valid),
      .nxt_set_o       (nxt_set),
      .pri_start_i     (pri_start),
      .pri_accept_i    (pri_accept),
      .pri_bank_i      (pri_bank),
      .pri_seq_i       (pri_seq),
      .close_valid_i   (close_valid),
      .close_bank_i    (close_bank),
      .close_nrec_i    (close_nrec),
      .set_o           (set),
      .taps_o          (taps),
      .act_set_o       (act_set),
      .act_pri_cycles_o(act_pri_cycles),
      .act_es_o        (act_es)
  );

  regs_model model = new();

  // Budget calculator stand-in: answers budget_lat + 1 cycles after the request
  int budget_lat = 1;
  int budget_value = 0;
  int budget_count = 0;

  always @(posedge clk) begin
    budget_done <= 1'b0;
    if (budget_req === 1'b1) begin
      budget_count <= budget_lat;
    end else if (budget_count > 0) begin
      budget_count <= budget_count - 1;
      if (budget_count == 1) begin
        budget_done <= 1'b1;
        budget_need <= 24'(budget_value);
      end
    end
  end

  // A bank set holds while the bank is busy, but for the close's n_rec
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    a_bank_stable: assert property (@(posedge clk) disable iff (!rst_n)
        bank_busy[b] && !(close_valid && close_bank == b) && !(pri_accept && pri_bank == b)
        |=> $stable(set[b]) && $stable(taps[b]))
    else $error("bank %0d set moved while busy", b);
  end

  // APB master. Returns the number of access cycles, PREADY's cycle included.
  int events_at_end = 0;  // fire events in the completion cycle of the next access

  task automatic apb(input bit write, input int addr, input bit [31:0] data, input bit [3:0] strb,
                     output bit [31:0] rdata, output bit err, output int cycles);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 12'(addr);
    pwdata <= data;
    pstrb <= write ? strb : 4'b0000;
    @(posedge clk);
    penable <= 1'b1;
    cycles = 0;
    forever begin
      @(negedge clk);
      cycles++;
      if (pready === 1'b1) break;
      if (cycles > 1000) begin
        check(1'b0, $sformatf("access to 0x%03x never completes", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(int addr, bit [31:0] data, bit expect_err = 1'b0);
    bit [31:0] rdata;
    bit err;
    int cycles;
    apb(1'b1, addr, data, 4'hF, rdata, err, cycles);
    check(err == expect_err, $sformatf("write 0x%03x = 0x%08x: PSLVERR %b", addr, data, err));
    check(cycles == 2, $sformatf("write 0x%03x took %0d access cycles", addr, cycles));
    if (expect_err) model.refuse();
    else if (addr != REG_CMD) model.write(addr, data);
  endtask

  task automatic read_check(int addr);
    bit [31:0] rdata, want;
    bit err;
    int cycles;
    bit expect_err;
    expect_err = !model.mapped(addr);
    apb(1'b0, addr, 0, 4'h0, rdata, err, cycles);
    want = expect_err ? 0 : model.read(addr, bank_busy, processing, seq);
    check(err == expect_err && cycles == 2, $sformatf("read 0x%03x: PSLVERR %b in %0d cycles", addr, err, cycles));
    check(rdata === want, $sformatf("read 0x%03x: 0x%08x, model 0x%08x", addr, rdata, want));
    if (expect_err) model.refuse();
  endtask

  task automatic read_all();
    for (int a = 0; a < 'h200; a += 4) read_check(a);
  endtask

  // COMMIT with a budget need and answer latency; checks cause, timing and the pending set
  task automatic do_commit(int need, int lat, int want_cause = -1);
    bit [31:0] rdata;
    bit err;
    int cycles, expected_cycles, result, m_taps;
    if (need > 24'hFFFFFF) need = 24'hFFFFFF;  // the calculator saturates
    budget_value = need;
    budget_lat = lat;
    apb(1'b1, REG_CMD, CMD_COMMIT, 4'hF, rdata, err, cycles);
    // pending cannot change during the commit here: no PRI starts run beside it
    result = model.check(model.pend_valid, need);
    m_taps = (model.n > 32) ? 32 : model.n;
    if (m_taps == 0) m_taps = 1;
    expected_cycles = ((m_taps + 25 > lat + 1) ? m_taps + 25 : lat + 1) + 4;
    check(cycles == expected_cycles, $sformatf("COMMIT N %0d, budget after %0d: %0d access cycles, expected %0d",
                                               model.n, lat + 1, cycles, expected_cycles));
    check(err == (result != CAUSE_NONE), $sformatf("COMMIT: PSLVERR %b, model cause %0d", err, result));
    if (want_cause >= 0) check(result == want_cause, $sformatf("COMMIT case: model cause %0d, test meant %0d", result, want_cause));
    model.commit(result, need);
    @(negedge clk);
    check(pending === model.pend_valid, $sformatf("pending %b after COMMIT, model %b", pending, model.pend_valid));
    check(nxt_set === model.next_set(), "nxt_set after COMMIT");
    check(derive_es == 37'(model.energy()), $sformatf("E_s %0d, model %0d", derive_es, model.energy()));
    read_check(REG_CAUSE);
    read_check(REG_NEED);
    read_check(REG_CNT_COMMIT_REF);
    read_check(REG_IRQ_STATUS);
    read_check(REG_STATUS);
  endtask

  task automatic do_abort();
    write_reg(REG_CMD, CMD_ABORT);
    model.pend_valid = 0;
    @(negedge clk);
    check(pending === 1'b0, "pending after ABORT");
  endtask

  // PRI start, accepted into a bank when there is a set; the close follows later
  task automatic start_pri(bit accept, int b);
    @(posedge clk);
    pri_start <= 1'b1;
    pri_accept <= accept;
    pri_bank <= b[0];
    pri_seq <= seq;
    @(negedge clk);
    check(swap === model.pend_valid, $sformatf("swap %b, model pending %b", swap, model.pend_valid));
    check(nxt_valid === (model.pend_valid || model.act_valid), "nxt_valid");
    check(nxt_set === model.next_set(), "nxt_set at the PRI start");
    @(posedge clk);
    pri_start <= 1'b0;
    pri_accept <= 1'b0;
    if (accept) bank_busy[b] <= 1'b1;
    model.pri_start(accept, b, seq);
    seq <= seq + 1'b1;
    @(negedge clk);
    check(active_valid === model.act_valid && pending === model.pend_valid, "sets after the PRI start");
    check(act_set === model.act.set && act_es == 37'(model.act.es), "active set after the PRI start");
    check(set[b] === model.bank[b].set && taps[b] === model.bank[b].taps, $sformatf("bank %0d set after its PRI start", b));
  endtask

  task automatic close_pri(int b, int nrec);
    @(posedge clk);
    close_valid <= 1'b1;
    close_bank <= b[0];
    close_nrec <= 14'(nrec);
    @(posedge clk);
    close_valid <= 1'b0;
    model.bank[b].set.n_rec = 14'(nrec);
    @(negedge clk);
    check(set[b] === model.bank[b].set, $sformatf("bank %0d set after close", b));
  endtask

  task automatic release_bank(int b);
    @(posedge clk);
    bank_busy[b] <= 1'b0;
  endtask

  // A valid shadow set with random taps
  task automatic program_valid(int n = 0);
    if (n == 0) n = rand_range(4, 32);
    write_reg(REG_SH_N, n);
    write_reg(REG_SH_K, $urandom_range(0, 3));
    write_reg(REG_SH_MODE, $urandom_range(0, 3));
    write_reg(REG_SH_SIGMA2, {1'b0, 8'(rand_range(111, 166)), 23'($urandom)});
    write_reg(REG_SH_L, rand_range(1, 1024));
    write_reg(REG_SH_R0, rand_range(0, 4096 - model.l));
    write_reg(REG_SH_M, $urandom_range(0, 4095));
    write_reg(REG_SH_CHMASK, rand_range(1, 255));
    write_reg(REG_SH_PRI_CYC, $urandom_range(1000, 24'hFFFFFF));
    for (int i = 0; i < N_MAX; i++) write_reg(REG_SH_TAP0 + 4 * i, $urandom);
  endtask

  // One event for one cycle; the bit shows in IRQ_STATUS and irq_o from the next cycle
  task automatic pulse_event(int bit_index);
    @(posedge clk);
    case (bit_index)
      IRQ_DROP_OVERRUN: begin
        evt_drop_overrun <= 1'b1;
        evt_drop_count <= 4'd3;
      end
      IRQ_DROP_INACTIVE: begin
        evt_drop_inactive <= 1'b1;
        evt_drop_count <= 4'd8;
      end
      IRQ_FRAMING: evt_framing <= 1'b1;
      IRQ_SATURATION: evt_sat_beat <= 1'b1;
      IRQ_PIVOT_CLAMP: evt_clamp_inc <= 2'd3;
      IRQ_FP_SATURATED: evt_fpsat_inc <= 3'd7;
      default: evt_record <= 1'b1;
    endcase
    @(negedge clk);
    if (bit_index < IRQ_W) begin
      check(irq === 1'b0 && u_regs.irq_status_q[bit_index] === 1'b0,
            $sformatf("IRQ bit %0d seen in the cycle of its event", bit_index));
    end
    @(posedge clk);
    {evt_drop_overrun, evt_drop_inactive, evt_framing, evt_sat_beat, evt_record} <= '0;
    evt_drop_count <= '0;
    evt_clamp_inc <= '0;
    evt_fpsat_inc <= '0;
    case (bit_index)
      IRQ_DROP_OVERRUN: model.count(CNT_OVERRUN, 3);
      IRQ_DROP_INACTIVE: model.count(CNT_INACT, 8);
      IRQ_FRAMING: model.count(CNT_FRAMING, 1);
      IRQ_SATURATION: model.count(CNT_SAT, 1);
      IRQ_PIVOT_CLAMP: model.count(CNT_CLAMP, 3);
      IRQ_FP_SATURATED: model.count(CNT_FPSAT, 7);
      default: model.count(CNT_RECORDS, 1);
    endcase
    if (bit_index < IRQ_W) model.irq_status[bit_index] = 1'b1;
    @(negedge clk);
    if (bit_index < IRQ_W) begin
      check(irq === 1'b1 && u_regs.irq_status_q[bit_index] === 1'b1,
            $sformatf("IRQ bit %0d a cycle after its event: irq %b", bit_index, irq));
    end
  endtask

  task automatic apply_reset(int cycles_low);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles_low) @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    budget_count = 0;
    bank_busy <= '0;
    seq <= '0;
    model.reset();
    @(negedge clk);
    check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0, "outputs low in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    // the unit's own reset stage releases at the next edge
    @(posedge clk);
  endtask

  // Access in the first cycle after the release: its setup phase is that cycle
  task automatic first_access();
    bit [31:0] rdata;
    bit err;
    int cycles;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_ID;
    pstrb <= '0;
    @(posedge clk);
    penable <= 1'b1;
    cycles = 0;
    forever begin
      @(negedge clk);
      cycles++;
      if (pready === 1'b1 || cycles > 10) break;
    end
    rdata = prdata;
    err = pslverr;
    check(rdata == ID_VALUE && !err && cycles == 2,
          $sformatf("first access after reset: 0x%08x, PSLVERR %b, %0d cycles", rdata, err, cycles));
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic test_refusals();
    int bad_addr[$] = '{'h01C, 'h044, 'h05C, 'h084, 'h08C, 'h0C8, 'h0FC, 'h200, 'hFFC, 'h101, 'h022, 'h183};
    int bad_cmd[$] = '{0, 3, 4, 8, 32'h8000_0001};
    int ro_addr[$] = '{REG_ID, REG_STATUS, REG_CAUSE, REG_NEED, REG_ACT_N, REG_ACT_PRI_CYC, REG_ES_LO,
                       REG_SQRT_ES, REG_CNT_OVERRUN, REG_CNT_FPSAT, REG_PRI_SEQ, REG_ACT_TAP0, 'h1FC};
    bit [31:0] rdata;
    bit err;
    int cycles;
    foreach (bad_addr[i]) begin
      write_reg(bad_addr[i], $urandom, 1'b1);
      read_check(bad_addr[i]);
    end
    foreach (ro_addr[i]) write_reg(ro_addr[i], $urandom, 1'b1);
    // partial strobes change nothing
    for (int s = 0; s < 15; s++) begin
      apb(1'b1, REG_SH_L, 32'h3FF, 4'(s), rdata, err, cycles);
      check(err && cycles == 2, $sformatf("write with strobes %04b: PSLVERR %b", s, err));
      model.refuse();
    end
    apb(1'b1, REG_SH_TAP0 + 8, 32'h1234_5678, 4'b0111, rdata, err, cycles);
    check(err, "tap write with partial strobes");
    model.refuse();
    // CMD values other than 1 and 2
    foreach (bad_cmd[i]) write_reg(REG_CMD, bad_cmd[i], 1'b1);
    read_check(REG_CNT_REFUSED);
    read_check(REG_IRQ_STATUS);
    read_check(REG_SH_L);
    read_check(REG_SH_TAP0 + 8);
    read_check(REG_CMD);
  endtask

  task automatic test_causes();
    int lat;
    int bad_n[4] = '{3, 33, 0, 63};
    bit [31:0] bad_sigma2[7] = '{32'hB780_0000, 32'h377F_FFFF, 32'h5380_0001, 32'h5400_0000, 32'h0,
                                 32'h8000_0000, 32'h7F80_0000};
    lat = rand_range(1, 40);

    // boundaries that pass: N 4 and 32, L 1 and 1,024, R0 + L = 4,096, sigma2 at 2^-16 and 2^40
    program_valid(4);
    write_reg(REG_SH_L, 1);
    write_reg(REG_SH_SIGMA2, 32'h3780_0000);
    do_commit(model.pri_cycles, lat, CAUSE_NONE);
    do_commit(0, lat, CAUSE_PENDING);
    do_abort();
    do_abort();
    write_reg(REG_SH_N, 32);
    write_reg(REG_SH_L, 1024);
    write_reg(REG_SH_R0, 3072);
    write_reg(REG_SH_SIGMA2, 32'h5380_0000);
    do_commit(model.pri_cycles, lat, CAUSE_NONE);
    do_abort();

    // each cause alone
    foreach (bad_n[i]) begin
      write_reg(REG_SH_N, bad_n[i]);
      do_commit(0, lat, CAUSE_RANGE);
    end
    write_reg(REG_SH_N, 16);
    write_reg(REG_SH_L, 0);
    do_commit(0, lat, CAUSE_RANGE);
    write_reg(REG_SH_L, 1025);
    do_commit(0, lat, CAUSE_RANGE);
    write_reg(REG_SH_L, 1024);
    write_reg(REG_SH_R0, 3073);
    do_commit(0, lat, CAUSE_RANGE);
    write_reg(REG_SH_R0, 100);
    write_reg(REG_SH_CHMASK, 0);
    do_commit(0, lat, CAUSE_MASK);
    write_reg(REG_SH_CHMASK, 8'h81);
    foreach (bad_sigma2[i]) begin
      write_reg(REG_SH_SIGMA2, bad_sigma2[i]);
      do_commit(0, lat, CAUSE_SIGMA2);
    end
    write_reg(REG_SH_SIGMA2, 32'h4180_0000);
    for (int i = 0; i < 16; i++) write_reg(REG_SH_TAP0 + 4 * i, 0);
    do_commit(0, lat, CAUSE_ZERO_ENERGY);
    write_reg(REG_SH_TAP0 + 60, 32'h0001_0000);
    write_reg(REG_SH_PRI_CYC, 5000);
    do_commit(5001, lat, CAUSE_BUDGET);
    do_commit(24'hFFFFFF, lat, CAUSE_BUDGET);
    do_commit(5000, lat, CAUSE_NONE);
    read_check(REG_ES_LO);

    // several failing checks report the first
    write_reg(REG_SH_N, 2);
    write_reg(REG_SH_CHMASK, 0);
    do_commit(9999, lat, CAUSE_PENDING);
    do_abort();
    do_commit(9999, lat, CAUSE_RANGE);
    write_reg(REG_SH_N, 8);
    write_reg(REG_SH_SIGMA2, 32'hC000_0000);
    do_commit(9999, lat, CAUSE_MASK);
    write_reg(REG_SH_CHMASK, 1);
    for (int i = 0; i < 8; i++) write_reg(REG_SH_TAP0 + 4 * i, 0);
    do_commit(9999, lat, CAUSE_SIGMA2);
    write_reg(REG_SH_SIGMA2, 32'h3F80_0000);
    do_commit(9999, lat, CAUSE_ZERO_ENERGY);

    // budget answer later than the derivation, and at once
    program_valid(4);
    do_commit(model.pri_cycles, 90, CAUSE_NONE);
    do_abort();
    do_commit(model.pri_cycles, 1, CAUSE_NONE);
    do_abort();
    do_commit(model.pri_cycles, 4 + 24, CAUSE_NONE);
    do_abort();
  endtask

  // Commits, aborts and PRIs in random order, checked against the model
  task automatic test_random(int rounds);
    int b;
    for (int r = 0; r < rounds; r++) begin
      int choice;
      choice = $urandom_range(0, 9);
      if (choice < 4) begin
        program_valid();
        if ($urandom_range(0, 4) == 0) write_reg(REG_SH_N, $urandom_range(0, 63));
        if ($urandom_range(0, 4) == 0) write_reg(REG_SH_SIGMA2, $urandom);
        if ($urandom_range(0, 9) == 0) write_reg(REG_SH_CHMASK, 0);
        do_commit($urandom_range(0, 2 * model.pri_cycles), rand_range(1, 70));
      end else if (choice < 5) begin
        do_abort();
      end else if (choice < 9) begin
        b = $urandom_range(0, 1);
        if (bank_busy[b]) begin
          close_pri(b, $urandom_range(1, 8192));
          release_bank(b);
        end
        start_pri(model.pend_valid || model.act_valid, b);
      end else begin
        for (int a = REG_ACT_N; a <= REG_SQRT_ES; a += 4) read_check(a);
        for (int i = 0; i < N_MAX; i++) read_check(REG_ACT_TAP0 + 4 * i);
      end
    end
  endtask

  task automatic test_irq();
    bit [31:0] rdata;
    bit err;
    int cycles;
    write_reg(REG_IRQ_STATUS, '1);
    write_reg(REG_IRQ_ENABLE, '1);
    @(negedge clk);
    check(irq === 1'b0, "irq_o after clearing every bit");
    for (int i = 0; i < IRQ_W; i++) begin
      if (i inside {IRQ_REFUSED_WRITE, IRQ_COMMIT_REFUSED, IRQ_SWAP_DONE}) continue;
      pulse_event(i);
      read_check(REG_IRQ_STATUS);
      write_reg(REG_IRQ_STATUS, 32'(1) << i);
      @(negedge clk);
      check(irq === 1'b0, $sformatf("irq_o after clearing bit %0d", i));
    end
    pulse_event(IRQ_W);  // a record: counted, no interrupt

    // an event in the cycle of its clear wins
    fork
      begin
        repeat (3) @(posedge clk);
        evt_framing <= 1'b1;
        @(posedge clk);
        evt_framing <= 1'b0;
      end
      apb(1'b1, REG_IRQ_STATUS, 32'(1) << IRQ_FRAMING, 4'hF, rdata, err, cycles);
    join
    check(!err && cycles == 2, "IRQ_STATUS clear beside an event");
    model.count(CNT_FRAMING, 1);
    model.irq_status[IRQ_FRAMING] = 1'b1;
    read_check(REG_IRQ_STATUS);
    write_reg(REG_IRQ_STATUS, '1);

    // a refused access raises REFUSED_WRITE a cycle after its completion
    fork
      apb(1'b1, REG_ID, 0, 4'hF, rdata, err, cycles);
      begin
        @(posedge pready);
        @(negedge clk);
        check(irq === 1'b0, "irq_o in the refused access's completion cycle");
        @(negedge clk);
        check(irq === 1'b1, "irq_o a cycle after a refused access");
      end
    join
    model.refuse();

    // SWAP_DONE: the active set and STATUS change a cycle after the PRI start
    write_reg(REG_IRQ_STATUS, '1);
    if (model.pend_valid) do_abort();
    program_valid();
    do_commit(0, 5, CAUSE_NONE);
    if (bank_busy[0]) begin
      close_pri(0, 77);
      release_bank(0);
    end
    start_pri(1'b1, 0);
    check(irq === 1'b1, "irq_o after a swap");
    read_check(REG_IRQ_STATUS);
    read_check(REG_STATUS);
    write_reg(REG_IRQ_ENABLE, 0);
    @(negedge clk);
    check(irq === 1'b0, "irq_o with nothing enabled");
    write_reg(REG_IRQ_STATUS, '1);
  endtask

  // Every counter to its limit
  task automatic test_saturation();
    @(posedge clk);
    evt_drop_overrun <= 1'b1;
    evt_drop_count <= 4'd15;
    evt_clamp_inc <= 2'd3;
    evt_fpsat_inc <= 3'd7;
    evt_framing <= 1'b1;
    evt_sat_beat <= 1'b1;
    evt_record <= 1'b1;
    repeat (65540) @(posedge clk);
    evt_drop_overrun <= 1'b0;
    evt_drop_inactive <= 1'b1;
    repeat (5000) @(posedge clk);
    {evt_drop_overrun, evt_drop_inactive, evt_framing, evt_sat_beat, evt_record} <= '0;
    evt_drop_count <= '0;
    evt_clamp_inc <= '0;
    evt_fpsat_inc <= '0;
    foreach (model.cnt[i]) if (!(i inside {CNT_REFUSED, CNT_COMMIT_REF})) model.cnt[i] = 65535;
    model.count(CNT_INACT, 0);
    model.cnt[CNT_INACT] = 5000 * 15;
    model.count(CNT_INACT, 0);
    model.irq_status |= 9'b1_1000_1111;
    for (int a = REG_CNT_OVERRUN; a <= REG_CNT_FPSAT; a += 4) read_check(a);
  endtask

  // Reset in the middle of a COMMIT
  task automatic test_reset_in_commit();
    program_valid(32);
    budget_value = 0;
    budget_lat = 5;
    fork
      begin
        bit [31:0] rdata;
        bit err;
        int cycles;
        apb(1'b1, REG_CMD, CMD_COMMIT, 4'hF, rdata, err, cycles);
      end
      begin
        repeat (20) @(posedge clk);
      end
    join_any
    disable fork;
    apply_reset(3);
    first_access();
    read_all();
    check(set[0] === '0 && set[1] === '0 && taps[0] === '0 && taps[1] === '0, "bank sets after reset");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "apc_regs";
    checks_passed = 0;
    checks_failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "apc_regs": begin
        first_access();
        read_all();
        write_reg(REG_SH_N, '1);
        write_reg(REG_SH_MODE, '1);
        write_reg(REG_SH_R0, '1);
        write_reg(REG_SH_L, '1);
        write_reg(REG_SH_M, '1);
        write_reg(REG_SH_CHMASK, '1);
        write_reg(REG_SH_PRI_CYC, '1);
        write_reg(REG_SH_K, '1);
        write_reg(REG_SH_SIGMA2, '1);
        write_reg(REG_IRQ_ENABLE, '1);
        program_valid();
        read_all();
        test_refusals();
        test_causes();
        test_random(150);
        test_irq();
        read_all();
        test_saturation();
        test_reset_in_commit();
        program_valid();
        do_commit(0, 3, CAUSE_NONE);
        start_pri(1'b1, 1);
        close_pri(1, 1);
        read_all();
      end
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end
endmodule
