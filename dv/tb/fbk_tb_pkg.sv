// Top-level testbench classes
package fbk_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_model_pkg::*;

  localparam real PI = 3.14159265358979323846;
  // Rising edges of clk_i from the release of rst_ni to the first cycle out of reset
  localparam int unsigned RESET_LATENCY = 3;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned REPLICA_BYTES = 65536;
  localparam bit [31:0] GAIN_BASE = 32'h0001_0000;
  localparam bit [15:0] GAIN_UNITY = 16'd4096;

  // Check tally. The final line counts individual checks, not tests.
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint unsigned cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
      return;
    end
    checks_failed++;
    if (checks_failed <= 40) $display("%0t [cycle %0d] FAIL %s", $time, cycle, what);
    else if (checks_failed == 41) $display("further failures are not printed");
  endfunction

  function automatic void info(string what);
    $display("%0t [cycle %0d] %s", $time, cycle, what);
  endfunction

  // Stimulus arithmetic
  function automatic int clip16(real x);
    if (x >= 32767.0) return 32767;
    if (x <= -32768.0) return -32768;
    return (x >= 0.0) ? $rtoi(x + 0.5) : -$rtoi(-x + 0.5);
  endfunction

  function automatic real uniform01();
    longint unsigned r;
    r = $urandom;
    return (real'(r) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform01())) * $cos(2.0 * PI * uniform01());
  endfunction

  function automatic int rand_signed(int unsigned amp);
    return int'($urandom_range(2 * amp)) - int'(amp);
  endfunction

  function automatic bit [15:0] seq_of(logic [19:0] tuser);
    return tuser[18:3];
  endfunction

  function automatic string beat_str(logic [63:0] tdata, logic [19:0] tuser, logic tlast);
    return $sformatf("ch %0d seq %0d sat %0d last %0d I %0d Q %0d", tuser[2:0], tuser[18:3], tuser[19],
                     tlast, $signed(tdata[31:0]), $signed(tdata[63:32]));
  endfunction

  // Register set and waveform sizes
  class fbk_cfg;
    rand bit [3:0]    nfft_log2;
    rand bit [1:0]    u_log2;
    rand int unsigned l_u;
    rand int unsigned m;
    rand int unsigned n_rec;
    rand int unsigned fill;
    rand bit          zmf;
    rand bit [7:0]    ch_mask;
    int unsigned      pri_cycles = 100000;
    bit               real_mode;
    int unsigned      gate_start;
    int unsigned      gate_len;

    constraint c_sizes {
      nfft_log2 inside {[8:12]};
      u_log2 <= 3;
      nfft_log2 + u_log2 <= 14;
      n_rec inside {[1:4096]};
      n_rec <= (32'd1 << nfft_log2);
      m < n_rec;
      (m << u_log2) <= 8192;
      l_u inside {[1:16384]};
      l_u <= (32'd1 << (nfft_log2 + u_log2));
      fill == ((l_u + (32'd1 << u_log2) - 2) >> u_log2);
      ch_mask != 0;
    }

    constraint c_fill {
      if (zmf) {
        n_rec + fill <= (32'd1 << nfft_log2) + m;
      } else {
        (m == 0 && n_rec == (32'd1 << nfft_log2)) ||
        (n_rec + fill <= (32'd1 << nfft_log2) + m && fill + m <= n_rec);
      }
    }

    function int unsigned nfft();
      return 1 << nfft_log2;
    endfunction

    function int unsigned upsample();
      return 1 << u_log2;
    endfunction

    function int unsigned num_ch();
      return $countones(ch_mask);
    endfunction

    // Shortest PRI_CYCLES that passes the compute budget on each side
    function int unsigned budget_inverse();
      return (20 * (longint'(num_ch()) * upsample() * nfft() + 16384) + 18) / 19;
    endfunction

    function int unsigned budget_forward();
      return (longint'(num_ch()) * ((1 + real_mode) * nfft() + FWD_HOLD + upsample() * nfft()) + 1) / 2;
    endfunction

    // Latency side: TLAST to the first channel frame at the inverse input, on to the last channel
    // frame, and the time to the last output beat, with a waveform frame after the last channel frame
    function int unsigned budget_latency();
      longint frame, first, spread, latency, with_frame;
      frame = longint'(upsample()) * nfft();
      first = (1 + real_mode) * nfft() + 4240;
      spread = 0;
      if (num_ch() > 0)
        spread = ((num_ch() - 1) / 2) * (frame + ((frame > first) ? frame : first)) + ((num_ch() - 1) % 2) * frame;
      latency = first + spread + longint'(FWD_MAX_N) + longint'(upsample()) * n_rec + 16464;
      with_frame = (latency + spread + longint'(FWD_MAX_N) + frame + 16384 + 1) / 2;
      return (latency > with_frame) ? latency : with_frame;
    endfunction

    function int unsigned budget_throughput();
      return (budget_inverse() > budget_forward()) ? budget_inverse() : budget_forward();
    endfunction

    function int unsigned budget();
      return (budget_latency() > budget_throughput()) ? budget_latency() : budget_throughput();
    endfunction

    // Blind-range gain entries the ZMF window needs
    function int unsigned gain_entries();
      return zmf ? upsample() * m : 0;
    endfunction

    // Output beats per record
    function int unsigned out_bins();
      return zmf ? upsample() * n_rec : upsample() * (n_rec - m);
    endfunction

    function void set(int unsigned nfft_log2, int unsigned u_log2, int unsigned l_u, int unsigned m,
                      int unsigned n_rec, bit zmf = 0, bit [7:0] ch_mask = 8'hFF);
      this.nfft_log2 = nfft_log2;
      this.u_log2 = u_log2;
      this.l_u = l_u;
      this.m = m;
      this.n_rec = n_rec;
      this.zmf = zmf;
      this.ch_mask = ch_mask;
      fill = (l_u + upsample() - 2) >> u_log2;
    endfunction

    // Fill length of the current sizes
    function int unsigned fill_now();
      return (l_u + upsample() - 2) >> u_log2;
    endfunction

    // RANGE and FILL rows of the commit checks of the specification
    function bit range_ok();
      if (nfft_log2 < 8 || nfft_log2 > 12 || nfft_log2 + u_log2 > 14) return 0;
      if (n_rec < 1 || n_rec > nfft() || m >= n_rec) return 0;
      return l_u >= 1 && l_u <= upsample() * nfft() && upsample() * m <= 8192;
    endfunction

    function bit fill_ok();
      if (zmf) return n_rec + fill_now() <= nfft() + m;
      if (m == 0 && n_rec == nfft()) return 1;
      return n_rec + fill_now() <= nfft() + m && fill_now() <= n_rec - m;
    endfunction

    // Commit checks of the specification, for choosing legal and illegal cases
    function bit legal();
      return range_ok() && ch_mask != 0 && fill_ok();
    endfunction

    function string sprint();
      return $sformatf("N_fft %0d U %0d L_u %0d M %0d N_rec %0d %s%s mask %02h", nfft(), upsample(), l_u, m,
                       n_rec, zmf ? string'("ZMF") : string'("MF"), real_mode ? string'(" real") : string'(""),
                       ch_mask);
    endfunction
  endclass

  // Replica samples
  class fbk_replica;
    int re[$];
    int im[$];

    function void make_random(int unsigned len, int unsigned amp);
      re.delete();
      im.delete();
      for (int unsigned n = 0; n < len; n++) begin
        re.push_back(rand_signed(amp));
        im.push_back(rand_signed(amp));
      end
      if (energy() == 0) re[0] = 1;
    endfunction

    // Linear FM with raised-cosine edges of the given length in samples
    function void make_chirp(int unsigned len, real amp, real sweep, int unsigned taper_len = 0);
      real phase;
      real taper;
      re.delete();
      im.delete();
      for (int unsigned n = 0; n < len; n++) begin
        phase = PI * sweep * ((real'(n) - real'(len) / 2.0) ** 2) / real'(len);
        taper = 1.0;
        if (n < taper_len) taper = 0.5 - 0.5 * $cos(PI * real'(n) / real'(taper_len));
        if (len - 1 - n < taper_len) taper = 0.5 - 0.5 * $cos(PI * real'(len - 1 - n) / real'(taper_len));
        re.push_back(clip16(amp * taper * $cos(phase)));
        im.push_back(clip16(amp * taper * $sin(phase)));
      end
      if (energy() == 0) re[0] = 1;
    endfunction

    function void make_tone(int unsigned len, real amp, real freq);
      re.delete();
      im.delete();
      for (int unsigned n = 0; n < len; n++) begin
        re.push_back(clip16(amp * $cos(2.0 * PI * freq * real'(n))));
        im.push_back(clip16(amp * $sin(2.0 * PI * freq * real'(n))));
      end
      if (energy() == 0) re[0] = 1;
    endfunction

    function void make_const(int unsigned len, int value_i, int value_q);
      re.delete();
      im.delete();
      for (int unsigned n = 0; n < len; n++) begin
        re.push_back(value_i);
        im.push_back(value_q);
      end
    endfunction

    function int unsigned length();
      return re.size();
    endfunction

    function longint energy();
      longint e;
      e = 0;
      foreach (re[n]) e += longint'(re[n]) * re[n] + longint'(im[n]) * im[n];
      return e;
    endfunction

    // Table beat b: samples 2b and 2b+1, zero past the end
    function bit [63:0] beat(int unsigned b);
      bit [63:0] d;
      d = '0;
      for (int unsigned h = 0; h < 2; h++) begin
        if (2 * b + h < length()) begin
          d[32*h+:16] = re[2*b+h][15:0];
          d[32*h+16+:16] = im[2*b+h][15:0];
        end
      end
      return d;
    endfunction
  endclass

  // Per-channel sample generator
  typedef enum int {
    GEN_ZERO,
    GEN_NOISE,
    GEN_TONE,
    GEN_DC,
    GEN_NYQUIST,
    GEN_TARGETS,
    GEN_UNIFORM,
    GEN_REAL_TONE,
    GEN_REAL_NOISE
  } gen_kind_e;

  class fbk_chan_gen;
    gen_kind_e  kind = GEN_NOISE;
    real        rms = 1000.0;
    real        amp = 16384.0;
    real        freq = 0.1;
    real        phase = 0.0;
    int         level_i;
    int         level_q;
    fbk_replica replica;
    int unsigned delay[$];
    real        gain_re[$];
    real        gain_im[$];

    function void add_target(int unsigned at, real g_re, real g_im);
      delay.push_back(at);
      gain_re.push_back(g_re);
      gain_im.push_back(g_im);
    endfunction

    function void sample(int unsigned t, output int si, output int sq);
      real xi;
      real xq;
      int  k;
      xi = 0.0;
      xq = 0.0;
      case (kind)
        GEN_NOISE: begin
          xi = rms * gauss();
          xq = rms * gauss();
        end
        GEN_TONE: begin
          xi = amp * $cos(2.0 * PI * freq * real'(t) + phase);
          xq = amp * $sin(2.0 * PI * freq * real'(t) + phase);
        end
        GEN_DC: begin
          xi = level_i;
          xq = level_q;
        end
        GEN_NYQUIST: begin
          xi = t[0] ? -real'(level_i) : real'(level_i);
          xq = t[0] ? -real'(level_q) : real'(level_q);
        end
        GEN_UNIFORM: begin
          xi = rand_signed(int'(amp));
          xq = rand_signed(int'(amp));
        end

        // Real mode: samples 2t and 2t+1 of one ADC in the low and high half
        GEN_REAL_TONE: begin
          xi = amp * $cos(2.0 * PI * freq * real'(2 * t) + phase);
          xq = amp * $cos(2.0 * PI * freq * real'(2 * t + 1) + phase);
        end
        GEN_REAL_NOISE: begin
          xi = rms * gauss();
          xq = rms * gauss();
        end
        GEN_TARGETS: begin
          foreach (delay[j]) begin
            k = int'(t) - int'(delay[j]);
            if (k >= 0 && k < int'(replica.length())) begin
              xi += gain_re[j] * replica.re[k] - gain_im[j] * replica.im[k];
              xq += gain_re[j] * replica.im[k] + gain_im[j] * replica.re[k];
            end
          end
          if (rms > 0.0) begin
            xi += rms * gauss();
            xq += rms * gauss();
          end
        end
        default: ;
      endcase
      si = clip16(xi);
      sq = clip16(xq);
    endfunction
  endclass

  // One input beat and one PRI
  typedef struct {
    bit [255:0]  tdata;
    bit          tuser;
    bit          tlast;
    int unsigned gap;
  } in_beat_t;

  class fbk_pri;
    in_beat_t    beats[$];
    int unsigned spacing;  // least cycles from the previous PRI start to this one
  endclass

  class fbk_stim;
    fbk_chan_gen gen[NUM_CH];
    int unsigned gap_pct = 10;
    int unsigned max_gap = 3;

    function new();
      foreach (gen[c]) gen[c] = new();
    endfunction

    function void set_all(gen_kind_e kind);
      foreach (gen[c]) gen[c].kind = kind;
    endfunction

    // Random mix of noise, tones, targets and uniform data
    function void randomize_mix(fbk_replica replica, int unsigned n_rec);
      foreach (gen[c]) begin
        gen[c] = new();
        gen[c].replica = replica;
        case ($urandom_range(3))
          0: begin
            gen[c].kind = GEN_NOISE;
            gen[c].rms = 2.0 ** (real'($urandom_range(140)) / 10.0);
          end
          1: begin
            gen[c].kind = GEN_TONE;
            gen[c].amp = real'($urandom_range(32767, 1));
            gen[c].freq = uniform01() - 0.5;
            gen[c].phase = 2.0 * PI * uniform01();
          end
          2: begin
            gen[c].kind = GEN_TARGETS;
            gen[c].rms = real'($urandom_range(8));
            repeat ($urandom_range(4, 1))
              gen[c].add_target($urandom_range(n_rec), 2.0 * uniform01() - 1.0, 2.0 * uniform01() - 1.0);
          end
          default: begin
            gen[c].kind = GEN_UNIFORM;
            gen[c].amp = real'($urandom_range(32767, 1));
          end
        endcase
      end
    endfunction

    // Beats carry TUSER on the first and TLAST on the last, unless told otherwise
    function fbk_pri make_pri(int unsigned n_beats, int unsigned spacing, bit first_tuser = 1,
                              bit last_tlast = 1);
      fbk_pri   pri;
      in_beat_t beat;
      int       si;
      int       sq;
      pri = new();
      pri.spacing = spacing;
      for (int unsigned t = 0; t < n_beats; t++) begin
        beat.tdata = '0;
        for (int c = 0; c < NUM_CH; c++) begin
          gen[c].sample(t, si, sq);
          beat.tdata[32*c+:16] = si[15:0];
          beat.tdata[32*c+16+:16] = sq[15:0];
        end
        beat.tuser = first_tuser && (t == 0);
        beat.tlast = last_tlast && (t == n_beats - 1);
        beat.gap = ($urandom_range(99) < gap_pct) ? $urandom_range(max_gap, 1) : 0;
        pri.beats.push_back(beat);
      end
      return pri;
    endfunction
  endclass

  // AXI4 table burst
  class fbk_axi_burst;
    bit [3:0]    id;
    bit [31:0]   addr;
    bit [7:0]    len;
    bit [2:0]    size = 3;
    bit [1:0]    burst = BURST_INCR;
    bit [63:0]   data[$];
    bit [7:0]    strb[$];
    bit          last[$];
    int unsigned gap[$];
    bit [1:0]    bresp;
    bit [3:0]    bid;
    bit          done;
    bit          cut;  // lost to a reset
    longint unsigned aw_cycle;
    longint unsigned b_cycle;

    // As the monitor sees it: the end of the burst and the response due
    bit          ended;
    longint unsigned end_cycle;
    bit [1:0]    pred_resp;

    // Beats as AWLEN says, WLAST on the last
    function void add_beats(bit [63:0] beat_data[$], int unsigned gap_pct);
      foreach (beat_data[b]) begin
        data.push_back(beat_data[b]);
        strb.push_back(8'hFF);
        last.push_back(b == beat_data.size() - 1);
        gap.push_back(($urandom_range(99) < gap_pct) ? $urandom_range(4, 1) : 0);
      end
      len = beat_data.size() - 1;
    endfunction
  endclass

  // Drivers
  class fbk_axis_in_driver;
    virtual fbk_axis_in_if vif;
    fbk_pri          pending[$];
    bit              abort;
    bit              busy;
    bit              started;
    longint unsigned last_start;
    bit              hold;           // keeps the next TUSER beat back while set
    bit              tuser_pending;  // a TUSER beat is due at tuser_due or soon after
    longint unsigned tuser_due;

    function new(virtual fbk_axis_in_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.tvalid = 1'b0;
      vif.tuser = 1'b0;
      vif.tlast = 1'b0;
      vif.tdata = '0;
    endfunction

    function void clear();
      pending.delete();
      started = 0;
    endfunction

    task step();
      @(posedge vif.clk_i);
      #0.1;
    endtask

    task run();
      idle();
      forever begin
        step();
        if (pending.size() > 0) begin
          busy = 1;
          drive_pri(pending.pop_front());
          busy = 0;
        end
      end
    endtask

    task drive_pri(fbk_pri pri);
      bit taken;
      tuser_pending = pri.beats.size() > 0 && pri.beats[0].tuser;
      tuser_due = (started && last_start + pri.spacing > cycle) ? last_start + pri.spacing : cycle;
      while (started && cycle < last_start + pri.spacing && !abort) step();
      foreach (pri.beats[b]) begin
        repeat (pri.beats[b].gap) step();
        if (b == 0) while (hold && !abort) step();
        if (abort) break;
        vif.tdata = pri.beats[b].tdata;
        vif.tuser = pri.beats[b].tuser;
        vif.tlast = pri.beats[b].tlast;
        vif.tvalid = 1'b1;
        if (b == 0) begin
          last_start = cycle;
          started = 1;
        end
        do begin
          @(negedge vif.clk_i);
          taken = vif.tready;
          step();
        end while (!taken && !abort);
        idle();
        if (b == 0) tuser_pending = 0;

        // The next PRI may follow at once
        if (b + 8 >= pri.beats.size() && pending.size() > 0 && pending[0].beats.size() > 0 &&
            pending[0].beats[0].tuser) begin
          tuser_pending = 1;
          tuser_due = (last_start + pending[0].spacing > cycle) ? last_start + pending[0].spacing : cycle;
        end
      end
    endtask

    function bit idle_now();
      return pending.size() == 0 && !busy;
    endfunction
  endclass

  class fbk_apb_txn;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
  endclass

  class fbk_apb_driver;
    virtual fbk_apb_if vif;
    fbk_apb_txn  requests[$];
    int unsigned max_idle = 2;
    int unsigned timeout = 2000;
    int unsigned cmd_timeout = 400000;
    longint unsigned done_cycle;

    function new(virtual fbk_apb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task step();
      @(posedge vif.clk_i);
      #0.1;
    endtask

    task run();
      idle();
      forever begin
        step();
        if (requests.size() > 0) drive(requests.pop_front());
      end
    endtask

    // A command waits for table bursts and checks, every other access has one wait state
    task drive(fbk_apb_txn t);
      bit          ready;
      bit          in_reset;
      int unsigned waited;
      int unsigned limit;
      limit = (t.write && t.addr == REG_CMD) ? cmd_timeout : timeout;
      repeat ($urandom_range(max_idle)) step();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = t.write;
      vif.paddr = t.addr;
      vif.pwdata = t.write ? t.wdata : $urandom;
      vif.pstrb = t.write ? t.strb : 4'b0000;
      vif.pprot = $urandom_range(7);
      step();
      vif.penable = 1'b1;
      waited = 0;
      in_reset = !vif.rst_ni;
      do begin
        @(negedge vif.clk_i);
        ready = vif.pready;
        t.rdata = vif.prdata;
        t.slverr = vif.pslverr;
        if (!vif.rst_ni) in_reset = 1;
        step();
        waited++;
      end while (!ready && waited < limit);
      check(ready, $sformatf("APB %s of %03h completes within %0d cycles", t.write ? "write" : "read", t.addr,
                             limit));
      if (ready && !in_reset && !(t.write && t.addr == REG_CMD))
        check(waited == 2, $sformatf("APB %s of %03h completes in its second access cycle (%0d)",
                                     t.write ? "write" : "read", t.addr, waited));
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      t.done = 1;
      done_cycle = cycle;
    endtask

    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                output bit slverr);
      fbk_apb_txn t;
      t = new();
      t.write = write;
      t.addr = addr;
      t.wdata = wdata;
      t.strb = strb;
      requests.push_back(t);
      while (!t.done) @(posedge vif.clk_i);
      rdata = t.rdata;
      slverr = t.slverr;
    endtask
  endclass

  class fbk_axi_driver;
    virtual fbk_axi_w_if vif;
    fbk_axi_burst aw_queue[$];
    fbk_axi_burst w_queue[$];
    fbk_axi_burst b_queue[$];
    bit           abort;
    int unsigned  epoch;  // counts resets, so that a burst taken up before one is dropped after it
    int unsigned  aw_gap_pct = 30;
    int unsigned  bready_low_pct = 30;
    int unsigned  timeout = 400000;

    function new(virtual fbk_axi_w_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.awvalid = 1'b0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = '0;
      vif.awburst = '0;
      vif.wvalid = 1'b0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 1'b0;
      vif.bready = 1'b0;
    endfunction

    function void clear();
      epoch++;
      foreach (aw_queue[i]) aw_queue[i].cut = 1;
      foreach (w_queue[i]) w_queue[i].cut = 1;
      foreach (b_queue[i]) b_queue[i].cut = 1;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
    endfunction

    task step();
      @(posedge vif.clk_i);
      #0.1;
    endtask

    task run();
      idle();
      fork
        run_aw();
        run_w();
        run_b();
      join_none
    endtask

    task run_aw();
      fbk_axi_burst b;
      bit           taken;
      int unsigned  own_epoch;
      forever begin
        step();
        if (aw_queue.size() == 0) continue;
        b = aw_queue.pop_front();
        own_epoch = epoch;
        if ($urandom_range(99) < aw_gap_pct) repeat ($urandom_range(5, 1)) step();
        if (abort || epoch != own_epoch) begin
          b.cut = 1;
          continue;
        end
        vif.awid = b.id;
        vif.awaddr = b.addr;
        vif.awlen = b.len;
        vif.awsize = b.size;
        vif.awburst = b.burst;
        vif.awvalid = 1'b1;
        do begin
          @(negedge vif.clk_i);
          taken = vif.awready;
          step();
        end while (!taken && !abort);
        vif.awvalid = 1'b0;
        b.aw_cycle = cycle;
        if (!taken) begin
          b.cut = 1;
          continue;
        end
        w_queue.push_back(b);
        b_queue.push_back(b);
      end
    endtask

    task run_w();
      fbk_axi_burst b;
      bit           taken;
      int unsigned  own_epoch;
      forever begin
        step();
        if (w_queue.size() == 0) continue;
        b = w_queue.pop_front();
        own_epoch = epoch;
        foreach (b.data[i]) begin
          // A gap can outlast a short reset, so the epoch tells that the burst was cut
          repeat (b.gap[i]) step();
          if (abort || epoch != own_epoch) begin
            b.cut = 1;
            break;
          end
          vif.wdata = b.data[i];
          vif.wstrb = b.strb[i];
          vif.wlast = b.last[i];
          vif.wvalid = 1'b1;
          do begin
            @(negedge vif.clk_i);
            taken = vif.wready;
            step();
          end while (!taken && !abort);
          vif.wvalid = 1'b0;
          vif.wlast = 1'b0;
          if (!taken) begin
            b.cut = 1;
            break;
          end
        end
      end
    endtask

    task run_b();
      fbk_axi_burst b;
      step();
      forever begin
        vif.bready = ($urandom_range(99) >= bready_low_pct);
        @(negedge vif.clk_i);
        if (vif.bvalid && vif.bready) begin
          if (b_queue.size() == 0) begin
            check(0, "B response with no burst outstanding");
          end else begin
            b = b_queue.pop_front();
            b.bresp = vif.bresp;
            b.bid = vif.bid;
            b.b_cycle = cycle;
            b.done = 1;
          end
        end
        step();
      end
    endtask

    task write(fbk_axi_burst b);
      int unsigned waited;
      aw_queue.push_back(b);
      waited = 0;
      while (!b.done && !b.cut && waited < timeout) begin
        step();
        waited++;
      end
      check(b.done || b.cut, $sformatf("table burst at %08h gets its B response", b.addr));
    endtask
  endclass

  // Monitors
  class fbk_axis_in_monitor;
    virtual fbk_axis_in_if vif;
    int unsigned beats;
    bit [15:0]   next_seq;
    bit [15:0]   current;
    bit          open;
    longint unsigned tuser_cycle[int];
    longint unsigned tlast_cycle[int];

    function new(virtual fbk_axis_in_if vif);
      this.vif = vif;
    endfunction

    function void sample(fbk_model model, int unsigned cycles_out_of_reset);
      if (!vif.rst_ni) return;
      if (cycles_out_of_reset >= RESET_LATENCY && vif.tready !== 1'b1) check(0, "s_axis_tready high outside reset");
      if (vif.tvalid && vif.tready) begin
        model.axis_beat(vif.tdata, vif.tuser, vif.tlast);
        beats++;

        // PRI sequence numbers as the engine counts them, for latency figures
        if (vif.tuser) begin
          current = next_seq;
          tuser_cycle[current] = cycle;
          next_seq++;
          open = 1;
        end
        if (open && vif.tlast) begin
          tlast_cycle[current] = cycle;
          open = 0;
        end
      end
    endfunction
  endclass

  class fbk_apb_monitor;
    virtual fbk_apb_if vif;

    function new(virtual fbk_apb_if vif);
      this.vif = vif;
    endfunction

    function void sample(fbk_model model);
      bit        pred_err;
      bit [31:0] pred_rdata;
      bit        pred_valid;
      if (!vif.rst_ni) return;
      if (!(vif.psel && vif.penable && vif.pready)) return;
      pred_err = model.apb_access(vif.pwrite, vif.paddr, vif.pwdata, vif.pstrb, vif.prdata, pred_rdata,
                                  pred_valid);
      check(vif.pslverr === pred_err, $sformatf("APB %s %03h data %08h: PSLVERR %0d, model %0d",
                                                vif.pwrite ? "write" : "read", vif.paddr,
                                                vif.pwrite ? vif.pwdata : vif.prdata, vif.pslverr, pred_err));
      if (!vif.pwrite && pred_valid)
        check(vif.prdata === pred_rdata, $sformatf("APB read %03h: %08h, model %08h", vif.paddr, vif.prdata,
                                                   pred_rdata));
    endfunction
  endclass

  class fbk_axi_monitor;
    virtual fbk_axi_w_if vif;
    fbk_axi_burst open[$];
    int unsigned  w_burst;  // index in open of the burst taking W beats

    function new(virtual fbk_axi_w_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      open.delete();
      w_burst = 0;
    endfunction

    function void sample(fbk_model model);
      fbk_axi_burst b;
      bit [1:0]     pred;
      if (!vif.rst_ni) return;

      // address
      if (vif.awvalid && vif.awready) begin
        b = new();
        b.id = vif.awid;
        b.addr = vif.awaddr;
        b.len = vif.awlen;
        b.size = vif.awsize;
        b.burst = vif.awburst;
        open.push_back(b);
      end

      // data, and the model's outcome at the beat that ends the burst
      if (vif.wvalid && vif.wready) begin
        if (w_burst >= open.size()) begin
          check(0, "W beat taken before its AW");
        end else begin
          b = open[w_burst];
          b.data.push_back(vif.wdata);
          b.strb.push_back(vif.wstrb);
          b.last.push_back(vif.wlast);
          if (!b.ended && (vif.wlast || b.data.size() == int'(b.len) + 1)) begin
            b.ended = 1;
            b.end_cycle = cycle;
            b.pred_resp = model.tbl_burst(b.addr, b.len, b.size, b.burst, b.data, b.strb, b.last);
          end
          if (vif.wlast) w_burst++;
        end
      end

      // response
      if (vif.bvalid && vif.bready) begin
        if (w_burst == 0) begin
          check(0, "B response before the burst's WLAST beat");
        end else begin
          b = open.pop_front();
          w_burst--;
          pred = b.pred_resp;
          check(cycle > b.end_cycle, $sformatf("table burst at %08h: B response in cycle %0d, after its end in cycle %0d",
                                               b.addr, cycle, b.end_cycle));
          check(vif.bresp === pred, $sformatf("table burst at %08h len %0d size %0d burst %0d beats %0d: BRESP %0d, model %0d",
                                              b.addr, b.len, b.size, b.burst, b.data.size(), vif.bresp, pred));
          check(vif.bid === b.id, $sformatf("BID %0d, AWID %0d", vif.bid, b.id));
        end
      end
    endfunction
  endclass

  // Output ready, beat capture and dump
  class fbk_axis_out_monitor;
    virtual fbk_axis_out_if vif;
    int unsigned bp_pct;
    bit          hold_low;
    out_beat_t   seen[$];
    longint unsigned beats;
    longint unsigned last_beat_cycle;
    longint unsigned seq_last_cycle[int];
    int unsigned seq_beats[int];
    int unsigned sat_beats;
    int          dump_fd;

    function new(virtual fbk_axis_out_if vif);
      this.vif = vif;
    endfunction

    task run_ready();
      vif.tready = 1'b0;
      forever begin
        @(posedge vif.clk_i);
        #0.1;
        vif.tready = !hold_low && ($urandom_range(99) >= bp_pct);
      end
    endtask

    function void sample();
      out_beat_t beat;
      if (!vif.rst_ni) return;
      if (!(vif.tvalid && vif.tready)) return;
      beat.tdata = vif.tdata;
      beat.tuser = vif.tuser;
      beat.tlast = vif.tlast;
      seen.push_back(beat);
      beats++;
      last_beat_cycle = cycle;
      seq_last_cycle[int'(beat.tuser[18:3])] = cycle;
      seq_beats[int'(beat.tuser[18:3])]++;
      if (beat.tuser[19]) sat_beats++;
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %0d", beat.tuser[2:0], beat.tuser[18:3], beat.tuser[19],
                  beat.tlast, $signed(beat.tdata[31:0]), $signed(beat.tdata[63:32]));
    endfunction
  endclass

  // Output comparison against the model's prediction
  class fbk_scoreboard;
    fbk_model    model;
    fbk_axis_out_monitor out_mon;
    bit          allow_drops;
    int unsigned dropped_pris;
    int unsigned matched_beats;
    int unsigned matched_records;
    int unsigned bin;
    int unsigned expected_sat;
    bit          have_dropped_seq;
    bit [15:0]   last_dropped_seq;

    function new(fbk_model model, fbk_axis_out_monitor out_mon);
      this.model = model;
      this.out_mon = out_mon;
    endfunction

    // True when sequence number a comes before b
    function bit seq_before(bit [15:0] a, bit [15:0] b);
      bit [15:0] d;
      d = b - a;
      return d != 0 && d < 16'h8000;
    endfunction

    // The model removes a dropped PRI's records and counts it
    function bit drop_head();
      bit [15:0] seq;
      seq = seq_of(model.expected[0].tuser);
      if (!have_dropped_seq || seq != last_dropped_seq) dropped_pris++;
      have_dropped_seq = 1;
      last_dropped_seq = seq;
      if (model.drop_head_pri() == 0) begin
        check(0, $sformatf("model refuses to drop PRI %0d", seq));
        return 0;
      end
      return 1;
    endfunction

    function void compare();
      out_beat_t got;
      out_beat_t exp;
      while (out_mon.seen.size() > 0 && model.expected.size() > 0) begin
        got = out_mon.seen[0];
        exp = model.expected[0];
        if (allow_drops && seq_before(seq_of(exp.tuser), seq_of(got.tuser))) begin
          if (drop_head()) continue;
          allow_drops = 0;
        end
        void'(out_mon.seen.pop_front());
        void'(model.expected.pop_front());
        check(got.tdata === exp.tdata && got.tuser === exp.tuser && got.tlast === exp.tlast,
              $sformatf("output bin %0d: got %s, expected %s", bin, beat_str(got.tdata, got.tuser, got.tlast),
                        beat_str(exp.tdata, exp.tuser, exp.tlast)));
        if (exp.tuser[19]) expected_sat++;
        matched_beats++;
        bin++;
        if (got.tlast) begin
          matched_records++;
          bin = 0;
        end
      end
    endfunction

    // Left-over predictions are dropped PRIs only when drops are allowed
    function void flush_drops();
      compare();
      if (allow_drops) while (model.expected.size() > 0) if (!drop_head()) break;
    endfunction

    function void final_check();
      flush_drops();
      check(model.expected.size() == 0, $sformatf("%0d predicted output beats never came, first %s",
                                                   model.expected.size(), model.expected.size() ?
                                                   beat_str(model.expected[0].tdata, model.expected[0].tuser,
                                                            model.expected[0].tlast) : ""));
      check(out_mon.seen.size() == 0, $sformatf("%0d output beats were not predicted, first %s",
                                                out_mon.seen.size(), out_mon.seen.size() ?
                                                beat_str(out_mon.seen[0].tdata, out_mon.seen[0].tuser,
                                                         out_mon.seen[0].tlast) : ""));
    endfunction
  endclass

  // Environment
  class fbk_env;
    virtual fbk_sys_if      sys;
    virtual fbk_axis_in_if  in_vif;
    virtual fbk_axis_out_if out_vif;
    virtual fbk_apb_if      apb_vif;
    virtual fbk_axi_w_if    axi_vif;
    fbk_model               model;
    fbk_axis_in_driver      in_drv;
    fbk_apb_driver          apb_drv;
    fbk_axi_driver          axi_drv;
    fbk_axis_in_monitor     in_mon;
    fbk_apb_monitor         apb_mon;
    fbk_axi_monitor         axi_mon;
    fbk_axis_out_monitor    out_mon;
    fbk_scoreboard          sb;
    longint unsigned        watchdog;
    int unsigned            cycles_out_of_reset;
    bit                     irq_last;
    longint unsigned        irq_rises[$];

    function new(virtual fbk_sys_if sys, virtual fbk_axis_in_if in_vif, virtual fbk_axis_out_if out_vif,
                 virtual fbk_apb_if apb_vif, virtual fbk_axi_w_if axi_vif);
      this.sys = sys;
      this.in_vif = in_vif;
      this.out_vif = out_vif;
      this.apb_vif = apb_vif;
      this.axi_vif = axi_vif;
      model = new();
      in_drv = new(in_vif);
      apb_drv = new(apb_vif);
      axi_drv = new(axi_vif);
      in_mon = new(in_vif);
      apb_mon = new(apb_vif);
      axi_mon = new(axi_vif);
      out_mon = new(out_vif);
      sb = new(model, out_mon);
    endfunction

    task start();
      fork
        count_cycles();
        monitor();
        apb_drv.run();
        in_drv.run();
        axi_drv.run();
        out_mon.run_ready();
      join_none
    endtask

    task count_cycles();
      forever begin
        @(posedge sys.clk_i);
        cycle++;
        if (sys.rst_ni) cycles_out_of_reset++;
        else cycles_out_of_reset = 0;
      end
    endtask

    // Every port is sampled mid-cycle and handed to the model in one fixed order, so that events of one
    // clock edge reach the model as the design orders them: irq_o, which shows the state the cycle
    // started with, then input beat, table response and register access.
    task monitor();
      forever begin
        @(negedge sys.clk_i);
        model.cycle_start();
        check_reset_outputs();
        sample_irq();
        in_mon.sample(model, cycles_out_of_reset);
        axi_mon.sample(model);
        apb_mon.sample(model);
        out_mon.sample();
        sb.compare();
        if (cycle > watchdog) begin
          check(0, $sformatf("watchdog: test still running after %0d cycles", watchdog));
          sb.final_check();
          finish();
        end
      end
    endtask

    // irq_o for the model, and the cycles at which it rose. Kept in the environment rather than in a
    // monitor object, because one more object would change the random streams of every seed.
    function void sample_irq();
      if (!sys.rst_ni || cycles_out_of_reset < RESET_LATENCY) begin
        irq_last = 0;
        return;
      end
      model.irq_sample(sys.irq);
      if (sys.irq && !irq_last) irq_rises.push_back(cycle);
      irq_last = sys.irq;
    endfunction

    // Outputs held low in reset and until the reset latency has passed
    function void check_reset_outputs();
      if (sys.rst_ni && cycles_out_of_reset >= RESET_LATENCY) return;
      if (in_vif.tready !== 1'b0) check(0, "s_axis_tready low in reset");
      if (out_vif.tvalid !== 1'b0) check(0, "m_axis_tvalid low in reset");
      if (apb_vif.pready !== 1'b0 || apb_vif.pslverr !== 1'b0) check(0, "pready and pslverr low in reset");
      if (axi_vif.awready !== 1'b0 || axi_vif.wready !== 1'b0) check(0, "awready and wready low in reset");
      if (axi_vif.bvalid !== 1'b0) check(0, "bvalid low in reset");
      if (sys.irq !== 1'b0) check(0, "irq_o low in reset");
    endfunction

    // Block reset, held for a few cycles and released between clock edges. The stream and table masters
    // are reset with the block. Returns on the given clock edge after the release, so that a caller can
    // start a transfer in the first cycle after the release with settle = RESET_LATENCY.
    task reset(int unsigned cycles = 0, int unsigned settle = 0);
      if (cycles == 0) cycles = $urandom_range(8, 3);
      if (settle == 0) settle = $urandom_range(RESET_LATENCY + 2, RESET_LATENCY);
      sys.rst_ni = 1'b0;
      in_drv.abort = 1;
      axi_drv.abort = 1;
      in_drv.idle();
      axi_drv.idle();
      model.reset();
      in_mon.next_seq = 0;
      in_mon.open = 0;
      in_drv.clear();
      axi_drv.clear();
      axi_mon.clear();
      out_mon.seen.delete();
      sb.bin = 0;
      repeat (cycles) @(posedge sys.clk_i);
      #0.5;
      in_drv.clear();
      axi_drv.clear();
      in_drv.abort = 0;
      axi_drv.abort = 0;
      sys.rst_ni = 1'b1;
      repeat (settle) @(posedge sys.clk_i);
    endtask

    function void finish();
      info("test ends");
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      if (out_mon.dump_fd != 0) $fclose(out_mon.dump_fd);
      if (checks_failed > 0) $error("%0d checks failed", checks_failed);
      $finish;
    endfunction
  endclass

  // Test base and helpers
  class fbk_test;
    fbk_env      env;
    fbk_stim     stim;
    int unsigned default_gap_pct = 10;
    bit [15:0]   gain_values[$];

    function new(fbk_env env, longint unsigned watchdog = 5_000_000);
      this.env = env;
      stim = new();
      if (env.watchdog == 0) env.watchdog = watchdog;
    endfunction

    virtual task body();
    endtask

    task run();
      env.start();
      env.reset();
      body();
      env.sb.final_check();
      env.finish();
    endtask

    task wait_cycles(int unsigned n);
      repeat (n) @(posedge env.sys.clk_i);
    endtask

    // Registers
    task write_reg(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      env.apb_drv.access(1'b1, addr, data, strb, rdata, err);
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit err;
      write_reg(addr, data, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      env.apb_drv.access(1'b0, addr, '0, 4'h0, data, err);
    endtask

    function int unsigned slot_state(bit [31:0] status, int unsigned slot);
      return slot ? status[8:6] : status[5:3];
    endfunction

    task read_status(output bit [31:0] status);
      read(REG_STATUS, status);
    endtask

    // Polls STATUS, which also tells the model of slot transitions it cannot time
    task wait_slot(int unsigned slot, int unsigned state, int unsigned timeout = 2000000);
      bit [31:0]       status;
      longint unsigned start;
      start = cycle;
      forever begin
        read_status(status);
        if (slot_state(status, slot) == state) break;
        if (cycle - start > timeout) begin
          check(0, $sformatf("slot %0d reaches state %0d, STATUS %08h", slot, state, status));
          break;
        end
        wait_cycles(32);
      end
    endtask

    task shadow_slot(output int unsigned slot);
      bit [31:0] status;
      read_status(status);
      slot = status[9];
    endtask

    task wait_shadow_free();
      int unsigned slot;
      shadow_slot(slot);
      wait_slot(slot, SLOT_FREE);
    endtask

    task command(int unsigned bit_index, output bit err);
      write_reg(REG_CMD, 32'd1 << bit_index, err);
    endtask

    task expect_cause(cause_e cause);
      bit [31:0] data;
      read(REG_CAUSE, data);
      check(data[3:0] == cause, $sformatf("CAUSE %0d, expected %0d", data[3:0], cause));
    endtask

    task write_regset(fbk_cfg cfg);
      write(REG_SH_M, cfg.m);
      write(REG_SH_NREC, cfg.n_rec);
      write(REG_SH_MODE, {30'd0, cfg.zmf, cfg.real_mode});
      write(REG_SH_CHMASK, cfg.ch_mask);
      write(REG_SH_GATE_ST, cfg.gate_start);
      write(REG_SH_GATE_LEN, cfg.gate_len);
      write(REG_SH_PRI_CYC, cfg.pri_cycles);
    endtask

    task write_sizes(fbk_cfg cfg);
      write(REG_SH_NFFT, cfg.nfft_log2);
      write(REG_SH_U, cfg.u_log2);
      write(REG_SH_LU, cfg.l_u);
    endtask

    // Table bursts
    function fbk_axi_burst table_burst(bit [31:0] base, bit [63:0] data[$], int unsigned first_beat,
                                       int unsigned beats);
      fbk_axi_burst b;
      bit [63:0]    part[$];
      b = new();
      b.id = $urandom_range(15);
      b.addr = base + first_beat * 8;
      for (int unsigned i = 0; i < beats; i++) part.push_back(data[first_beat+i]);
      b.add_beats(part, 20);
      return b;
    endfunction

    function fbk_axi_burst replica_burst(fbk_replica replica, int unsigned first_beat, int unsigned beats);
      bit [63:0] data[$];
      for (int unsigned i = 0; i < first_beat + beats; i++) data.push_back(replica.beat(i));
      return table_burst(32'h0, data, first_beat, beats);
    endfunction

    // Beats [first, last) in bursts of random length that never cross 4 KB
    task load_table(bit [31:0] base, bit [63:0] data[$], int unsigned first, int unsigned last,
                    bit expect_ok = 1);
      fbk_axi_burst b;
      int unsigned  beat;
      int unsigned  beats;
      int unsigned  to_page;
      beat = first;
      while (beat < last) begin
        beats = $urandom_range(256, 1);
        if ($urandom_range(3) == 0) beats = $urandom_range(8, 1);
        to_page = 512 - (beat % 512);
        if (beats > to_page) beats = to_page;
        if (beats > last - beat) beats = last - beat;
        b = table_burst(base, data, beat, beats);
        env.axi_drv.write(b);
        if (expect_ok) check(b.bresp == RESP_OKAY, $sformatf("table burst at %08h gets OKAY", b.addr));
        beat += beats;
      end
    endtask

    task load_replica_range(fbk_replica replica, int unsigned first, int unsigned last, bit expect_ok = 1);
      bit [63:0] data[$];
      for (int unsigned i = 0; i < last; i++) data.push_back(replica.beat(i));
      load_table(32'h0, data, first, last, expect_ok);
    endtask

    task load_replica(fbk_replica replica);
      load_replica_range(replica, 0, (replica.length() + 1) / 2);
    endtask

    // Random gains, a quarter of them exactly one, four entries to a beat,
    // unless a case gave its own table
    task load_gain(int unsigned entries);
      bit [63:0] data[$];
      bit [63:0] beat;
      for (int b = 0; b < (entries + 3) / 4; b++) begin
        for (int e = 0; e < 4; e++) begin
          if (gain_values.size() > 0) beat[16*e+:16] = (4 * b + e < gain_values.size()) ? gain_values[4*b+e] : GAIN_UNITY;
          else beat[16*e+:16] = ($urandom_range(3) == 0) ? GAIN_UNITY : $urandom_range(65535);
        end
        data.push_back(beat);
      end
      load_table(GAIN_BASE, data, 0, data.size());
    endtask

    // Sizes and replica into the shadow slot, commit and wait for READY
    task setup_wave(fbk_cfg cfg, fbk_replica replica, bit expect_ok = 1);
      int unsigned slot;
      bit          err;
      wait_shadow_free();
      shadow_slot(slot);
      write_sizes(cfg);
      write_regset(cfg);
      load_replica(replica);
      if (cfg.gain_entries() > 0) load_gain(cfg.gain_entries());
      command(CMD_WAVE_COMMIT, err);
      if (!expect_ok) return;
      check(cfg.legal(), $sformatf("test configuration %s is legal", cfg.sprint()));
      check(!err, $sformatf("waveform commit of %s accepted", cfg.sprint()));
      if (err) return;
      wait_slot(slot, SLOT_READY);
      info($sformatf("slot %0d ready with %s", slot, cfg.sprint()));
    endtask

    // PRIs at the compute budget, which already allows for 5% output backpressure, and proportionally
    // longer under more
    function int unsigned spacing_for(fbk_cfg cfg, int unsigned bp_pct);
      if (bp_pct <= 5) return cfg.budget();
      return cfg.budget() * 95 / (100 - bp_pct) + 1;
    endfunction

    task send_pri(fbk_pri pri);
      env.in_drv.pending.push_back(pri);
    endtask

    task send_pris(fbk_cfg cfg, int unsigned count, int unsigned spacing, int unsigned extra_beats = 0);
      stim.gap_pct = default_gap_pct;
      repeat (count) send_pri(stim.make_pri(cfg.n_rec + extra_beats, spacing));
    endtask

    task wait_input_done();
      while (!env.in_drv.idle_now()) wait_cycles(1);
    endtask

    // Input sent, every prediction met and the output quiet for a while
    task drain(int unsigned quiet = 3000, int unsigned timeout = 4000000);
      longint unsigned start;
      wait_input_done();
      start = cycle;
      forever begin
        wait_cycles(64);
        if (env.model.expected.size() == 0 && env.out_mon.seen.size() == 0 &&
            cycle - env.out_mon.last_beat_cycle > quiet && cycle - env.in_drv.last_start > quiet)
          break;
        if (env.sb.allow_drops && env.out_mon.seen.size() == 0 && cycle - env.out_mon.last_beat_cycle > quiet &&
            cycle - env.in_drv.last_start > quiet)
          break;
        if (cycle - start > timeout) begin
          check(0, $sformatf("output drains within %0d cycles, %0d beats still predicted", timeout,
                             env.model.expected.size()));
          break;
        end
      end
    endtask

    // Counters, with the model checking every value it can predict
    task read_counters(output bit [31:0] value[9]);
      bit [11:0] addr[9] = '{REG_CNT_OVERRUN, REG_CNT_INACT, REG_CNT_FRAMING, REG_CNT_SHORT, REG_CNT_SAT,
                             REG_CNT_REFUSED, REG_CNT_WLAST, REG_CNT_RECORDS, REG_PRI_SEQ};
      foreach (addr[i]) read(addr[i], value[i]);
      info($sformatf("counters: overrun %0d inact %0d framing %0d short %0d sat %0d refused %0d wlast %0d records %0d seq %0d",
                     value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7], value[8]));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      read(addr, data);
      check(data == value, $sformatf("%s: read %0d, expected %0d", what, data, value));
    endtask

    task random_cfg(fbk_cfg cfg, int unsigned want_log2, bit want_zmf, int unsigned max_l_u = 0);
      if (max_l_u == 0) max_l_u = 1 << want_log2;
      if (!cfg.randomize() with {
            nfft_log2 == want_log2;
            u_log2 == 0;
            zmf == want_zmf;
            ch_mask == 8'hFF;
            l_u <= max_l_u;
          })
        $fatal(1, "no legal configuration for N_fft %0d", 1 << want_log2);
      check(cfg.legal(), $sformatf("random configuration %s is legal", cfg.sprint()));
    endtask

    function fbk_replica random_replica(int unsigned l_u);
      fbk_replica r;
      r = new();
      case ($urandom_range(2))
        0: r.make_random(l_u, $urandom_range(32767, 1));
        1: r.make_chirp(l_u, real'($urandom_range(32767, 256)), uniform01(), $urandom_range(l_u / 4));
        default: r.make_random(l_u, 1 << $urandom_range(14));
      endcase
      return r;
    endfunction

    // One configuration, a few PRIs of mixed data, all compared bit for bit
    task run_config(fbk_cfg cfg, fbk_replica replica, int unsigned num_pri, int unsigned bp_pct = 0);
      int unsigned spacing;
      spacing = spacing_for(cfg, bp_pct);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      env.out_mon.bp_pct = bp_pct;
      stim.randomize_mix(replica, cfg.n_rec);
      repeat (num_pri) send_pris(cfg, 1, spacing, ($urandom_range(3) == 0) ? $urandom_range(4, 1) : 0);
      drain();
    endtask

    task expect_no_overrun();
      expect_reg(REG_CNT_OVERRUN, 0, "CNT_OVERRUN");
    endtask

    // One random configuration at U = 1 for each N_fft from 2^first_log2 to 2^last_log2, with fewer
    // PRIs from N_fft 2,048 up
    task sweep_sizes(string name, int unsigned first_log2, int unsigned last_log2, bit zmf, int unsigned num_pri,
                     int unsigned num_pri_large);
      fbk_cfg     cfg;
      fbk_replica replica;
      for (int unsigned n = first_log2; n <= last_log2; n++) begin
        cfg = new();
        random_cfg(cfg, n, zmf);
        replica = random_replica(cfg.l_u);
        info($sformatf("%s: %s", name, cfg.sprint()));
        run_config(cfg, replica, (n >= 11) ? num_pri_large : num_pri);
      end
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_mf_sizes extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      sweep_sizes("mf_sizes", 8, 12, 0, 3, 2);
    endtask
  endclass

  class fbk_test_dc_nyquist extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    function void levels(gen_kind_e kind);
      int level[8] = '{0, 1, -1, 32767, -32768, 1000, -12345, 0};
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = kind;
        stim.gen[c].level_i = level[c];
        stim.gen[c].level_q = (c == 7) ? 32767 : level[(c + 3) % 8];
      end
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned spacing;
      cfg = new();
      random_cfg(cfg, 10, 0, 300);
      replica = random_replica(cfg.l_u);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      levels(GEN_DC);
      send_pris(cfg, 2, spacing);
      levels(GEN_NYQUIST);
      send_pris(cfg, 2, spacing);
      drain();
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_m_limits extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg     cfg;
      fbk_replica replica;
      bit         err;

      // M = 0 and N_rec = N_fft, no fill
      cfg = new();
      cfg.set(9, 0, $urandom_range(512, 1), 0, 512);
      replica = random_replica(cfg.l_u);
      run_config(cfg, replica, 2);

      // M = 0 and N_rec < N_fft
      cfg = new();
      cfg.set(10, 0, 1, 0, 700);
      cfg.l_u = $urandom_range(325, 1);
      cfg.set(10, 0, cfg.l_u, 0, 700);
      check(cfg.legal(), "M = 0, N_rec < N_fft is legal");
      replica = random_replica(cfg.l_u);
      run_config(cfg, replica, 2);

      // Largest M: one bin per record
      cfg = new();
      cfg.set(12, 0, 2, 4095, 4096);
      check(cfg.legal(), "M = 4095 is legal");
      replica = random_replica(cfg.l_u);
      run_config(cfg, replica, 2);

      cfg = new();
      cfg.set(8, 0, 2, 199, 200);
      check(cfg.legal(), "M = N_rec - 1 is legal");
      replica = random_replica(cfg.l_u);
      run_config(cfg, replica, 2);

      // One past the limit is refused
      cfg.set(8, 0, 2, 200, 200);
      write_regset(cfg);
      command(CMD_REG_COMMIT, err);
      check(err, "register commit with M = N_rec refused");
      expect_cause(CAUSE_RANGE);
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_fullscale_tone extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned spacing;
      real         freq[NUM_CH];
      bit [31:0]   sat;
      cfg = new();
      random_cfg(cfg, 11, 0, 1024);
      foreach (freq[c]) freq[c] = real'($urandom_range(2047)) / 2048.0 + ((c % 2) ? 0.37 / 2048.0 : 0.0);

      // The replica matches channel 0's tone for the largest gain
      replica = new();
      replica.make_tone(cfg.l_u, 32767.0, freq[0]);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      foreach (stim.gen[c]) begin
        stim.gen[c] = new();
        stim.gen[c].kind = GEN_TONE;
        stim.gen[c].amp = 32767.0;
        stim.gen[c].freq = freq[c];
        stim.gen[c].phase = 0.0;
      end
      send_pris(cfg, 3, spacing);
      drain();
      info($sformatf("fullscale_tone: %0d saturated bins seen, %0d predicted", env.out_mon.sat_beats,
                     env.sb.expected_sat));
      read(REG_CNT_SAT, sat);
      check(sat == env.out_mon.sat_beats, $sformatf("CNT_SAT %0d, saturated bins seen %0d", sat,
                                                    env.out_mon.sat_beats));
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_zmf_window extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      sweep_sizes("zmf_window", 8, 10, 1, 2, 2);
    endtask
  endclass

  class fbk_test_overrun extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit [31:0]   value[9];
      bit [31:0]   irq;
      int unsigned num_pri = 8;
      int unsigned spacing;

      // PRI_CYCLES passes the budget, but the PRIs come far faster than it promises
      cfg = new();
      cfg.set(12, 0, 64, 0, 4096);
      spacing = cfg.n_rec + 100;
      cfg.pri_cycles = cfg.budget();
      replica = random_replica(cfg.l_u);
      setup_wave(cfg, replica);
      write(REG_IRQ_ENABLE, 32'd1 << IRQ_DROP_OVERRUN);
      env.sb.allow_drops = 1;
      stim.randomize_mix(replica, cfg.n_rec);
      default_gap_pct = 0;
      send_pris(cfg, num_pri, spacing);
      drain(.quiet(30000));
      env.sb.flush_drops();
      read_counters(value);
      info($sformatf("overrun: %0d PRIs missing at the output, %0d records compared", env.sb.dropped_pris,
                     env.sb.matched_records));
      check(value[0] > 0, "PRIs dropped for lack of a bank");
      check(value[0] == env.sb.dropped_pris, $sformatf("CNT_OVERRUN %0d equals PRIs missing at the output %0d",
                                                      value[0], env.sb.dropped_pris));
      check(env.sb.matched_records == 8 * (num_pri - value[0]), "every accepted PRI has all its records");
      check(value[8] == num_pri, "PRI_SEQ counts dropped PRIs");
      read(REG_IRQ_STATUS, irq);
      check(irq[IRQ_DROP_OVERRUN], "IRQ_STATUS DROP_OVERRUN set");
      wait_cycles(2);
      check(env.sys.irq === 1'b1, "irq_o high with DROP_OVERRUN enabled");
      write(REG_IRQ_STATUS, 32'd1 << IRQ_DROP_OVERRUN);
      wait_cycles(2);
      check(env.sys.irq === 1'b0, "irq_o low after DROP_OVERRUN cleared");
    endtask
  endclass

  class fbk_test_framing extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      fbk_pri      pri;
      bit [31:0]   value[9];
      bit [31:0]   irq;
      int unsigned spacing;
      cfg = new();
      cfg.set(9, 0, 20, 10, 300);
      replica = random_replica(cfg.l_u);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      stim.randomize_mix(replica, cfg.n_rec);

      // Normal PRI
      send_pri(stim.make_pri(cfg.n_rec, spacing));

      // Open PRI closed by the next TUSER: short and framing
      send_pri(stim.make_pri(100, spacing, 1, 0));
      send_pri(stim.make_pri(cfg.n_rec, spacing));

      // One beat outside a PRI: framing
      pri = stim.make_pri(1, 0, 0, 0);
      send_pri(pri);

      // TUSER and TLAST on one beat: short
      send_pri(stim.make_pri(1, spacing));

      // Beats past N_rec, not counted
      send_pri(stim.make_pri(cfg.n_rec + 20, spacing));

      // Short PRI
      send_pri(stim.make_pri(50, spacing));
      drain();
      read_counters(value);
      check(value[2] == 2, $sformatf("CNT_FRAMING %0d, expected 2", value[2]));
      check(value[3] == 3, $sformatf("CNT_SHORT %0d, expected 3", value[3]));
      check(value[8] == 6, $sformatf("PRI_SEQ %0d, expected 6", value[8]));
      check(env.sb.matched_records == 6 * 8, $sformatf("records %0d, expected 48", env.sb.matched_records));
      read(REG_IRQ_STATUS, irq);
      check(irq[IRQ_FRAMING] && irq[IRQ_SHORT_PRI], $sformatf("IRQ_STATUS %03h has FRAMING and SHORT_PRI", irq));
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_backpressure extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned spacing;
      cfg = new();
      random_cfg(cfg, 10, 0);
      replica = random_replica(cfg.l_u);
      spacing = spacing_for(cfg, 50);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      stim.randomize_mix(replica, cfg.n_rec);
      env.out_mon.bp_pct = 5;
      send_pris(cfg, 4, spacing_for(cfg, 5));
      drain();
      env.out_mon.bp_pct = 50;
      send_pris(cfg, 4, spacing);
      drain();
      check(env.sb.matched_records == 64, $sformatf("records %0d, expected 64", env.sb.matched_records));
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_stall_pri extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      int unsigned spacing;
      longint unsigned start;
      cfg = new();
      random_cfg(cfg, 10, 0, 400);
      replica = random_replica(cfg.l_u);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      setup_wave(cfg, replica);
      stim.randomize_mix(replica, cfg.n_rec);
      send_pris(cfg, 1, spacing);

      // Stall from the first output bin until well after the next PRI has arrived
      start = cycle;
      while (env.out_mon.beats == 0 && cycle - start < 500000) wait_cycles(1);
      check(env.out_mon.beats > 0, "first PRI reaches the output");
      env.out_mon.hold_low = 1;
      info("stall_pri: TREADY held low");
      send_pris(cfg, 1, cfg.n_rec + 100);
      wait_input_done();
      wait_cycles(6000);
      env.out_mon.hold_low = 0;
      info("stall_pri: TREADY released");
      drain();
      send_pris(cfg, 2, spacing);
      drain();
      check(env.sb.matched_records == 32, $sformatf("records %0d, expected 32", env.sb.matched_records));
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_commit_rules extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task refused_burst(bit [31:0] addr, int unsigned beats, bit [2:0] size, bit [1:0] burst, string what);
      fbk_axi_burst b;
      bit [63:0]    data[$];
      b = new();
      b.id = $urandom_range(15);
      b.addr = addr;
      b.size = size;
      b.burst = burst;
      repeat (beats) data.push_back({$urandom, $urandom});
      b.add_beats(data, 20);
      env.axi_drv.write(b);
      check(b.bresp == RESP_SLVERR, $sformatf("%s: BRESP %0d", what, b.bresp));
    endtask

    // WLAST one beat early or late against AWLEN
    task wlast_burst(bit late);
      fbk_axi_burst b;
      bit [63:0]    data[$];
      b = new();
      b.addr = 0;
      repeat (6) data.push_back({$urandom, $urandom});
      b.add_beats(data, 0);
      b.len = late ? 4 : 6;
      env.axi_drv.write(b);
      check(b.bresp == RESP_SLVERR, $sformatf("WLAST %s: BRESP %0d", late ? "late" : "early", b.bresp));
    endtask

    task body();
      fbk_cfg      cfg;
      fbk_cfg      cfg_b;
      fbk_replica  replica;
      fbk_replica  replica_b;
      fbk_replica  zero;
      bit          err;
      bit [31:0]   value[9];
      bit [31:0]   data;
      int unsigned spacing;
      int unsigned refused;
      fbk_axi_burst b;
      fbk_axi_burst b_next;
      longint unsigned done_cycle;

      cfg = new();
      cfg.set(9, 0, 40, 8, 400);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      replica = random_replica(cfg.l_u);

      info("commit_rules: accesses refused by the register file");
      write_reg(REG_ID, 32'h1234_5678, err);
      check(err, "write to ID refused");
      write_reg(12'h3FC, 32'h1, err);
      check(err, "write to an unmapped offset refused");
      env.apb_drv.access(1'b0, 12'h0E0, '0, 4'h0, data, err);
      check(err, "read of an unmapped offset refused");
      write_reg(REG_SH_M, 32'd7, err, 4'b0011);
      check(err, "write with partial strobes refused");
      expect_reg(REG_SH_M, 0, "SH_M after a refused partial write");
      write_reg(REG_CMD, 32'd3, err);
      check(err, "command with two bits refused");
      refused = 5;

      info("commit_rules: register commit with nothing active");
      write_regset(cfg);
      command(CMD_REG_COMMIT, err);
      check(err, "register commit with nothing active refused");
      expect_cause(CAUSE_NO_ACTIVE);

      info("commit_rules: waveform commit without a replica, then with part of it");
      write_sizes(cfg);
      command(CMD_WAVE_COMMIT, err);
      check(err, "waveform commit without a replica refused");
      expect_cause(CAUSE_NOT_LOADED);
      load_replica_range(replica, 0, 10);
      command(CMD_WAVE_COMMIT, err);
      check(err, "waveform commit with 20 of 40 samples refused");
      expect_cause(CAUSE_NOT_LOADED);

      info("commit_rules: table bursts refused whole");
      refused_burst(32'h0000_0000, 4, 3'd2, BURST_INCR, "AWSIZE 2");
      refused_burst(32'h0000_0000, 4, 3'd3, BURST_FIXED, "FIXED burst");
      refused_burst(32'h0000_0000, 4, 3'd3, BURST_WRAP, "WRAP burst");
      refused_burst(32'h0000_0004, 4, 3'd3, BURST_INCR, "unaligned AWADDR");
      refused_burst(REPLICA_BYTES - 24, 4, 3'd3, BURST_INCR, "burst past the replica's end");
      refused_burst(32'h0002_0000, 2, 3'd3, BURST_INCR, "address bit 17");
      refused += 6;

      info("commit_rules: WLAST out of step clears the loaded length");
      load_replica(replica);
      wlast_burst(0);
      wlast_burst(1);
      command(CMD_WAVE_COMMIT, err);
      check(err, "waveform commit after WLAST errors refused");
      expect_cause(CAUSE_NOT_LOADED);
      expect_reg(REG_CNT_WLAST, 2, "CNT_WLAST");

      info("commit_rules: zero energy: accepted at COMMIT, then the slot returns to FREE");
      zero = new();
      zero.make_const(cfg.l_u, 0, 0);
      load_replica(zero);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit of a zero replica accepted at first");
      wait_slot(0, SLOT_FREE);
      expect_cause(CAUSE_ZERO_ENERGY);
      read(REG_IRQ_STATUS, data);
      check(data[IRQ_COMMIT_REFUSE], "COMMIT_REFUSED interrupt after ZERO_ENERGY");

      info("commit_rules: a good commit, then the rules while it is pending");
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit accepted");
      write_reg(REG_SH_NFFT, 10, err);
      check(err, "SH_NFFT write refused while the shadow slot is busy");
      write_reg(REG_SH_LU, 30, err);
      check(err, "SH_LU write refused while the shadow slot is busy");
      refused += 2;
      command(CMD_WAVE_COMMIT, err);
      check(err, "second waveform commit refused");
      wait_slot(0, SLOT_READY);
      refused_burst(32'h0000_0000, 2, 3'd3, BURST_INCR, "burst to a READY slot");
      refused++;

      info("commit_rules: first PRI makes slot 0 active");
      stim.randomize_mix(replica, cfg.n_rec);
      send_pris(cfg, 1, spacing);
      drain();
      expect_reg(REG_ACT_M, cfg.m, "ACT_M after the first PRI");

      info("commit_rules: register commit: later shadow writes do not change the pending set");
      write(REG_SH_M, 20);
      write(REG_SH_CHMASK, 8'h5A);
      command(CMD_REG_COMMIT, err);
      check(!err, "register commit accepted");
      write(REG_SH_M, 30);
      write(REG_SH_CHMASK, 8'h01);
      expect_reg(REG_ACT_M, cfg.m, "ACT_M before the next PRI");
      command(CMD_REG_COMMIT, err);
      check(err, "register commit while pending refused");
      expect_cause(CAUSE_PENDING);
      send_pris(cfg, 1, spacing);
      drain();
      expect_reg(REG_ACT_M, 20, "ACT_M after the next PRI");
      expect_reg(REG_ACT_CHMASK, 8'h5A, "ACT_CHMASK after the next PRI");
      check(env.sb.matched_records == 12, $sformatf("records %0d, expected 8 and 4", env.sb.matched_records));

      info("commit_rules: ABORT drops the pending set");
      write(REG_SH_M, 5);
      command(CMD_REG_COMMIT, err);
      check(!err, "register commit accepted");
      command(CMD_ABORT, err);
      check(!err, "ABORT accepted");
      send_pris(cfg, 1, spacing);
      drain();
      expect_reg(REG_ACT_M, 20, "ACT_M after an aborted commit");

      info("commit_rules: a commit waits for the table burst in flight, and a new burst waits for the commit");
      b = replica_burst(replica, 0, 16);
      foreach (b.gap[i]) b.gap[i] = 4;
      env.axi_drv.aw_queue.push_back(b);
      while (b.aw_cycle == 0 && !b.cut) wait_cycles(1);
      b_next = replica_burst(replica, 16, 4);
      fork
        command(CMD_REG_COMMIT, err);
        begin
          wait_cycles(2);
          env.axi_drv.write(b_next);
        end
      join_any
      done_cycle = env.apb_drv.done_cycle;
      check(!err, "register commit during a table burst accepted");
      check(b.done && b.bresp == RESP_OKAY, "the burst in flight ended before the commit completed");
      while (!b_next.done && !b_next.cut) wait_cycles(1);
      check(b_next.aw_cycle >= done_cycle, $sformatf("burst started during the commit waits for it, AW at %0d, commit done at %0d",
                                                      b_next.aw_cycle, done_cycle));
      send_pris(cfg, 1, spacing);
      drain();

      info("commit_rules: hole: bursts refused while slot 1 is READY, ABORT frees it, the later bursts land");
      cfg_b = new();
      cfg_b.set(9, 0, 64, 20, 400);
      cfg_b.pri_cycles = spacing;
      replica_b = random_replica(cfg_b.l_u);
      setup_wave(cfg_b, replica_b);
      replica = random_replica(64);
      refused_burst(32'h0000_0000, 8, 3'd3, BURST_INCR, "first part of a replica while the slot is READY");
      write_reg(REG_SH_LU, 64, err);
      check(err, "SH_LU write refused while the shadow slot is READY");
      refused += 2;
      command(CMD_ABORT, err);
      check(!err, "ABORT of a READY slot accepted");
      wait_slot(1, SLOT_FREE);
      load_replica_range(replica, 8, 32);
      write(REG_SH_NFFT, 9);
      write(REG_SH_U, 0);
      write(REG_SH_LU, 64);
      command(CMD_WAVE_COMMIT, err);
      check(err, "waveform commit of a replica with a hole refused");
      expect_cause(CAUSE_NOT_LOADED);

      info("commit_rules: the same slot loaded whole works");
      load_replica(replica);
      command(CMD_WAVE_COMMIT, err);
      check(!err, "waveform commit after the hole is filled accepted");
      wait_slot(1, SLOT_READY);
      send_pris(cfg, 2, spacing);
      drain();

      info("commit_rules: ZMF without its gain table, then a PRI_CYCLES below the budget");
      write(REG_SH_MODE, 32'd2);
      command(CMD_REG_COMMIT, err);
      check(err, "ZMF register commit with U*M above the gain table length refused");
      expect_cause(CAUSE_GAIN_LEN);
      write(REG_SH_MODE, 32'd0);
      write(REG_SH_PRI_CYC, cfg.budget() / 2);
      command(CMD_REG_COMMIT, err);
      check(err, "register commit with PRI_CYCLES below the budget refused");
      expect_cause(CAUSE_BUDGET);

      read_counters(value);
      check(value[5] >= refused, $sformatf("CNT_REFUSED %0d counts at least %0d refusals", value[5], refused));
      check(value[6] == 2, "CNT_WLAST counts two bursts");
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_no_active extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    task body();
      fbk_cfg      cfg;
      fbk_replica  replica;
      bit [31:0]   value[9];
      bit [31:0]   irq;
      int unsigned spacing;
      cfg = new();
      random_cfg(cfg, 9, 0);
      spacing = spacing_for(cfg, 0);
      cfg.pri_cycles = spacing;
      replica = random_replica(cfg.l_u);
      stim.randomize_mix(replica, cfg.n_rec);
      send_pris(cfg, 3, cfg.n_rec + 50);
      wait_input_done();
      wait_cycles(2000);
      check(env.out_mon.beats == 0, "no output before a commit");
      read_counters(value);
      check(value[1] == 3, $sformatf("CNT_INACT %0d, expected 3", value[1]));
      check(value[8] == 3, $sformatf("PRI_SEQ %0d, expected 3", value[8]));
      read(REG_IRQ_STATUS, irq);
      check(irq[IRQ_DROP_INACTIVE], "IRQ_STATUS DROP_INACTIVE set");
      setup_wave(cfg, replica);
      send_pris(cfg, 2, spacing);
      drain();
      check(env.sb.matched_records == 16, $sformatf("records %0d, expected 16", env.sb.matched_records));
      expect_no_overrun();
    endtask
  endclass

  class fbk_test_reset_traffic extends fbk_test;
    function new(fbk_env env);
      super.new(env);
    endfunction

    // A beat, a burst and an APB setup phase in the first cycle after the synchronized release
    task first_cycle(fbk_replica replica);
      fbk_axi_burst b;
      fbk_pri       pri;
      bit [31:0]    id;
      env.axi_drv.aw_gap_pct = 0;
      env.apb_drv.max_idle = 0;
      stim.gap_pct = 0;
      pri = stim.make_pri(1, 0);
      b = replica_burst(replica, 0, 1);
      b.gap[0] = 0;
      fork
        send_pri(pri);
        env.axi_drv.write(b);
        read(REG_ID, id);
        begin
          @(negedge env.sys.clk_i);
          check(env.in_vif.tvalid && env.in_vif.tready, "input beat taken in the first cycle after reset");
          check(env.axi_vif.awvalid && env.axi_vif.awready, "AW taken in the first cycle after reset");
          check(env.apb_vif.psel && !env.apb_vif.penable, $sformatf("APB setup phase in the first cycle after reset, PSEL %b PENABLE %b", env.apb_vif.psel, env.apb_vif.penable));
        end
      join
      check(id == ID_VALUE, $sformatf("ID read right after reset gives %08h", id));
      check(b.bresp == RESP_OKAY, "table burst right after reset gets OKAY");
      env.axi_drv.aw_gap_pct = 30;
      env.apb_drv.max_idle = 2;
      wait_input_done();
      expect_reg(REG_CNT_INACT, 1, "CNT_INACT after a PRI with nothing active");
      expect_reg(REG_PRI_SEQ, 1, "PRI_SEQ after reset and one PRI");
    endtask

    task body();
      fbk_cfg       cfg;
      fbk_replica   replica;
      fbk_axi_burst b;
      int unsigned  spacing;
      longint unsigned start;
      longint unsigned out_base;
      int unsigned     in_base;
      for (int round = 0; round < 2; round++) begin
        cfg = new();
        random_cfg(cfg, 9, 0);
        replica = random_replica(cfg.l_u);
        spacing = spacing_for(cfg, 30);
        cfg.pri_cycles = spacing;
        setup_wave(cfg, replica);
        env.out_mon.bp_pct = 30;
        stim.randomize_mix(replica, cfg.n_rec);
        send_pris(cfg, 3, spacing);
        start = cycle;
        out_base = env.out_mon.beats;
        in_base = env.in_mon.beats;
        if (round == 0) begin
          // Cut output records and a slow table burst into the other slot
          b = replica_burst(replica, 0, 64);
          foreach (b.gap[i]) b.gap[i] = 3;
          while (env.out_mon.beats - out_base < 8 * cfg.out_bins() + cfg.out_bins() / 2 && cycle - start < 1000000)
            wait_cycles(1);
          env.axi_drv.aw_queue.push_back(b);
          wait_cycles(100);
        end else begin
          // Cut an input PRI
          while (env.in_mon.beats - in_base < cfg.n_rec + cfg.n_rec / 2 && cycle - start < 1000000) wait_cycles(1);
        end
        info($sformatf("reset_traffic: reset after %0d output and %0d input beats", env.out_mon.beats - out_base,
                       env.in_mon.beats - in_base));
        env.reset(.settle(RESET_LATENCY));
        first_cycle(replica);

        // Normal work after the cut
        env.out_mon.bp_pct = 0;
        cfg.pri_cycles = spacing_for(cfg, 0);
        setup_wave(cfg, replica);
        send_pris(cfg, 2, cfg.pri_cycles);
        drain();
        expect_no_overrun();
      end
    endtask
  endclass

  // Case directory with config.txt, replica.txt and input.txt, output beats written to the dump file
  class fbk_test_file_case extends fbk_test;
    function new(fbk_env env);
      super.new(env, 50_000_000);
    endfunction

    function int open_file(string path);
      int fd;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      return fd;
    endfunction

    task body();
      string       dir;
      string       dump;
      string       key;
      int          fd;
      int          value;
      int          count;
      int          words[18];
      fbk_cfg      cfg;
      fbk_replica  replica;
      fbk_pri      pri;
      in_beat_t    beat;
      int unsigned num_pri;
      int unsigned bp_pct;
      int unsigned pris_read;
      int          vi;
      int          vq;
      bit          gain_from_file;

      gain_from_file = 1'b0;
      if (!$value$plusargs("CASE=%s", dir)) $fatal(1, "file_case needs +CASE=dir");
      if ($value$plusargs("DUMP=%s", dump)) begin
        env.out_mon.dump_fd = $fopen(dump, "w");
        if (env.out_mon.dump_fd == 0) $fatal(1, "cannot write %s", dump);
      end

      // Configuration
      cfg = new();
      cfg.ch_mask = 8'hFF;
      cfg.zmf = 0;
      bp_pct = 0;
      num_pri = 0;
      fd = open_file({dir, "/config.txt"});
      while ($fscanf(fd, "%s %d", key, value) == 2) begin
        case (key)
          "nfft_log2": cfg.nfft_log2 = value;
          "u_log2": cfg.u_log2 = value;
          "l_u": cfg.l_u = value;
          "m": cfg.m = value;
          "n_rec": cfg.n_rec = value;
          "zmf": cfg.zmf = value;
          "ch_mask": cfg.ch_mask = value;
          "pri_cycles": cfg.pri_cycles = value;
          "num_pri": num_pri = value;
          "backpressure_pct": bp_pct = value;
          "real_mode": cfg.real_mode = value[0];
          "gain_table": gain_from_file = value[0];
          default: $fatal(1, "unknown key %s in %s/config.txt", key, dir);
        endcase
      end
      $fclose(fd);
      info($sformatf("file_case %s: %s, PRI_CYCLES %0d, %0d PRIs, %0d%% backpressure", dir, cfg.sprint(),
                     cfg.pri_cycles, num_pri, bp_pct));

      // Gain table of the case
      if (gain_from_file) begin
        fd = open_file({dir, "/gain.txt"});
        while ($fscanf(fd, "%d", value) == 1) gain_values.push_back(16'(value));
        $fclose(fd);
        if (gain_values.size() != cfg.gain_entries())
          $fatal(1, "gain.txt has %0d entries, U*M is %0d", gain_values.size(), cfg.gain_entries());
      end

      // Replica
      replica = new();
      fd = open_file({dir, "/replica.txt"});
      while ($fscanf(fd, "%d %d", vi, vq) == 2) begin
        replica.re.push_back(vi);
        replica.im.push_back(vq);
      end
      $fclose(fd);
      if (replica.length() != cfg.l_u) $fatal(1, "replica.txt has %0d samples, l_u is %0d", replica.length(), cfg.l_u);
      setup_wave(cfg, replica);
      env.out_mon.bp_pct = bp_pct;

      // Input beats, grouped into PRIs at each TUSER
      fd = open_file({dir, "/input.txt"});
      pri = null;
      pris_read = 0;
      forever begin
        count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", words[0], words[1],
                        words[2], words[3], words[4], words[5], words[6], words[7], words[8], words[9],
                        words[10], words[11], words[12], words[13], words[14], words[15], words[16], words[17]);
        if (count != 18) break;
        beat.tuser = words[0][0];
        beat.tlast = words[1][0];
        beat.gap = 0;
        for (int c = 0; c < NUM_CH; c++) begin
          beat.tdata[32*c+:16] = words[2+2*c][15:0];
          beat.tdata[32*c+16+:16] = words[3+2*c][15:0];
        end
        if (beat.tuser || pri == null) begin
          if (pri != null) send_pri(pri);
          pri = new();
          pri.spacing = beat.tuser ? cfg.pri_cycles : 0;
          if (beat.tuser) pris_read++;
        end
        pri.beats.push_back(beat);
      end
      if (count > 0) $fatal(1, "%s/input.txt: a line with %0d values", dir, count);
      $fclose(fd);
      if (pri != null) send_pri(pri);
      if (num_pri != 0 && num_pri != pris_read)
        $fatal(1, "config.txt says %0d PRIs, input.txt has %0d", num_pri, pris_read);
      drain(.quiet(5000), .timeout(20000000));
      info($sformatf("file_case: %0d output beats", env.out_mon.beats));
    endtask
  endclass

  function automatic fbk_test create_test(string name, fbk_env env);
    fbk_test_mf_sizes       mf_sizes;
    fbk_test_dc_nyquist     dc_nyquist;
    fbk_test_m_limits       m_limits;
    fbk_test_fullscale_tone fullscale_tone;
    fbk_test_zmf_window     zmf_window;
    fbk_test_overrun        overrun;
    fbk_test_framing        framing;
    fbk_test_backpressure   backpressure;
    fbk_test_stall_pri      stall_pri;
    fbk_test_commit_rules   commit_rules;
    fbk_test_no_active      no_active;
    fbk_test_reset_traffic  reset_traffic;
    fbk_test_file_case      file_case;
    case (name)
      "mf_sizes": begin mf_sizes = new(env); return mf_sizes; end
      "dc_nyquist": begin dc_nyquist = new(env); return dc_nyquist; end
      "m_limits": begin m_limits = new(env); return m_limits; end
      "fullscale_tone": begin fullscale_tone = new(env); return fullscale_tone; end
      "zmf_window": begin zmf_window = new(env); return zmf_window; end
      "overrun": begin overrun = new(env); return overrun; end
      "framing": begin framing = new(env); return framing; end
      "backpressure": begin backpressure = new(env); return backpressure; end
      "stall_pri": begin stall_pri = new(env); return stall_pri; end
      "commit_rules": begin commit_rules = new(env); return commit_rules; end
      "no_active": begin no_active = new(env); return no_active; end
      "reset_traffic": begin reset_traffic = new(env); return reset_traffic; end
      "file_case": begin file_case = new(env); return file_case; end
      default: return null;
    endcase
  endfunction

endpackage
