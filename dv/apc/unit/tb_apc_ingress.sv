// Unit testbench of the adaptive engine's ingress against the input-stream rules
module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_unit_tb_pkg::*;

  localparam int NREC_MAX = 8191;
  localparam int DRAIN_LIMIT = 200_000;

  // One registered input beat
  typedef struct packed {
    logic         valid;
    logic         user;
    logic         last;
    logic [255:0] data;
  } beat_t;

  // Window, blanking and mask of the set offered to a PRI start
  class set_gen;
    rand int unsigned n;
    rand int unsigned r0;
    rand int unsigned l;
    rand int unsigned m;
    rand bit [NUM_CH-1:0] chmask;
    int unsigned r0_max = 60;
    int unsigned l_max = 100;
    int unsigned m_max = 90;

    constraint c_range {
      n inside {[N_MIN : N_MAX]};
      l inside {[1 : l_max]};
      r0 <= r0_max;
      r0 + l <= POS_MAX;
      m <= m_max;
      chmask != '0;
    }

    function apc_set_t pack();
      apc_set_t s;
      s        = '0;
      s.n      = N_W'(n);
      s.r0     = POS_W'(r0);
      s.l      = L_W'(l);
      s.m      = POS_W'(m);
      s.chmask = chmask;
      // Fields the ingress must not read
      s.k      = K_W'($urandom);
      s.sigma2 = fp_t'($urandom);
      s.seq    = SEQ_W'($urandom);
      s.n_rec  = '1;
      return s;
    endfunction
  endclass

  // Expected outputs, from the rules of the input stream
  class ingress_model;
    typedef struct {
      bit overrun;
      bit inactive;
      bit framing;
      int count;
    } evt_t;

    typedef struct {
      int bank;
      int nrec;
    } close_t;

    bit open;
    bit keep;
    int open_bank;
    int beats;
    apc_set_t open_set;
    apc_set_t bank_set[2];
    int seq;
    int wr_ptr;
    bit busy[2];
    logic [255:0] image[2][REC_DEPTH];
    evt_t evt_at[longint];
    close_t close_at[longint];

    // Tallies
    int accepts;
    int overruns;
    int inactives;
    int framings;
    int cuts;
    int double_closes;
    int closes;
    int blanked;
    int kept;

    function void reset();
      open = 0;
      keep = 0;
      open_bank = 0;
      beats = 0;
      seq = 0;
      wr_ptr = 0;
      busy = '{0, 0};
      evt_at.delete();
      close_at.delete();
      // A write in flight at the reset may or may not have reached a bank
      for (int b = 0; b < 2; b++) for (int a = 0; a < REC_DEPTH; a++) image[b][a] = 'x;
    endfunction

    function int channels(bit [NUM_CH-1:0] mask);
      return $countones(mask);
    endfunction

    function void add_event(longint at, bit overrun, bit inactive, bit framing, int count);
      evt_t e;
      if (evt_at.exists(at)) e = evt_at[at];
      else e = '{0, 0, 0, 0};
      e.overrun |= overrun;
      e.inactive |= inactive;
      e.framing |= framing;
      if (overrun || inactive) e.count = count;
      evt_at[at] = e;
    endfunction

    function void add_close(longint at, int bank, int nrec);
      if (close_at.exists(at)) check(1'b0, $sformatf("model: two closes at cycle %0d", at));
      close_at[at] = '{bank, (nrec > NREC_MAX) ? NREC_MAX : nrec};
      closes++;
    endfunction

    // Sample t of the open PRI, at t - R0 + N - 1 when that lies in the bank's window
    function void store(int t, logic [255:0] data);
      int pos;
      int span;
      pos  = t - int'(open_set.r0) + int'(open_set.n) - 1;
      span = int'(open_set.l) + 3 * (int'(open_set.n) - 1);
      if (pos < 0 || pos >= span) return;
      if (t < int'(open_set.m)) begin
        image[open_bank][pos] = '0;
        blanked++;
      end else begin
        image[open_bank][pos] = data;
      end
      kept++;
    endfunction

    // The beat taken in the previous cycle is decoded in cycle c
    function void step(longint c, beat_t beat, bit nxt_valid, apc_set_t nxt_set,
                       bit [1:0] release_bank, output bit start, output bit accept, output int bank,
                       output int pri_seq);
      longint close_cycle;
      start = 0;
      accept = 0;
      bank = wr_ptr;
      pri_seq = seq;
      if (beat.valid && beat.user) begin
        start = 1;
        close_cycle = c + 2;
        if (open) begin
          add_event(c + 1, 0, 0, 1, 0);
          framings++;
          cuts++;
          if (keep) begin
            add_close(close_cycle, open_bank, beats);
            close_cycle++;
          end
        end
        if (!nxt_valid) begin
          add_event(c + 1, 0, 1, 0, channels(nxt_set.chmask));
          inactives++;
        end else if (busy[wr_ptr]) begin
          add_event(c + 1, 1, 0, 0, channels(nxt_set.chmask));
          overruns++;
        end else begin
          accept = 1;
        end
        keep  = accept;
        beats = 1;
        open  = !beat.last;
        seq   = (seq + 1) % (1 << SEQ_W);
        if (accept) begin
          accepts++;
          busy[wr_ptr] = 1;
          open_bank = wr_ptr;
          open_set = nxt_set;
          bank_set[open_bank] = nxt_set;
          wr_ptr = 1 - wr_ptr;
          store(0, beat.data);
          if (beat.last) begin
            add_close(close_cycle, open_bank, 1);
            if (close_cycle == c + 3) double_closes++;
          end
        end
      end else if (beat.valid) begin
        if (open) begin
          if (keep) store(beats, beat.data);
          beats++;
          if (beat.last) begin
            open = 0;
            if (keep) add_close(c + 2, open_bank, beats);
          end
        end else begin
          add_event(c + 1, 0, 0, 1, 0);
          framings++;
        end
      end
      for (int b = 0; b < 2; b++) if (release_bank[b]) busy[b] = 0;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [255:0] tdata = '0;
  logic tuser = 1'b0;
  logic tlast = 1'b0;
  logic tvalid = 1'b0;
  logic tready;
  logic nxt_valid = 1'b0;
  apc_set_t nxt_set = '0;
  logic pri_start;
  logic pri_accept;
  logic pri_bank;
  logic [SEQ_W-1:0] pri_seq;
  logic [SEQ_W-1:0] seq;
  logic close_valid;
  logic close_bank;
  logic [13:0] close_nrec;
  logic [1:0] bank_busy;
  logic [1:0] bank_release = '0;
  logic rec_rd = 1'b0;
  logic rec_bank = 1'b0;
  logic [REC_ADDR_W-1:0] rec_addr = '0;
  csample_t rec_data[NUM_CH];
  logic evt_overrun;
  logic evt_inactive;
  logic [3:0] evt_count;
  logic evt_framing;

  fbk_apc_ingress dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axis_tdata_i     (tdata),
      .s_axis_tuser_i     (tuser),
      .s_axis_tlast_i     (tlast),
      .s_axis_tvalid_i    (tvalid),
      .s_axis_tready_o    (tready),
      .nxt_valid_i        (nxt_valid),
      .nxt_set_i          (nxt_set),
      .pri_start_o        (pri_start),
      .pri_accept_o       (pri_accept),
      .pri_bank_o         (pri_bank),
      .pri_seq_o          (pri_seq),
      .seq_o              (seq),
      .close_valid_o      (close_valid),
      .close_bank_o       (close_bank),
      .close_nrec_o       (close_nrec),
      .bank_busy_o        (bank_busy),
      .bank_release_i     (bank_release),
      .rec_rd_i           (rec_rd),
      .rec_bank_i         (rec_bank),
      .rec_addr_i         (rec_addr),
      .rec_data_o         (rec_data),
      .evt_drop_overrun_o (evt_overrun),
      .evt_drop_inactive_o(evt_inactive),
      .evt_drop_count_o   (evt_count),
      .evt_framing_o      (evt_framing)
  );

  ingress_model model = new();
  set_gen gen = new();

  // Stimulus state shared with the processes below
  bit set_pinned = 1'b0;
  int valid_pct = 85;
  bit hold_release = 1'b0;
  int skip_read_pct = 10;
  int wait_max = 4;
  int gap_pct = 0;
  int reads_checked = 0;
  int releases = 0;
  int releases_on_close = 0;
  int closes_seen = 0;
  int resets_in_pri = 0;
  int max_nrec_seen = 0;

  // Reads in flight, for the check REC_RD_LAT cycles later
  typedef struct {
    bit valid;
    int bank;
    int addr;
  } read_t;
  read_t reads[REC_RD_LAT];

  beat_t pending = '0;
  bit rst_prev = 1'b0;

  function automatic logic [255:0] rec_word();
    logic [255:0] w;
    for (int c = 0; c < NUM_CH; c++) begin
      w[32*c+:16] = rec_data[c].re;
      w[32*c+16+:16] = rec_data[c].im;
    end
    return w;
  endfunction

  // Monitor and scoreboard
  always @(posedge clk) begin
    bit e_start;
    bit e_accept;
    int e_bank;
    int e_seq;
    ingress_model::evt_t e;
    ingress_model::close_t x;
    logic [255:0] expected;
    cycle++;
    if (!rst_n) begin
      if (cycle > 1) check(tready === 1'b0, "TREADY high in reset");
      model.reset();
      pending = '0;
      for (int i = 0; i < REC_RD_LAT; i++) reads[i] = '{0, 0, 0};
    end else begin
      check(tready == rst_prev, $sformatf("TREADY %0b, expected %0b", tready, rst_prev));
      check(seq == SEQ_W'(model.seq), $sformatf("seq_o %0d, expected %0d", seq, model.seq));
      check(bank_busy == {model.busy[1], model.busy[0]}, $sformatf(
            "bank_busy_o %b, expected %b", bank_busy, {model.busy[1], model.busy[0]}));
      model.step(cycle, pending, nxt_valid, nxt_set, bank_release, e_start, e_accept, e_bank,
                 e_seq);
      check(pri_start == e_start, $sformatf("pri_start_o %0b, expected %0b", pri_start, e_start));
      check(pri_accept == e_accept, $sformatf("pri_accept_o %0b, expected %0b", pri_accept, e_accept
            ));
      if (e_start)
        check(pri_seq == SEQ_W'(e_seq), $sformatf("pri_seq_o %0d, expected %0d", pri_seq, e_seq));
      if (e_accept)
        check(pri_bank == 1'(e_bank), $sformatf("pri_bank_o %0d, expected %0d", pri_bank, e_bank));

      e = '{0, 0, 0, 0};
      if (model.evt_at.exists(cycle)) begin
        e = model.evt_at[cycle];
        model.evt_at.delete(cycle);
      end
      check(evt_overrun == e.overrun && evt_inactive == e.inactive && evt_framing == e.framing,
            $sformatf(
            "events overrun %0b inactive %0b framing %0b, expected %0b %0b %0b",
            evt_overrun,
            evt_inactive,
            evt_framing,
            e.overrun,
            e.inactive,
            e.framing
            ));
      if (e.overrun || e.inactive) begin
        check(evt_count == 4'(e.count), $sformatf("drop count %0d, expected %0d", evt_count, e.count
              ));
      end

      if (model.close_at.exists(cycle)) begin
        x = model.close_at[cycle];
        model.close_at.delete(cycle);
        check(close_valid && close_bank == 1'(x.bank) && close_nrec == 14'(x.nrec), $sformatf(
              "close %0b bank %0d n_rec %0d, expected bank %0d n_rec %0d",
              close_valid,
              close_bank,
              close_nrec,
              x.bank,
              x.nrec
              ));
        if (x.nrec > max_nrec_seen) max_nrec_seen = x.nrec;
      end else begin
        check(!close_valid, $sformatf("unexpected close of bank %0d", close_bank));
      end
      if (close_valid) closes_seen++;

      if (reads[REC_RD_LAT-1].valid) begin
        expected = model.image[reads[REC_RD_LAT-1].bank][reads[REC_RD_LAT-1].addr];
        if (!$isunknown(expected)) begin
          check(rec_word() === expected, $sformatf(
                "bank %0d word %0d read %h, expected %h",
                reads[REC_RD_LAT-1].bank,
                reads[REC_RD_LAT-1].addr,
                rec_word(),
                expected
                ));
          reads_checked++;
        end
      end

      pending = '{tvalid && tready, tuser, tlast, tdata};
    end
    for (int i = REC_RD_LAT - 1; i > 0; i--) reads[i] = reads[i-1];
    reads[0] = '{rec_rd && rst_n, int'(rec_bank), int'(rec_addr)};
    rst_prev = rst_n;
  end

  // Stand-in for the wave unit: the offered set changes at random times
  always @(negedge clk) begin
    if (!set_pinned && $urandom_range(0, 99) < 3) begin
      void'(gen.randomize());
      nxt_set   <= gen.pack();
      nxt_valid <= $urandom_range(0, 99) < valid_pct;
    end
  end

  // Stand-in for the scheduler: takes closed banks in order, reads them and
  // releases them, sometimes in the cycle of the close
  typedef enum int {
    S_IDLE,
    S_WAIT,
    S_READ,
    S_RELEASE
  } sched_state_e;

  sched_state_e sched_state = S_IDLE;
  int ready_banks[$];
  int sched_bank;
  int sched_wait;
  int read_addr;
  int read_end;

  always @(negedge clk) begin
    rec_rd <= 1'b0;
    bank_release <= '0;
    if (!rst_n) begin
      ready_banks.delete();
      sched_state = S_IDLE;
    end else begin
      if (close_valid) ready_banks.push_back(int'(close_bank));
      if (sched_state == S_IDLE && ready_banks.size() > 0 && !hold_release) begin
        sched_bank = ready_banks.pop_front();
        sched_wait = $urandom_range(0, wait_max);
        read_addr  = 0;
        if ($urandom_range(0, 99) < skip_read_pct) read_end = 0;
        else if ($urandom_range(0, 9) == 0) read_end = REC_DEPTH;
        else read_end = int'(model.bank_set[sched_bank].l) + 3 * int'(model.bank_set[sched_bank].n);
        if (read_end > REC_DEPTH) read_end = REC_DEPTH;
        sched_state = S_WAIT;
      end
      if (sched_state == S_WAIT) begin
        if (sched_wait == 0) sched_state = (read_end == 0) ? S_RELEASE : S_READ;
        else sched_wait--;
      end
      if (sched_state == S_READ) begin
        if ($urandom_range(0, 99) >= gap_pct) begin
          rec_rd   <= 1'b1;
          rec_bank <= 1'(sched_bank);
          rec_addr <= REC_ADDR_W'(read_addr);
          read_addr++;
          if (read_addr == read_end) sched_state = S_RELEASE;
        end
      end else if (sched_state == S_RELEASE) begin
        bank_release[sched_bank] <= 1'b1;
        releases++;
        if (close_valid && int'(close_bank) == sched_bank) releases_on_close++;
        sched_state = S_IDLE;
      end
    end
  end

  // Stimulus
  task automatic send(bit user, bit last);
    @(negedge clk);
    tvalid <= 1'b1;
    tuser  <= user;
    tlast  <= last;
    tdata  <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  // Idle cycles carry noise on TUSER, TLAST and TDATA
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      tvalid <= 1'b0;
      tuser  <= 1'($urandom);
      tlast  <= 1'($urandom);
      tdata  <= {8{$urandom}};
    end
  endtask

  // A PRI of the given beats, ended by TLAST or left open
  task automatic pri(int beats, bit with_last);
    for (int i = 0; i < beats; i++) begin
      if (gap_pct > 0 && i > 0 && $urandom_range(0, 99) < gap_pct) idle($urandom_range(1, 3));
      send(i == 0, with_last && i == beats - 1);
    end
  endtask

  task automatic offer(bit valid, int n, int r0, int l, int m, bit [NUM_CH-1:0] mask);
    set_pinned = 1'b1;
    gen.n = n;
    gen.r0 = r0;
    gen.l = l;
    gen.m = m;
    gen.chmask = mask;
    @(negedge clk);
    nxt_set   <= gen.pack();
    nxt_valid <= valid;
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    idle(4);
    while ((model.busy[0] || model.busy[1] || model.close_at.size() > 0) && waited < DRAIN_LIMIT) begin
      idle(1);
      waited++;
    end
    check(waited < DRAIN_LIMIT, "banks not released at the end of a case");
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Random PRIs of random length around the set's window
  task automatic random_traffic(int pris);
    int beats;
    int span_end;
    for (int p = 0; p < pris; p++) begin
      span_end = int'(nxt_set.r0) + int'(nxt_set.l) + 2 * (int'(nxt_set.n) - 1);
      case ($urandom_range(
          0, 9
      ))
        0: beats = 1;
        1: beats = $urandom_range(2, 6);
        2, 3: beats = span_end + $urandom_range(0, 20);
        default: beats = $urandom_range(1, span_end + 10);
      endcase
      pri(beats, $urandom_range(0, 9) != 0);
      if ($urandom_range(0, 5) == 0) begin
        // beats outside a PRI
        if ($urandom_range(0, 1)) send(1'b0, 1'($urandom));
        idle($urandom_range(0, 3));
      end else if ($urandom_range(0, 3) == 0) begin
        idle($urandom_range(0, 40));
      end
    end
    idle(1);
  endtask

  string test;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "apc_ingress";
    model.reset();
    void'(gen.randomize());

    case (test)
      "apc_ingress": begin
        // A TUSER beat in the first cycle after reset, with no set offered
        set_pinned = 1'b1;
        nxt_valid = 1'b0;
        nxt_set = gen.pack();
        nxt_set.chmask = 8'b1011_0001;
        tvalid = 1'b1;
        tuser = 1'b1;
        tlast = 1'b0;
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;
        @(posedge tready);
        @(negedge clk);
        send(1'b0, 1'b1);
        idle(6);

        // Framing: a PRI, a stray beat, a cut, a one-beat PRI, a cut by a
        // one-beat PRI, and TUSER on an idle cycle
        offer(1, 8, 3, 10, 2, 8'hff);
        pri(12, 1);
        send(0, 0);
        pri(5, 0);
        pri(7, 1);
        idle(2);
        pri(1, 1);
        idle(2);
        drain();
        pri(9, 0);
        pri(1, 1);
        idle(3);
        @(negedge clk);
        tuser  <= 1'b1;
        tvalid <= 1'b0;
        pri(3, 1);
        drain();

        // Windows: R0 = 0 at the largest N and L, M past the window, a PRI
        // ending before its window, M inside the window
        offer(1, 32, 0, 1024, 0, 8'h01);
        pri(1024 + 2 * 31 + 5, 1);
        drain();
        offer(1, 4, 10, 20, 100, 8'h80);
        pri(60, 1);
        drain();
        offer(1, 16, 40, 30, 5, 8'h3c);
        pri(30, 1);
        drain();
        offer(1, 12, 20, 17, 25, 8'h0f);
        gap_pct = 30;
        pri(80, 1);
        gap_pct = 0;
        drain();
        offer(1, 7, 6, 9, 0, 8'hf0);
        pri(30, 1);
        drain();
        offer(1, 7, 7, 9, 0, 8'hf0);
        pri(30, 1);
        drain();
        offer(1, 5, 4000, 96, 3999, 8'h55);
        pri(4000 + 96 + 8 + 3, 1);
        drain();

        // Overrun: the scheduler holds both banks, then frees them
        hold_release = 1'b1;
        offer(1, 6, 2, 8, 0, 8'hff);
        pri(20, 1);
        pri(20, 1);
        offer(1, 6, 2, 8, 0, 8'h07);
        pri(20, 1);
        pri(4, 0);
        offer(0, 6, 2, 8, 0, 8'h00);
        pri(3, 1);
        idle(5);
        hold_release = 1'b0;
        drain();

        // A PRI longer than the n_rec count
        offer(1, 8, 1, 4, 0, 8'hff);
        pri(NREC_MAX + 9, 1);
        drain();

        // Random traffic, then reset in mid-PRI with a start in the first
        // cycle after it, then more random traffic
        set_pinned = 1'b0;
        random_traffic(120);
        for (int i = 0; i < 3; i++) begin
          pri($urandom_range(5, 40), 0);
          resets_in_pri++;
          @(negedge clk);
          rst_n  <= 1'b0;
          tvalid <= 1'b1;
          tuser  <= 1'b1;
          tlast  <= 1'($urandom);
          repeat (2) @(negedge clk);
          rst_n <= 1'b1;
          @(posedge tready);
          @(negedge clk);
          repeat ($urandom_range(1, 30)) send(1'b0, 1'b0);
          send(1'b0, 1'b1);
          idle(2);
        end
        gap_pct = 10;
        skip_read_pct = 30;
        wait_max = 60;
        random_traffic(120);
        gap_pct  = 0;
        wait_max = 0;
        random_traffic(60);
        drain();
      end
      default: begin
        check(1'b0, $sformatf("unknown test %s", test));
      end
    endcase

    check(model.evt_at.size() == 0, "events expected after the end");
    check(model.close_at.size() == 0, "closes expected after the end");
    check(model.accepts > 20 && model.overruns >= 2 && model.inactives >= 2 && model.cuts >= 2,
          "too few accepts, drops or cuts");
    check(model.double_closes >= 1, "no cut by a one-beat PRI");
    check(max_nrec_seen == NREC_MAX, $sformatf("longest n_rec %0d", max_nrec_seen));
    check(releases_on_close >= 1, "no release in the cycle of a close");
    check(reads_checked > 1000, $sformatf("only %0d reads checked", reads_checked));
    info($sformatf(
         "%0d accepts, %0d overruns, %0d inactive, %0d framing, %0d cuts, %0d double closes",
         model.accepts,
         model.overruns,
         model.inactives,
         model.framings,
         model.cuts,
         model.double_closes
         ));
    info($sformatf(
         "%0d closes, %0d releases (%0d on the close), %0d words kept, %0d blanked, %0d reads checked, %0d resets in a PRI",
         closes_seen,
         releases,
         releases_on_close,
         model.kept,
         model.blanked,
         reads_checked,
         resets_in_pri
         ));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

endmodule
