// Unit testbench of the forward transform against the model
module tb;
  import fbk_pkg::*;
  import fbk_model_pkg::*;

  localparam longint CYCLE_LIMIT = 20_000_000;
  localparam int STALL_LIMIT = 60_000;

  typedef enum int {
    PAT_RANDOM,
    PAT_TONE,
    PAT_DC,
    PAT_NYQUIST,
    PAT_ZERO,
    PAT_SMALL
  } pattern_e;

  // One record with its expected spectrum
  class fwd_item;
    int       n;
    pattern_e pattern;
    bit       real_mode;
    int       shrink;
    cpx_arr_t rec;
    desc_t    desc;
    cpx_arr_t spec;
    wide_t    peak;
    wide_t    sum;
    longint   claim_cycle;
    longint   full_cycle;

    function new(int n_i, pattern_e pattern_i, bit real_mode_i = 1'b0);
      int len, bin;
      real amp, ang, phase;
      n = n_i;
      pattern = pattern_i;
      real_mode = real_mode_i;
      len = 1 << n;
      rec = new[len];
      bin = $urandom_range(0, len - 1);
      amp = 32767.0 * (1.0 + $urandom_range(0, 40) / 100.0);
      phase = 2.0 * 3.141592653589793 * $urandom_range(0, 999) / 1000.0;
      for (int w = 0; w < $bits(desc_t); w += 32) desc[w+:32] = $urandom;
      shrink = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 15) : 0;
      desc.wc.nfft_log2 = n[LOG2_W-1:0];
      desc.rs.real_mode = real_mode;
      if (real_mode) begin
        // Tones run from DC to Nyquist of the 2N real samples, ends included
        bin = $urandom_range(0, 9);
        bin = (bin < 5) ? bin_pick(bin, len) : $urandom_range(0, len);
        foreach (rec[p]) begin
          rec[p].re = real_sample(2 * p, bin, amp, phase);
          rec[p].im = real_sample(2 * p + 1, bin, amp, phase);
        end
        return;
      end
      foreach (rec[p]) begin
        case (pattern)
          PAT_RANDOM: begin
            rec[p].re = longint'(signed'(16'($urandom))) >>> shrink;
            rec[p].im = longint'(signed'(16'($urandom))) >>> shrink;
          end
          PAT_TONE: begin
            ang = 2.0 * 3.141592653589793 * bin * p / len;
            rec[p].re = clip(amp * $cos(ang));
            rec[p].im = clip(amp * $sin(ang));
          end
          PAT_DC: begin
            rec[p].re = -32768;
            rec[p].im = (bin % 2 == 0) ? -32768 : 32767;
          end
          PAT_NYQUIST: begin
            rec[p].re = (p % 2 == 0) ? 32767 : -32768;
            rec[p].im = (p % 2 == 0) ? -32768 : 32767;
          end
          PAT_SMALL: begin
            rec[p].re = $signed($urandom_range(0, 6)) - 3;
            rec[p].im = $signed($urandom_range(0, 6)) - 3;
          end
          default: begin
            rec[p].re = 0;
            rec[p].im = 0;
          end
        endcase
      end
    endfunction

    static function int bin_pick(int which, int len);
      case (which)
        0: return 0;
        1: return 1;
        2: return len / 2;
        3: return len - 1;
        default: return len;
      endcase
    endfunction

    // Real-mode ADC sample t of the pattern, two to a record word
    function longint real_sample(int t, int bin, real amp, real phase);
      case (pattern)
        PAT_RANDOM: return longint'(signed'(16'($urandom))) >>> shrink;
        PAT_TONE: return clip(amp * $cos(3.141592653589793 * bin * t / (1 << n) + phase));
        PAT_DC: return (bin % 2 == 0) ? -32768 : 32767;
        PAT_NYQUIST: return (t % 2 == 0) ? 32767 : -32767;
        PAT_SMALL: return $signed($urandom_range(0, 6)) - 3;
        default: return 0;
      endcase
    endfunction

    function string name();
      return $sformatf("%s %s", real_mode ? "real" : "complex", pattern.name());
    endfunction

    static function longint clip(real x);
      longint v;
      v = longint'(x);
      if (v > 32767) v = 32767;
      if (v < -32768) v = -32768;
      return v;
    endfunction
  endclass

  logic       clk;
  logic       rst_n;
  logic       fwd_ready;
  logic       rd_valid;
  logic       rd_sof;
  logic       rd_eof;
  cpx16_t     rd_data;
  desc_t      rd_desc;
  logic       fold_rd_en;
  logic       fold_rd_slot;
  logic [FWD_MAX_LOG2-1:0] fold_rd_addr;
  fold_t      fold_rd_data;
  logic       spec_valid;
  desc_t      spec_desc;
  stats_t     spec_stats;
  logic       spec_take;
  logic       spec_done;
  logic       spec_rd_en;
  logic [FWD_MAX_LOG2-1:0] spec_rd_addr;
  cpx_fwd_t   spec_rd_data;
  logic       idle;

  fbk_fwd dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .fwd_ready_o    (fwd_ready),
    .rd_valid_i     (rd_valid),
    .rd_sof_i       (rd_sof),
    .rd_eof_i       (rd_eof),
    .rd_data_i      (rd_data),
    .rd_desc_i      (rd_desc),
    .fold_rd_en_o   (fold_rd_en),
    .fold_rd_slot_o (fold_rd_slot),
    .fold_rd_addr_o (fold_rd_addr),
    .fold_rd_data_i (fold_rd_data),
    .spec_valid_o   (spec_valid),
    .spec_desc_o    (spec_desc),
    .spec_stats_o   (spec_stats),
    .spec_take_i    (spec_take),
    .spec_done_i    (spec_done),
    .spec_rd_en_i   (spec_rd_en),
    .spec_rd_addr_i (spec_rd_addr),
    .spec_rd_data_o (spec_rd_data),
    .idle_o         (idle)
  );

  int passed;
  int failed;
  longint cycle;
  longint last_progress;
  fwd_item pending[$];
  int records_sent;
  int records_checked;
  int take_delay_max;
  int claims_on_release;
  int read_gap_pct;
  longint abort_cycle;
  int reset_epoch;
  bit release_waiting;
  bit hold_release;
  bit exact_gap;
  int split_held;
  int split_paused;

  // Split pass waits, before its first read and between reads
  always @(posedge clk) begin
    if (rst_n === 1'b1 && dut.complex_soon === 1'b1) begin
      if (dut.u_split.pend_q && !dut.u_split.run_q) split_held++;
      if (dut.u_split.run_q && !dut.u_split.phase_q) split_paused++;
    end
  end

  // Traffic stops at abort_cycle for a reset in mid-record
  function automatic bit aborted();
    return cycle >= abort_cycle;
  endfunction

  // Folded tables of both slots, changed only while the unit is idle
  fold_t fold_table[2][FWD_MAX_N];

  // Fold read data two cycles after the enable: the RAM, then the output
  // register of the waveform unit
  fold_t fold_ram_data;
  logic  fold_rd_q = 1'b0;

  always @(posedge clk) begin
    fold_rd_q <= fold_rd_en;
    if (fold_rd_en) fold_ram_data <= fold_table[fold_rd_slot][fold_rd_addr];
    if (fold_rd_q) fold_rd_data <= fold_ram_data;
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT || (pending.size() != 0 && cycle - last_progress > STALL_LIMIT)) begin
      $error("watchdog: stuck at cycle %0d with %0d spectra outstanding", cycle, pending.size());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic fold_arr_t slot_fold(int s);
    fold_arr_t f;
    f = new[FWD_MAX_N];
    foreach (f[k]) f[k] = fold_table[s][k];
    return f;
  endfunction

  // kind 0: F8 of realistic magnitudes, 1: largest realistic values, 2: small values
  function automatic void fill_folds(int kind);
    longint amax, asum;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < FWD_MAX_N; k++) begin
        case (kind)
          0: begin
            amax = $urandom_range(0, 1 << 23);
            asum = amax * $urandom_range(1, 8);
            fold_table[s][k].peak = f8(amax);
            fold_table[s][k].sum = f8(asum);
          end
          1: begin
            fold_table[s][k].peak.mant = 8'hff;
            fold_table[s][k].peak.exp = 5'd16;
            fold_table[s][k].sum.mant = 8'hff;
            fold_table[s][k].sum.exp = 5'd19;
          end
          default: begin
            fold_table[s][k].peak = f8($urandom_range(0, 300));
            fold_table[s][k].sum = f8($urandom_range(0, 1200));
          end
        endcase
      end
    end
  endfunction

  // Model-side checks of a split spectrum: the stated bound, and constant inputs (DC and
  // the alternating Nyquist pattern) that put all their energy in Y[0]
  function automatic void check_split(fwd_item item);
    int bad;
    real limit;
    limit = 1.28 * (2.0 ** 27);
    bad = 0;
    foreach (item.spec[k]) begin
      if ($itor(labs(item.spec[k].re)) >= limit || $itor(labs(item.spec[k].im)) >= limit) bad++;
    end
    if (bad != 0) begin
      failed++;
      $error("model: %0d split bins reach 1.28 * 2^27 (n=%0d %s)", bad, item.n, item.name());
    end
    if (item.n <= 9) check_split_dft(item);
    if (item.pattern inside {PAT_DC, PAT_NYQUIST}) begin
      bad = 0;
      for (int k = 1; k < item.spec.size(); k++) if (item.spec[k].re != 0 || item.spec[k].im != 0) bad++;
      if (bad != 0 || l1(item.spec[0]) == 0) begin
        failed++;
        $error("model: %s record (n=%0d) has %0d nonzero bins above 0, Y[0] = (%0d, %0d)", item.name(), item.n, bad,
               item.spec[0].re, item.spec[0].im);
      end
    end
  endfunction

  // Split spectrum against a direct DFT of the 2N real samples, scaled by 2^(12 + s_in - n).
  // Bin 0 holds the sums of the even and the odd samples. Rounding leaves a few LSB and the
  // 18-bit twiddles an error that grows with the largest bin, so the limit is 8 LSB plus
  // 2^-13 of the peak. A wrong sign or twiddle would be off by the size of a bin.
  real split_err_max = 0.0;

  function automatic real real_abs(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic void check_split_dft(fwd_item item);
    int len, scale_log2;
    real xr[], yr, yi, scale, err, worst, peak;
    len = item.spec.size();
    xr = new[2 * len];
    foreach (item.rec[p]) begin
      xr[2 * p] = item.rec[p].re;
      xr[2 * p + 1] = item.rec[p].im;
    end
    scale_log2 = FWD_FRAC + int'(item.desc.in_shift) - item.n;
    scale = $pow(2.0, scale_log2);
    worst = 0.0;
    peak = 0.0;
    foreach (item.spec[k]) if ($itor(l1(item.spec[k])) > peak) peak = $itor(l1(item.spec[k]));
    for (int k = 0; k < len; k++) begin
      yr = 0.0;
      yi = 0.0;
      if (k == 0) begin
        foreach (xr[t]) if (t % 2 == 0) yr += xr[t]; else yi += xr[t];
      end else begin
        foreach (xr[t]) begin
          yr += xr[t] * $cos(3.141592653589793 * k * t / len);
          yi -= xr[t] * $sin(3.141592653589793 * k * t / len);
        end
      end
      err = real_abs(yr * scale - item.spec[k].re);
      if (real_abs(yi * scale - item.spec[k].im) > err) err = real_abs(yi * scale - item.spec[k].im);
      if (err > worst) worst = err;
    end
    if (worst / (8.0 + peak / 8192.0) > split_err_max) split_err_max = worst / (8.0 + peak / 8192.0);
    if (worst > 8.0 + peak / 8192.0) begin
      failed++;
      $error("model: split of %s record (n=%0d) is %.2f LSB from the DFT, peak bin %.0f", item.name(), item.n, worst,
             peak);
    end
  endfunction

  // Record stream, brev order, contiguous
  task automatic send(fwd_item item);
    int len;
    len = 1 << item.n;
    item.desc.in_shift = 4'(input_shift(item.rec));
    item.spec = fwd_spectrum(item.rec, item.n, item.real_mode, int'(item.desc.in_shift));
    begin
      cpx_arr_t a;
      longint peak;
      a = new[len];
      foreach (a[t]) begin
        a[t].re = item.rec[brev(t, item.n)].re <<< (FWD_FRAC + int'(item.desc.in_shift));
        a[t].im = item.rec[brev(t, item.n)].im <<< (FWD_FRAC + int'(item.desc.in_shift));
      end
      void'(sdf_core(a, item.n, 1'b0, '0, peak));
      if (peak >= (longint'(1) <<< (FWD_W - 1))) begin
        failed++;
        $error("model: forward word of %0d overflows %0d bits (n=%0d %s)", peak, FWD_W, item.n, item.name());
      end
    end
    if (item.real_mode) check_split(item);
    record_stats(item.spec, slot_fold(item.desc.slot), item.peak, item.sum);
    // Now and then, and always under hold_release, the next record waits for the multiplier side
    // to hold its release, so that the release and this record's start fall in one cycle
    if (!exact_gap && (hold_release || $urandom_range(0, 7) == 0))
      for (int w = 0; w < 20000 && !release_waiting && !aborted(); w++) @(negedge clk);
    forever begin
      @(negedge clk);
      if (aborted()) return;
      if (fwd_ready) break;
    end
    pending.push_back(item);
    item.claim_cycle = cycle + 1;
    for (int t = 0; t < len; t++) begin
      if (aborted()) break;
      rd_valid <= 1'b1;
      rd_sof <= (t == 0);
      rd_eof <= (t == len - 1);
      rd_data.i <= item.rec[brev(t, item.n)].re[15:0];
      rd_data.q <= item.rec[brev(t, item.n)].im[15:0];
      rd_desc <= (t == 0) ? item.desc : desc_t'({$urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
    rd_valid <= 1'b0;
    rd_sof <= 1'b0;
    rd_eof <= 1'b0;
    if (!aborted()) records_sent++;
  endtask

  // Multiplier side: take, read every word, release
  task automatic consume(fwd_item item);
    int len, order, un, errors, epoch;
    int addr_q[$];
    // Reads of the last two cycles; read data returns two cycles after the enable
    bit prev_en;
    int prev_addr;
    bit prev2_en;
    int prev2_addr;
    bit done_sent;
    cpx_fwd_t held;

    len = 1 << item.n;
    errors = 0;
    epoch = reset_epoch;

    // descriptor and statistics while waiting
    if (spec_desc !== item.desc) begin
      errors++;
      $error("record %0d (n=%0d): spec_desc differs", records_checked, item.n);
    end
    if (spec_stats.peak !== item.peak[PEAK_W-1:0] || spec_stats.l1 !== item.sum[L1_W-1:0]) begin
      errors++;
      $error("record %0d (n=%0d %s): stats P=%0d S=%0d, expected P=%0d S=%0d", records_checked, item.n,
             item.name(), spec_stats.peak, spec_stats.l1, item.peak, item.sum);
    end

    // read order
    order = $urandom_range(0, 2);
    case (order)
      0: for (int k = 0; k < len; k++) addr_q.push_back(k);
      1: begin
        un = 1 << $urandom_range(0, 14 - item.n > 3 ? 3 : 14 - item.n);
        for (int t = 0; t < len * un; t++) addr_q.push_back(brev(t, item.n + $clog2(un)) % len);
      end
      default: begin
        for (int k = 0; k < len; k++) addr_q.push_back(k);
        addr_q.shuffle();
      end
    endcase

    @(posedge clk);
    if (aborted() || epoch != reset_epoch) return;
    spec_take <= 1'b1;
    @(posedge clk);
    spec_take <= 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
    if (aborted() || epoch != reset_epoch) return;

    prev_en = 1'b0;
    prev_addr = 0;
    prev2_en = 1'b0;
    prev2_addr = 0;
    held = spec_rd_data;
    while (addr_q.size() != 0 || prev_en || prev2_en) begin
      bit en;
      int addr;
      en = 1'b0;
      addr = $urandom_range(0, len - 1);
      if (addr_q.size() != 0 && $urandom_range(0, 99) >= read_gap_pct) begin
        en = 1'b1;
        addr = addr_q.pop_front();
      end
      spec_rd_en <= en;
      spec_rd_addr <= addr[FWD_MAX_LOG2-1:0];
      spec_done <= en && addr_q.size() == 0 && !hold_release && $urandom_range(0, 1);
      @(negedge clk);
      if (aborted() || epoch != reset_epoch) begin
        spec_rd_en <= 1'b0;
        spec_done <= 1'b0;
        if (errors != 0) failed++;
        return;
      end
      if (prev2_en) begin
        if (spec_rd_data.re !== item.spec[prev2_addr].re[FWD_W-1:0] ||
            spec_rd_data.im !== item.spec[prev2_addr].im[FWD_W-1:0]) begin
          errors++;
          if (errors < 6)
            $error("record %0d (n=%0d %s) bin %0d: seen (%0d, %0d), expected (%0d, %0d)", records_checked, item.n,
                   item.name(), prev2_addr, spec_rd_data.re, spec_rd_data.im,
                   item.spec[prev2_addr].re, item.spec[prev2_addr].im);
        end
        held = spec_rd_data;
      end else if (spec_rd_data !== held) begin
        errors++;
        if (errors < 6)
          $error("record %0d (n=%0d %s): read data went from (%0d, %0d) to (%0d, %0d) without a read, cycle %0d",
                 records_checked, item.n, item.name(), held.re, held.im, spec_rd_data.re, spec_rd_data.im, cycle);
      end
      prev2_en = prev_en;
      prev2_addr = prev_addr;
      prev_en = en;
      prev_addr = addr;
      @(posedge clk);
      if (spec_done) break;
      if (aborted()) begin
        spec_rd_en <= 1'b0;
        spec_done <= 1'b0;
        if (errors != 0) failed++;
        return;
      end
    end
    spec_rd_en <= 1'b0;
    done_sent = spec_done;
    spec_done <= 1'b0;

    // The last two reads return after the loop
    while (prev_en || prev2_en) begin
      @(negedge clk);
      if (aborted() || epoch != reset_epoch) return;
      if (prev2_en && (spec_rd_data.re !== item.spec[prev2_addr].re[FWD_W-1:0] ||
                       spec_rd_data.im !== item.spec[prev2_addr].im[FWD_W-1:0])) begin
        errors++;
        $error("record %0d (n=%0d) last bins: bin %0d differs", records_checked, item.n, prev2_addr);
      end
      prev2_en = prev_en;
      prev2_addr = prev_addr;
      prev_en = 1'b0;
      @(posedge clk);
    end

    if (!done_sent) begin
      // Now and then the release waits for the next record's first word and goes out with it, so
      // that the claim and the release fall in one cycle. The wait is on the word itself, which
      // the producer drives after the negedge, to avoid a race between the two processes.
      if (fwd_ready && (hold_release || $urandom_range(0, 1) == 0)) begin
        @(negedge clk);
        release_waiting = 1'b1;
        fork
          wait (rd_valid === 1'b1 && rd_sof === 1'b1);
          repeat (400) @(negedge clk);
        join_any
        disable fork;
        release_waiting = 1'b0;
        if (rd_valid === 1'b1 && rd_sof === 1'b1) claims_on_release++;
      end
      spec_done <= 1'b1;
      @(posedge clk);
    end
    spec_done <= 1'b0;

    if (errors == 0) passed++;
    else failed++;
    records_checked++;
    last_progress = cycle;
  endtask

  // Consumer loop: serve spectra in order with random delays
  initial begin
    fwd_item item;
    wait (rst_n === 1'b1);
    forever begin
      @(negedge clk);
      if (aborted() || !rst_n) continue;
      if (spec_valid === 1'b1) begin
        if (pending.size() == 0) begin
          failed++;
          $error("spec_valid without a record outstanding");
          @(posedge clk);
          continue;
        end
        repeat ($urandom_range(0, take_delay_max)) @(posedge clk);
        @(negedge clk);
        if (aborted() || pending.size() == 0 || spec_valid !== 1'b1) continue;
        item = pending.pop_front();
        item.full_cycle = cycle;
        consume(item);
      end
    end
  end

  // Reset in mid-traffic, then a record in the first cycle after it
  task automatic reset_in_traffic(int window);
    fwd_item item;
    abort_cycle = cycle + $urandom_range(1, window);
    while (!aborted()) begin
      item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), PAT_RANDOM, $urandom_range(0, 1));
      send(item);
    end
    // A record is only cut by reset, so assert it in the step where the stream stopped
    if (rd_valid !== 1'b1) @(posedge clk);
    rst_n <= 1'b0;
    rd_valid <= 1'b0;
    rd_sof <= 1'b0;
    rd_eof <= 1'b0;
    spec_take <= 1'b0;
    spec_done <= 1'b0;
    spec_rd_en <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    pending.delete();
    records_sent = records_checked;
    reset_epoch++;
    rst_n <= 1'b1;
    abort_cycle = CYCLE_LIMIT;
    @(negedge clk);
    if (idle !== 1'b1 || spec_valid !== 1'b0 || fwd_ready !== 1'b1) begin
      failed++;
      $error("after a reset in traffic: idle %b spec_valid %b fwd_ready %b", idle, spec_valid, fwd_ready);
    end
    item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), PAT_TONE, $urandom_range(0, 1));
    send(item);
    wait_drained();
  endtask

  task automatic wait_drained();
    while (pending.size() != 0 || !idle) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    fwd_item item;
    pattern_e full_scale[4];
    int gap_sizes[5][2];
    gap_sizes = '{'{8, 8}, '{8, 12}, '{12, 8}, '{12, 12}, '{10, 9}};
    full_scale = '{PAT_NYQUIST, PAT_DC, PAT_TONE, PAT_RANDOM};
    passed = 0;
    failed = 0;
    cycle = 0;
    last_progress = 0;
    records_sent = 0;
    records_checked = 0;
    take_delay_max = 20;
    read_gap_pct = 10;
    claims_on_release = 0;
    hold_release = 1'b0;
    exact_gap = 1'b0;
    abort_cycle = CYCLE_LIMIT;
    reset_epoch = 0;
    rd_valid = 1'b0;
    rd_sof = 1'b0;
    rd_eof = 1'b0;
    rd_data = '0;
    rd_desc = '0;
    spec_take = 1'b0;
    spec_done = 1'b0;
    spec_rd_en = 1'b0;
    spec_rd_addr = '0;
    fold_rd_data = '0;
    fill_folds(0);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (idle !== 1'b1 || spec_valid !== 1'b0) begin
      failed++;
      $error("not idle after reset");
    end

    // every size and pattern
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      for (int p = PAT_RANDOM; p <= PAT_SMALL; p++) begin
        item = new(n, pattern_e'(p));
        send(item);
        repeat ($urandom_range(0, 30)) @(posedge clk);
      end
    end
    wait_drained();

    // largest fold values
    fill_folds(1);
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      item = new(n, PAT_DC);
      send(item);
      item = new(n, PAT_RANDOM);
      send(item);
    end
    wait_drained();

    // back to back, same size, fast consumer
    fill_folds(2);
    take_delay_max = 2;
    read_gap_pct = 0;
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      repeat (4) begin
        item = new(n, pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)));
        send(item);
      end
    end
    wait_drained();

    // size changes, slow consumer
    fill_folds(0);
    take_delay_max = 3000;
    read_gap_pct = 30;
    repeat (30) begin
      item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)));
      send(item);
      if ($urandom_range(0, 1)) repeat ($urandom_range(0, 500)) @(posedge clk);
    end
    wait_drained();

    // size changes, back to back, fast consumer
    take_delay_max = 0;
    read_gap_pct = 0;
    repeat (30) begin
      item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), PAT_RANDOM);
      send(item);
    end
    wait_drained();

    // real mode, every size and pattern
    fill_folds(0);
    take_delay_max = 20;
    read_gap_pct = 10;
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      for (int p = PAT_RANDOM; p <= PAT_SMALL; p++) begin
        item = new(n, pattern_e'(p), 1'b1);
        send(item);
        repeat ($urandom_range(0, 30)) @(posedge clk);
      end
    end
    wait_drained();

    // real mode, full-scale inputs against the largest fold values
    fill_folds(1);
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      foreach (full_scale[i]) begin
        item = new(n, full_scale[i], 1'b1);
        send(item);
      end
    end
    wait_drained();

    // real and complex alternating back to back, fast consumer
    fill_folds(2);
    take_delay_max = 0;
    read_gap_pct = 0;
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      for (int r = 0; r < 6; r++) begin
        item = new(n, pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)), r % 2 == n % 2);
        send(item);
      end
    end
    wait_drained();

    // alternating modes with size changes, slow consumer
    fill_folds(0);
    take_delay_max = 3000;
    read_gap_pct = 30;
    for (int r = 0; r < 20; r++) begin
      item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)),
                 r % 2);
      send(item);
      if ($urandom_range(0, 1)) repeat ($urandom_range(0, 500)) @(posedge clk);
    end
    wait_drained();

    // random modes and sizes, back to back, fast consumer
    take_delay_max = 0;
    read_gap_pct = 0;
    repeat (30) begin
      item = new($urandom_range(NFFT_MIN_LOG2, FWD_MAX_LOG2), pattern_e'($urandom_range(PAT_RANDOM, PAT_TONE)),
                 $urandom_range(0, 1));
      send(item);
    end
    wait_drained();

    // A complex record read at a set gap after a real one, so that it lands
    // before, during or after the real record's split pass. The real
    // spectrum is full N_R + 4,153 cycles after its claim, N_R + 11 later in
    // real mode, and a complex record that lands during the split adds up to
    // N_C + 13.
    fill_folds(0);
    take_delay_max = 0;
    read_gap_pct = 0;
    exact_gap = 1'b1;
    split_held = 0;
    split_paused = 0;
    foreach (gap_sizes[i]) begin
      int gaps[8];
      int n_real;
      int n_complex;
      fwd_item first;
      longint bound;
      n_real = gap_sizes[i][0];
      n_complex = gap_sizes[i][1];
      gaps = '{0, 5, 12, 40, (1 << n_real) / 2, (1 << n_real) - 4, (1 << n_real) + 30, 4000};
      foreach (gaps[g]) begin
        first = new(n_real, PAT_RANDOM, 1'b1);
        send(first);
        repeat (gaps[g]) @(posedge clk);
        item = new(n_complex, PAT_RANDOM, 1'b0);
        send(item);
        wait_drained();
        bound = 2 * (1 << n_real) + 4164 + ((item.claim_cycle < first.full_cycle) ? (1 << n_complex) + 13 : 0);
        if (first.full_cycle - first.claim_cycle > bound) begin
          failed++;
          $error("real record of %0d points with a complex one of %0d read %0d cycles later: full %0d cycles after its claim, bound %0d",
                 1 << n_real, 1 << n_complex, gaps[g], first.full_cycle - first.claim_cycle, bound);
        end
        $display("gap %0d, real %0d, complex %0d: real full after %0d cycles, complex after %0d", gaps[g], 1 << n_real,
                 1 << n_complex, first.full_cycle - first.claim_cycle, item.full_cycle - item.claim_cycle);
      end
    end
    exact_gap = 1'b0;
    if (split_held == 0 || split_paused == 0) begin
      failed++;
      $error("split pass held %0d and paused %0d cycles, expected both", split_held, split_paused);
    end

    // a claim in the cycle that releases the other buffer, every size in both modes
    fill_folds(0);
    take_delay_max = 20;
    read_gap_pct = 10;
    for (int n = NFFT_MIN_LOG2; n <= FWD_MAX_LOG2; n++) begin
      for (int r = 0; r < 2; r++) begin
        hold_release = 1'b0;
        item = new(n, PAT_RANDOM, r);
        send(item);
        hold_release = 1'b1;
        item = new(n, PAT_RANDOM, $urandom_range(0, 1));
        send(item);
        hold_release = 1'b0;
        wait_drained();
      end
    end
    if (claims_on_release < 2 * (FWD_MAX_LOG2 - NFFT_MIN_LOG2 + 1)) begin
      failed++;
      $error("a record claimed a buffer in its release cycle %0d times, expected at least %0d", claims_on_release,
             2 * (FWD_MAX_LOG2 - NFFT_MIN_LOG2 + 1));
    end

    // resets in mid-traffic
    take_delay_max = 200;
    read_gap_pct = 10;
    reset_in_traffic(300);
    reset_in_traffic(5000);
    reset_in_traffic(20000);

    if (records_checked != records_sent) begin
      failed++;
      $error("%0d records sent, %0d spectra checked", records_sent, records_checked);
    end
    $display("split against the DFT: largest error %.2f of the limit", split_err_max);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
