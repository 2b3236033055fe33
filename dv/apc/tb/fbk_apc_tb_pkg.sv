// Top-level testbench environment of the adaptive engine
package fbk_apc_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  // Rising edges from the release of rst_ni to the first cycle out of reset
  localparam int RESET_LATENCY = 3;

  // The interface gives no cycle for output-side events (saturated beats, clamps, records) against
  // the output port, so reads and irq_o allow this much around them.
  localparam int EVENT_SLACK = 6;

  // Cycles from a TUSER beat to its PRI start, whose swap shows from the next cycle. The interface
  // does not give it; SWAP_DONE puts it one cycle after the beat. Counted input events (drops,
  // framing, the sequence number) are allowed one cycle more, as the pulse-compression engine takes two.
  localparam int INPUT_LAG = 1;
  localparam int INPUT_SLACK = 1;

  // A record bank is taken as free this long after its PRI's last output beat.
  // At K = 0 the bank waits for the matched filter's last N - 1 positions,
  // which lie past the window, so the slack covers a few groups of N cycles.
  localparam int RELEASE_SLACK = 400;

  localparam int SEQ_LIMIT = 65536;
  localparam int COUNT_MAX = 65535;
  localparam int NREC_MAX = 8191;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CMD = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_CAUSE = 12'h014;
  localparam bit [11:0] REG_NEED = 12'h018;
  localparam bit [11:0] REG_SH_N = 12'h020;
  localparam bit [11:0] REG_SH_K = 12'h024;
  localparam bit [11:0] REG_SH_MODE = 12'h028;
  localparam bit [11:0] REG_SH_SIGMA2 = 12'h02C;
  localparam bit [11:0] REG_SH_R0 = 12'h030;
  localparam bit [11:0] REG_SH_L = 12'h034;
  localparam bit [11:0] REG_SH_M = 12'h038;
  localparam bit [11:0] REG_SH_CHMASK = 12'h03C;
  localparam bit [11:0] REG_SH_PRI_CYC = 12'h040;
  localparam bit [11:0] REG_ACT_N = 12'h060;
  localparam bit [11:0] REG_ACT_PRI_CYC = 12'h080;
  localparam bit [11:0] REG_ES_LO = 12'h090;
  localparam bit [11:0] REG_ES_HI = 12'h094;
  localparam bit [11:0] REG_INV_ES = 12'h098;
  localparam bit [11:0] REG_SQRT_ES = 12'h09C;
  localparam bit [11:0] REG_CNT_OVERRUN = 12'h0A0;
  localparam bit [11:0] REG_CNT_INACT = 12'h0A4;
  localparam bit [11:0] REG_CNT_FRAMING = 12'h0A8;
  localparam bit [11:0] REG_CNT_SAT = 12'h0AC;
  localparam bit [11:0] REG_CNT_REFUSED = 12'h0B0;
  localparam bit [11:0] REG_CNT_COMMIT_REF = 12'h0B4;
  localparam bit [11:0] REG_CNT_RECORDS = 12'h0B8;
  localparam bit [11:0] REG_CNT_CLAMP = 12'h0BC;
  localparam bit [11:0] REG_CNT_FPSAT = 12'h0C0;
  localparam bit [11:0] REG_PRI_SEQ = 12'h0C4;
  localparam bit [11:0] REG_SH_TAP0 = 12'h100;
  localparam bit [11:0] REG_ACT_TAP0 = 12'h180;

  localparam bit [31:0] ID_VALUE = 32'h4642_4B02;
  localparam bit [31:0] CMD_COMMIT = 32'd1;
  localparam bit [31:0] CMD_ABORT = 32'd2;

  // Shadow fields in register order, N at 0x020 to PRI_CYCLES at 0x040
  localparam int NUM_FIELDS = 9;
  localparam bit [31:0] FIELD_MASK[NUM_FIELDS] = '{32'h3F, 32'h3, 32'h3, 32'hFFFF_FFFF, 32'hFFF, 32'h7FF,
                                                  32'hFFF, 32'hFF, 32'hFF_FFFF};

  // Interrupt causes
  localparam int IRQ_DROP_OVERRUN = 0;
  localparam int IRQ_DROP_INACTIVE = 1;
  localparam int IRQ_FRAMING = 2;
  localparam int IRQ_SATURATION = 3;
  localparam int IRQ_REFUSED_WRITE = 4;
  localparam int IRQ_COMMIT_REFUSED = 5;
  localparam int IRQ_SWAP_DONE = 6;
  localparam int IRQ_PIVOT_CLAMP = 7;
  localparam int IRQ_FP_SATURATED = 8;
  localparam int NUM_IRQ = 9;

  // Commit causes
  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_PENDING = 1;
  localparam int CAUSE_RANGE = 2;
  localparam int CAUSE_MASK = 3;
  localparam int CAUSE_SIGMA2 = 4;
  localparam int CAUSE_ZERO_ENERGY = 5;
  localparam int CAUSE_BUDGET = 6;

  // Counters, in register order from CNT_OVERRUN
  localparam int CNT_OVERRUN = 0;
  localparam int CNT_INACT = 1;
  localparam int CNT_FRAMING = 2;
  localparam int CNT_SAT = 3;
  localparam int CNT_REFUSED = 4;
  localparam int CNT_COMMIT_REF = 5;
  localparam int CNT_RECORDS = 6;
  localparam int CNT_CLAMP = 7;
  localparam int CNT_FPSAT = 8;
  localparam int NUM_CNT = 9;

  // σ² bounds as words: 2^-16 and 2^40
  localparam bit [31:0] SIGMA2_MIN = 32'h3780_0000;
  localparam bit [31:0] SIGMA2_MAX = 32'h5380_0000;

  // Check tally. The final line counts individual checks.
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
      return;
    end
    checks_failed++;
    if (checks_failed <= 60) $display("%0t [cycle %0d] FAIL %s", $time, cycle, what);
    else if (checks_failed == 61) $display("further failures are not printed");
  endfunction

  function automatic void info(string what);
    $display("%0t [cycle %0d] %s", $time, cycle, what);
  endfunction

  function automatic real uniform01();
    longint unsigned r;
    r = $urandom;
    return (real'(r) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform01())) * $cos(2.0 * PI * uniform01());
  endfunction

  function automatic int clip16(real x);
    if (x >= 32767.0) return 32767;
    if (x <= -32768.0) return -32768;
    return (x >= 0.0) ? $rtoi(x + 0.5) : -$rtoi(-x + 0.5);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  function automatic longint max_l(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min_l(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic int sat_count(longint v);
    return (v > COUNT_MAX) ? COUNT_MAX : int'(v);
  endfunction

  function automatic string reg_name(bit [11:0] addr);
    case (addr)
      REG_ID: return "ID";
      REG_CMD: return "CMD";
      REG_STATUS: return "STATUS";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IRQ_ENABLE: return "IRQ_ENABLE";
      REG_CAUSE: return "CAUSE";
      REG_NEED: return "NEED";
      REG_ES_LO: return "ES_LO";
      REG_ES_HI: return "ES_HI";
      REG_INV_ES: return "INV_ES";
      REG_SQRT_ES: return "SQRT_ES";
      REG_PRI_SEQ: return "PRI_SEQ";
      default: ;
    endcase
    if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC) return $sformatf("SH+%02h", addr - REG_SH_N);
    if (addr >= REG_ACT_N && addr <= REG_ACT_PRI_CYC) return $sformatf("ACT+%02h", addr - REG_ACT_N);
    if (addr >= REG_CNT_OVERRUN && addr <= REG_CNT_FPSAT) return $sformatf("CNT%0d", (addr - REG_CNT_OVERRUN) / 4);
    if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0) return $sformatf("SH_TAP%0d", (addr - REG_SH_TAP0) / 4);
    if (addr >= REG_ACT_TAP0 && addr < 12'h200) return $sformatf("ACT_TAP%0d", (addr - REG_ACT_TAP0) / 4);
    return $sformatf("%03h", addr);
  endfunction

  // Register words hold the format at F = 24: a wider format appends zero fraction bits on a
  // write and shows its leading 32 bits on a read
  function automatic fp_t widen(bit [31:0] word);
    return fp_t'(FP_W'(word) << (FP_W - 32));
  endfunction

  function automatic bit [31:0] leading(fp_t word);
    return 32'(word >> (FP_W - 32));
  endfunction

  // Register word of a real, for σ² choices
  function automatic bit [31:0] fp_word(real v);
    return leading(apc_fp::from_real(v));
  endfunction

  // Register set: the shadow fields and taps, and the values COMMIT derives
  class apc_set;
    bit [31:0] field[NUM_FIELDS];
    bit [31:0] tap[N_MAX];  // Q in 31..16, I in 15..0
    longint    e_s;
    fp_t       inv_es;
    fp_t       sqrt_es;

    function int n();
      return int'(field[0]);
    endfunction

    function int k();
      return int'(field[1]);
    endfunction

    function bit alpha_half();
      return field[2][0];
    endfunction

    function bit gc();
      return field[2][1];
    endfunction

    function bit [31:0] sigma2();
      return field[3];
    endfunction

    function int r0();
      return int'(field[4]);
    endfunction

    function int l();
      return int'(field[5]);
    endfunction

    function int m();
      return int'(field[6]);
    endfunction

    function bit [7:0] chmask();
      return field[7][7:0];
    endfunction

    function int pri_cycles();
      return int'(field[8]);
    endfunction

    function int num_ch();
      return $countones(field[7][7:0]);
    endfunction

    function int tap_re(int i);
      return int'($signed(tap[i][15:0]));
    endfunction

    function int tap_im(int i);
      return int'($signed(tap[i][31:16]));
    endfunction

    function void set_field(int index, bit [31:0] value);
      field[index] = value & FIELD_MASK[index];
    endfunction

    function void set_sizes(int n, int k, int r0, int l, int m, bit [7:0] chmask);
      set_field(0, n);
      set_field(1, k);
      set_field(4, r0);
      set_field(5, l);
      set_field(6, m);
      set_field(7, chmask);
    endfunction

    function void set_mode(bit alpha_half, bit gc, bit [31:0] sigma2);
      set_field(2, {gc, alpha_half});
      set_field(3, sigma2);
    endfunction

    function void set_tap(int i, int re, int im);
      tap[i] = {16'(im), 16'(re)};
    endfunction

    function apc_set copy();
      apc_set c;
      c = new();
      c.field = field;
      c.tap = tap;
      c.e_s = e_s;
      c.inv_es = inv_es;
      c.sqrt_es = sqrt_es;
      return c;
    endfunction

    // Model of one channel's record with this set's values
    function apc_calc calc(int n_rec);
      apc_calc c;
      c = new();
      c.n = n();
      c.k = k();
      c.r0 = r0();
      c.l = l();
      c.m = m();
      c.n_rec = n_rec;
      c.alpha_half = alpha_half();
      c.gc = gc();
      c.sigma2 = widen(sigma2());
      for (int i = 0; i < N_MAX; i++) begin
        c.tap_re[i] = tap_re(i);
        c.tap_im[i] = tap_im(i);
      end
      return c;
    endfunction

    function void derive();
      apc_calc c;
      int nn;
      nn = (n() > N_MAX) ? N_MAX : n();
      c = calc(0);
      c.n = nn;
      c.derive();
      e_s = c.e_s;
      inv_es = c.inv_es;
      sqrt_es = c.sqrt_es;
    endfunction

    // Samples that a record uses: t below this
    function int span();
      return r0() + l() + 2 * (n() - 1);
    endfunction

    function bit range_ok();
      return n() >= N_MIN && n() <= N_MAX && l() >= 1 && l() <= L_MAX && r0() + l() <= POS_MAX;
    endfunction

    function bit sigma2_ok();
      bit [31:0] s;
      s = sigma2();
      if (s[31] || s[30:23] == 0) return 0;
      if (s < SIGMA2_MIN) return 0;
      return s <= SIGMA2_MAX;
    endfunction

    function longint energy();
      longint e;
      e = 0;
      for (int i = 0; i < n() && i < N_MAX; i++)
        e += longint'(tap_re(i)) * tap_re(i) + longint'(tap_im(i)) * tap_im(i);
      return e;
    endfunction

    // Checks of COMMIT after PENDING and before BUDGET
    function int set_cause();
      if (!range_ok()) return CAUSE_RANGE;
      if (chmask() == 0) return CAUSE_MASK;
      if (!sigma2_ok()) return CAUSE_SIGMA2;
      if (energy() == 0) return CAUSE_ZERO_ENERGY;
      return CAUSE_NONE;
    endfunction

    function string sprint();
      return $sformatf("N %0d K %0d alpha %s %s sigma2 %08h R0 %0d L %0d M %0d mask %02h PRI_CYCLES %0d E_s %0d",
                       n(), k(), alpha_half() ? "1/2" : "1", gc() ? "GC" : "MMSE", sigma2(), r0(), l(), m(),
                       chmask(), pri_cycles(), energy());
    endfunction
  endclass

  // Cycle counts of the specification, sections FIR engine cycle counts and Batch cycle count
  function automatic longint ceil_div(longint a, longint b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint t_mf(int n, int l);
    longint e;
    e = l + 2 * (n - 1);
    return (max_l(n, 8) - 8) * ceil_div(e, 8) + l + 2 * n + 31;
  endfunction

  function automatic longint t_lag(int n);
    longint w;
    w = 0;
    for (int d = 0; d < n; d++) w += ceil_div(31 + n - d, 8) * (n - d + ((d == 0) ? 1 : 0));
    return 2 * n + 54 + w;
  endfunction

  function automatic longint t_batch(int n);
    localparam int G = 4;
    longint d_l, d_p, d_s, c, n_l, s0, a0, s1, r0, e0, a_prev, a_j;
    longint m[];
    m = new[n];
    for (int j = 0; j < n; j++) m[j] = n + 1 - j;
    d_l = G + FP_RECIP_LAT + 3;
    d_p = G + FP_RECIP_LAT + FP_CMAC_LAT + 4;
    d_s = FP_CMAC_LAT + 3;
    c = d_p + d_s;
    n_l = (n + 2) * (n + 3) / 2 - 3;
    s0 = d_l;
    a0 = s0 + max_l(m[0], d_s);
    s1 = a0 + d_p;
    r0 = max_l(a0 + m[0], n_l);
    if (r0 <= s1 && s1 < r0 + later_updates(m[0])) e0 = r0 + later_updates(m[0]) + m[1];
    else if (s1 < r0 && r0 < s1 + m[1]) e0 = s1 + m[1] + later_updates(m[0]);
    else e0 = r0 + later_updates(m[0]);
    a_prev = max_l(e0, s1 + max_l(m[1], d_s));
    for (int j = 2; j <= n - 1; j++) begin
      a_j = a_prev + max_l(m[j-1] + later_updates(m[j-1]) + m[j], c);
      a_prev = a_j;
    end
    return a_prev + FP_CVT_LAT + 4;
  endfunction

  function automatic longint later_updates(longint m);
    return (m - 2) * (m + 1) / 2;
  endfunction

  // Compute need of a legal set in cycles, specification section Compute budget
  function automatic longint compute_need(apc_set s);
    longint p, g, mf, r, e, b, lambda, batches, w_mf, w_st, d, need;
    int n, k, l, ch;
    n = s.n();
    k = s.k();
    l = s.l();
    ch = s.num_ch();
    if (!s.range_ok() || ch == 0) return -1;
    e = l + 2 * (n - 1);
    p = t_batch(n);
    g = t_lag(n);
    mf = t_mf(n, l);
    r = 9 + max_l(n, 8) * ceil_div(e, 8);
    b = ceil_div(l, 32);
    lambda = l - 32 * (b - 1);
    batches = longint'(k) * ch * b;
    if (k == 0) begin
      need = (ch - 1) * r + mf + 62;
    end else begin
      if (b >= 2) w_mf = max_l(0, 2 * n + mf + g + 78 - 2 * p);
      else w_mf = max_l(0, 2 * n + mf + 78 - p);
      d = (b >= 2) ? ch * b - 1 : ch;
      w_st = max_l(0, p + g + 130 - d * p);
      need = batches * p + mf + g + lambda + (ch - 1) * w_mf + (k - 1) * w_st + 128;
    end
    return min_l(need, 24'hFF_FFFF);
  endfunction

  // Taps
  typedef enum int {
    TAPS_UNIFORM,
    TAPS_CHIRP,
    TAPS_PHASE,
    TAPS_SMALL,
    TAPS_ONE,
    TAPS_FULL
  } taps_kind_e;

  function automatic void make_taps(apc_set s, taps_kind_e kind, int amp = 20000);
    real phase;
    int nn;
    nn = s.n();
    if (nn < 1 || nn > N_MAX) nn = N_MAX;
    for (int i = 0; i < N_MAX; i++) s.tap[i] = $urandom;  // beyond N, left as noise for the energy check
    for (int i = 0; i < nn; i++) begin
      case (kind)
        TAPS_UNIFORM: s.set_tap(i, rand_range(-amp, amp), rand_range(-amp, amp));
        TAPS_CHIRP: begin
          phase = PI * real'(i * i) / real'(nn);
          s.set_tap(i, clip16(amp * $cos(phase)), clip16(amp * $sin(phase)));
        end
        TAPS_PHASE: s.set_tap(i, ($urandom_range(1) != 0) ? amp : -amp, 0);
        TAPS_SMALL: s.set_tap(i, rand_range(-3, 3), rand_range(-3, 3));
        TAPS_ONE: s.set_tap(i, (i == 0) ? amp : 0, 0);
        TAPS_FULL: s.set_tap(i, ($urandom_range(1) != 0) ? 32767 : -32768, ($urandom_range(1) != 0) ? 32767 : -32768);
        default: ;
      endcase
    end
    if (s.energy() == 0) s.set_tap(0, 1, 0);
  endfunction

  // σ² drawn on a log scale around the noise level of the stimulus
  function automatic bit [31:0] pick_sigma2(int lo_log2 = -16, int hi_log2 = 40);
    bit [31:0] w;
    w = {1'b0, 8'(127 + rand_range(lo_log2, hi_log2 - 1)), 23'($urandom)};
    if (w < SIGMA2_MIN) w = SIGMA2_MIN;
    if (w > SIGMA2_MAX) w = SIGMA2_MAX;
    return w;
  endfunction

  // Random legal headers; randomize() is slow, so it draws the sizes only
  class apc_set_gen;
    rand int n;
    rand int k;
    rand int r0;
    rand int l;
    rand int m;
    rand bit [7:0] chmask;
    rand bit alpha_half;
    rand bit gc;
    int max_l = 64;
    int max_cells = 256;  // L times enabled channels, keeps the run short
    int max_k = 3;
    int max_n = 32;

    constraint c_legal {
      n inside {[4:32]};
      n <= max_n;
      k inside {[0:3]};
      k <= max_k;
      l inside {[1:1024]};
      l <= max_l;
      r0 inside {[0:4095]};
      r0 + l <= 4096;
      m inside {[0:4095]};
      chmask != 0;
    }

    constraint c_short {
      r0 <= 300;
      m <= r0 + l + 2 * n;
      $countones(chmask) * l <= max_cells;
      n > 16 -> k <= 1;
      n > 16 -> l <= 32;
      n > 8 -> $countones(chmask) <= 4;
    }

    constraint c_dist {
      n dist {[4:8] :/ 40, [9:16] :/ 40, [17:32] :/ 20};
      m dist {0 :/ 50, [1:4095] :/ 50};
      $countones(chmask) dist {1 :/ 40, [2:7] :/ 40, 8 :/ 20};
    }

    function apc_set make(int pri_cycles = 24'hFF_FFFF);
      apc_set s;
      s = new();
      s.set_sizes(n, k, r0, l, m, chmask);
      s.set_mode(alpha_half, gc, pick_sigma2(-4, 30));
      s.set_field(8, pri_cycles);
      make_taps(s, taps_kind_e'($urandom_range(4)));
      return s;
    endfunction
  endclass

  // One channel's samples of a PRI
  typedef enum int {
    GEN_ZERO,
    GEN_NOISE,
    GEN_TARGETS,
    GEN_UNIFORM,
    GEN_FULL
  } gen_kind_e;

  // Input PRI: beats, framing flags and gaps
  class apc_pri_stim;
    bit [255:0]  data[$];
    bit          tuser[$];
    bit          tlast[$];
    int unsigned gap[$];
    int unsigned spacing;  // least cycles from the previous PRI start to this one's first beat
    string       what;

    function int beats();
      return data.size();
    endfunction

    function void add(bit [255:0] d, bit user, bit last, int unsigned g = 0);
      data.push_back(d);
      tuser.push_back(user);
      tlast.push_back(last);
      gap.push_back(g);
    endfunction

    function void set_sample(int t, int ch, int re, int im);
      data[t][32*ch+:16] = 16'(re);
      data[t][32*ch+16+:16] = 16'(im);
    endfunction

    // Fill channel ch with a pattern; targets are echoes of the set's waveform
    function void fill(int ch, gen_kind_e kind, apc_set s, real level = 1000.0);
      int t0, nn;
      real a_re, a_im, xr[], xi[];
      xr = new[beats()];
      xi = new[beats()];
      foreach (xr[t]) begin
        xr[t] = 0.0;
        xi[t] = 0.0;
      end
      case (kind)
        GEN_NOISE:
          foreach (xr[t]) begin
            xr[t] = level * gauss();
            xi[t] = level * gauss();
          end
        GEN_TARGETS: begin
          nn = (s == null) ? 8 : s.n();
          repeat ($urandom_range(4, 1)) begin
            t0 = (s == null) ? $urandom_range(beats() - 1) : rand_range(s.r0() - nn, s.r0() + s.l() + nn);
            a_re = (2.0 * uniform01() - 1.0) * 32767.0 * $pow(10.0, -3.0 * uniform01()) / 20000.0;
            a_im = (2.0 * uniform01() - 1.0) * 32767.0 * $pow(10.0, -3.0 * uniform01()) / 20000.0;
            for (int i = 0; i < nn; i++) begin
              if (t0 + i < 0 || t0 + i >= beats()) continue;
              xr[t0+i] += a_re * s.tap_re(i) - a_im * s.tap_im(i);
              xi[t0+i] += a_re * s.tap_im(i) + a_im * s.tap_re(i);
            end
          end
          foreach (xr[t]) begin
            xr[t] += level * 0.01 * gauss();
            xi[t] += level * 0.01 * gauss();
          end
        end
        GEN_UNIFORM:
          foreach (xr[t]) begin
            xr[t] = rand_range(-32768, 32767);
            xi[t] = rand_range(-32768, 32767);
          end
        GEN_FULL:
          foreach (xr[t]) begin
            xr[t] = ($urandom_range(1) != 0) ? 32767.0 : -32768.0;
            xi[t] = ($urandom_range(1) != 0) ? 32767.0 : -32768.0;
          end
        default: ;
      endcase
      foreach (xr[t]) set_sample(t, ch, clip16(xr[t]), clip16(xi[t]));
    endfunction
  endclass

  // A well-formed PRI of n_rec beats, every channel filled from a random mix
  function automatic apc_pri_stim make_pri(int n_rec, apc_set s, int unsigned spacing = 0, int gap_pct = 0,
                                           gen_kind_e only = GEN_ZERO, bit use_only = 0);
    apc_pri_stim p;
    p = new();
    p.spacing = spacing;
    for (int t = 0; t < n_rec; t++)
      p.add('0, t == 0, t == n_rec - 1, ($urandom_range(99) < gap_pct) ? $urandom_range(3, 1) : 0);
    for (int c = 0; c < NUM_CH; c++) begin
      if (use_only) p.fill(c, only, s);
      else p.fill(c, gen_kind_e'($urandom_range(4)), s, 2.0 ** (real'($urandom_range(130)) / 10.0));
    end
    return p;
  endfunction

  // Drivers

  class apc_apb_agent;
    virtual fbk_apb_if vif;
    bit          busy;
    int unsigned max_idle = 0;
    int unsigned timeout = 200;
    int unsigned cmd_timeout = 100000;
    int          longest_cmd;  // access cycles of the slowest command seen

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

    // Starts in the current cycle when called just after a rising edge and the port is free.
    // A reset during the access drops it, and cut tells.
    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                output bit slverr, output bit cut);
      bit ready;
      int waited, limit;
      while (busy) step();
      busy = 1;
      repeat ($urandom_range(max_idle)) step();
      limit = (write && addr == REG_CMD) ? cmd_timeout : timeout;
      cut = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'($urandom);
      vif.pstrb = write ? strb : 4'b0000;
      vif.pprot = 3'($urandom);
      step();
      vif.penable = 1'b1;
      waited = 0;
      ready = 0;
      rdata = '0;
      slverr = 0;
      while (!ready && !cut && waited < limit) begin
        @(negedge vif.clk_i);
        if (!vif.rst_ni) begin
          cut = 1;
        end else begin
          ready = vif.pready;
          rdata = vif.prdata;
          slverr = vif.pslverr;
        end
        waited++;
        if (cut) begin
          #0.1;
        end else step();
      end
      if (!cut) check(ready, $sformatf("APB %s of %s completes within %0d cycles", write ? "write" : "read",
                                       reg_name(addr), limit));
      if (write && addr == REG_CMD && waited > longest_cmd) longest_cmd = waited;
      idle();
      busy = 0;
    endtask
  endclass

  class apc_source;
    virtual fbk_axis_in_if vif;
    apc_pri_stim queue[$];
    bit          busy;
    bit          abort;
    longint      last_start = -NEVER;
    longint      first_beat_cycle;

    function new(virtual fbk_axis_in_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.tvalid = 1'b0;
      vif.tuser = 1'b0;
      vif.tlast = 1'b0;
      vif.tdata = '0;
    endfunction

    function void flush();
      queue.delete();
      abort = 1;
    endfunction

    function bit done();
      return queue.size() == 0 && !busy;
    endfunction

    task step();
      @(posedge vif.clk_i);
      #0.1;
    endtask

    task run();
      apc_pri_stim p;
      idle();
      forever begin
        if (queue.size() == 0) begin
          abort = 0;
          step();
          continue;
        end
        busy = 1;
        p = queue.pop_front();
        drive(p);
        busy = 0;
      end
    endtask

    // The engine holds TREADY high outside reset, so every beat goes in one cycle
    task drive(apc_pri_stim p);
      if (p.beats() > 0 && p.tuser[0]) while (cycle < last_start + longint'(p.spacing) && !abort) step();
      foreach (p.data[t]) begin
        repeat (p.gap[t]) step();
        if (abort) break;
        vif.tdata = p.data[t];
        vif.tuser = p.tuser[t];
        vif.tlast = p.tlast[t];
        vif.tvalid = 1'b1;
        if (p.tuser[t]) last_start = cycle;
        step();
        idle();
      end
      idle();
    endtask
  endclass

  // Output ready: random backpressure, a hold, and scheduled windows of low TREADY
  class apc_sink;
    virtual fbk_axis_out_if vif;
    int unsigned bp_pct;
    bit          hold;
    longint      low_from[$];
    longint      low_to[$];

    function new(virtual fbk_axis_out_if vif);
      this.vif = vif;
    endfunction

    function void stall(longint from_cycle, longint to_cycle);
      low_from.push_back(from_cycle);
      low_to.push_back(to_cycle);
    endfunction

    function bit scheduled_low();
      foreach (low_from[i]) if (cycle >= low_from[i] && cycle < low_to[i]) return 1;
      return 0;
    endfunction

    task run();
      vif.tready = 1'b0;
      forever begin
        @(posedge vif.clk_i);
        #0.1;
        vif.tready = !hold && !scheduled_low() && ($urandom_range(99) >= bp_pct);
      end
    endtask
  endclass

  // Model of the top

  typedef enum int {
    PRI_ACCEPTED,
    PRI_UNSURE,  // both banks might be busy; the output tells
    PRI_OVERRUN,
    PRI_INACTIVE
  } pri_fate_e;

  class apc_pri_rec;
    int        seq;
    pri_fate_e fate;
    apc_set    set;
    int        drop_count;
    longint    start_cycle;
    bit        closed;
    longint    close_cycle = NEVER;
    longint    tlast_cycle = NEVER;  // at the port
    longint    done_cycle = NEVER;
    longint    first_out_cycle = NEVER;
    int        beats;
    int        keep;  // samples stored per channel
    int        raw_re[NUM_CH][$];
    int        raw_im[NUM_CH][$];

    // Expected records, one per enabled channel in increasing order
    int        chans[$];
    int        out_re[NUM_CH][];
    int        out_im[NUM_CH][];
    bit        out_sat[NUM_CH][];
    int        clamps;
    int        fpsats;
    int        sat_beats;

    // Output progress
    int        rec_index;
    int        cell_index;

    function int n_rec();
      return (beats > NREC_MAX) ? NREC_MAX : beats;
    endfunction

    function bit live();
      return fate == PRI_ACCEPTED || fate == PRI_UNSURE;
    endfunction
  endclass

  // A counter or status event somewhere in cycles s .. f
  class apc_event;
    longint s;
    longint f;
    int     amount;
    bit     maybe;  // may not happen at all
    function new(longint s, longint f, int amount, bit maybe = 0);
      this.s = s;
      this.f = f;
      this.amount = amount;
      this.maybe = maybe;
    endfunction
  endclass

  typedef struct {
    bit [255:0] data;
    bit         tuser;
    bit         tlast;
    longint     at;
  } in_beat_t;

  // Values of a register as the ports show them, with the cycles they changed in
  class apc_hist;
    longint at[$];
    int     slack[$];
    apc_set sets[$];
    longint values[$];

    function void clear(longint c);
      at.delete();
      slack.delete();
      sets.delete();
      values.delete();
      push(c, 0, null, 0);
    endfunction

    function void push(longint c, int lag, apc_set s, longint v);
      at.push_back(c);
      slack.push_back(lag);
      sets.push_back(s);
      values.push_back(v);
      // Only the last few can still be read
      while (at.size() > 16) begin
        void'(at.pop_front());
        void'(slack.pop_front());
        void'(sets.pop_front());
        void'(values.pop_front());
      end
    endfunction

    // Entries that can show in some cycle of rs .. rc; a change seen in cycle t shows from t + 1 to
    // t + 1 + its slack on
    function void visible(longint rs, longint rc, output int index[$]);
      index.delete();
      foreach (at[i]) begin
        if (i > 0 && at[i] + 1 > rc) continue;
        if (i + 1 < at.size() && at[i+1] + 1 + slack[i+1] <= rs) continue;
        index.push_back(i);
      end
    endfunction

  endclass

  typedef struct {
    bit [31:0] value;
    bit [31:0] mask;  // bits that must match
  } cand_t;

  class apc_model;
    virtual fbk_axis_in_if  in_vif;
    virtual fbk_axis_out_if out_vif;
    virtual fbk_apb_if      apb_vif;
    virtual fbk_sys_if      sys_vif;

    // Register state
    apc_set shadow;
    apc_set pending;
    apc_set active;
    bit [8:0] irq_enable;
    longint enable_cycle;
    bit [8:0] enable_before;
    int     cause;
    longint need;  // -1 unknown
    bit [15:0] seq;

    apc_hist act_hist;      // active set, null when none
    apc_hist pend_hist;     // pending valid
    apc_hist seq_hist;      // PRI_SEQ

    // PRIs whose records are still due
    apc_pri_rec due[$];
    apc_pri_rec open_pri;
    bit         in_pri;
    longint     last_done;

    // Counter and status events since reset
    apc_event cnt_events[NUM_CNT][$];
    apc_event irq_events[NUM_IRQ][$];
    longint   irq_clear[NUM_IRQ];
    longint   must_from[NUM_IRQ];
    longint   may_from[NUM_IRQ];
    longint   cnt_base[NUM_CNT];

    // Reset and the port state
    bit     in_reset;
    in_beat_t in_line[$];
    int     edges_out;
    longint reset_cycle;

    // APB access in flight
    bit        apb_open;
    longint    apb_setup;
    bit        pend_held_now;
    bit        pend_held_prev;
    longint    last_pri_start = -NEVER;

    // Scoreboard figures
    longint beats_out;
    longint records_out;
    longint records_dropped_overrun;
    int     commit_races;
    int     commits_taken;
    int     commits_refused;
    int     aborts;
    int     resets;
    int     framing_beats;
    int     refused_accesses;
    int     pris_started;
    bit     strict_accept;  // every PRI with an active set must be accepted
    int     dump_fd;
    int     out_ch_seen[NUM_CH];
    bit     verbose;

    // Per-PRI latency from TLAST to the last output beat
    longint lat_seq[$];
    longint lat_value[$];

    function new(virtual fbk_axis_in_if in_vif, virtual fbk_axis_out_if out_vif, virtual fbk_apb_if apb_vif,
                 virtual fbk_sys_if sys_vif);
      this.in_vif = in_vif;
      this.out_vif = out_vif;
      this.apb_vif = apb_vif;
      this.sys_vif = sys_vif;
      verbose = $test$plusargs("VERBOSE");
      act_hist = new();
      pend_hist = new();
      seq_hist = new();
      clear_state();
    endfunction

    function void clear_state();
      shadow = new();
      pending = null;
      active = null;
      irq_enable = '0;
      enable_before = '0;
      enable_cycle = cycle;
      cause = 0;
      need = 0;
      seq = 0;
      act_hist.clear(cycle);
      pend_hist.clear(cycle);
      seq_hist.clear(cycle);
      due.delete();
      in_pri = 0;
      open_pri = null;
      in_line.delete();
      last_done = cycle - RELEASE_SLACK;
      foreach (cnt_events[i]) cnt_events[i].delete();
      foreach (irq_events[i]) irq_events[i].delete();
      foreach (irq_clear[i]) irq_clear[i] = cycle;
      foreach (must_from[i]) must_from[i] = NEVER;
      foreach (may_from[i]) may_from[i] = NEVER;
      foreach (cnt_base[i]) cnt_base[i] = 0;
      apb_open = 0;
    endfunction

    // Per cycle, at the falling edge: reset, input, register port, output and irq_o
    function void sample();
      if (!sys_vif.rst_ni) begin
        if (!in_reset) begin
          resets++;
          if (due.size() > 0 && due[0].rec_index > 0 || (due.size() > 0 && due[0].cell_index > 0))
            info($sformatf("reset cuts the record of PRI %0d", due[0].seq));
          clear_state();
        end
        in_reset = 1;
        edges_out = 0;
        reset_cycle = cycle;
        check(in_vif.tready === 1'b0, "s_axis_tready_o low during reset");
        check(out_vif.tvalid === 1'b0 && out_vif.tlast === 1'b0, "m_axis_tvalid_o and m_axis_tlast_o low during reset");
        check(apb_vif.pready === 1'b0 && apb_vif.pslverr === 1'b0, "pready_o and pslverr_o low during reset");
        check(sys_vif.irq === 1'b0, "irq_o low during reset");
        return;
      end
      if (in_reset) begin
        if (edges_out < RESET_LATENCY) begin
          check(in_vif.tready === 1'b0, $sformatf("s_axis_tready_o low %0d edges after reset release", edges_out));
          check(out_vif.tvalid === 1'b0, "m_axis_tvalid_o low until the engine leaves reset");
          check(apb_vif.pready === 1'b0, "pready_o low until the engine leaves reset");
          check(sys_vif.irq === 1'b0, "irq_o low until the engine leaves reset");
          return;
        end
        in_reset = 0;
        clear_state();
      end

      check_irq_pin();
      pend_held_prev = pend_held_now;
      pend_held_now = pending != null;
      check(in_vif.tready === 1'b1, "s_axis_tready_o high outside reset");
      if (in_vif.tvalid === 1'b1) begin
        in_beat_t b;
        if (verbose) info($sformatf("input beat TUSER %0d TLAST %0d", in_vif.tuser, in_vif.tlast));
        b.data = in_vif.tdata;
        b.tuser = in_vif.tuser;
        b.tlast = in_vif.tlast;
        b.at = cycle;
        in_line.push_back(b);
      end
      while (in_line.size() > 0 && in_line[0].at + INPUT_LAG <= cycle) on_input(in_line.pop_front());
      on_apb();
      if (out_vif.tvalid === 1'b1 && out_vif.tready === 1'b1) on_output();
    endfunction

    function void posedge_seen();
      if (sys_vif.rst_ni) edges_out++;
    endfunction

    // Input

    function bit bank_surely_busy(apc_pri_rec p);
      if (p.fate != PRI_ACCEPTED) return 0;
      if (!p.closed) return 1;
      return cycle < p.close_cycle + p.set.l();
    endfunction

    function bit bank_maybe_busy(apc_pri_rec p);
      if (!p.live()) return 0;
      return !(p.done_cycle != NEVER && cycle >= p.done_cycle + RELEASE_SLACK);
    endfunction

    function void on_input(in_beat_t b);
      bit [255:0] d;
      apc_pri_rec p;
      int surely, maybe;
      d = b.data;

      if (b.tuser) begin
        if (in_pri) begin
          // The interface's table counts nothing here; the pulse-compression engine's rules, which it
          // refers to, count FRAMING. Either is taken until the document settles it.
          add_cnt(CNT_FRAMING, cycle, cycle + INPUT_SLACK, 1, 1);
          add_irq(IRQ_FRAMING, cycle, cycle + INPUT_SLACK, 1);
          close_pri(b.at);
        end
        last_pri_start = cycle;
        pris_started++;
        p = new();
        p.seq = seq;
        p.start_cycle = cycle;
        seq++;
        seq_hist.push(cycle, INPUT_SLACK, null, seq);

        if (pending != null) begin
          active = pending;
          pending = null;
          act_hist.push(cycle, 0, active, 0);
          pend_hist.push(cycle, 0, null, 0);
          add_irq(IRQ_SWAP_DONE, cycle, cycle);
        end

        if (active == null) begin
          p.fate = PRI_INACTIVE;
          p.drop_count = shadow.num_ch();
          if (p.drop_count > 0) add_cnt(CNT_INACT, cycle, cycle + INPUT_SLACK, p.drop_count);
          add_irq(IRQ_DROP_INACTIVE, cycle, cycle + INPUT_SLACK);
        end else begin
          p.set = active;
          p.drop_count = active.num_ch();
          surely = 0;
          maybe = 0;
          foreach (due[i]) begin
            surely += bank_surely_busy(due[i]);
            maybe += bank_maybe_busy(due[i]);
          end
          if (maybe < 2) p.fate = PRI_ACCEPTED;
          else if (surely >= 2) p.fate = PRI_OVERRUN;
          else p.fate = PRI_UNSURE;
          if (p.fate == PRI_OVERRUN) begin
            add_cnt(CNT_OVERRUN, cycle, cycle + INPUT_SLACK, p.drop_count);
            add_irq(IRQ_DROP_OVERRUN, cycle, cycle + INPUT_SLACK);
            records_dropped_overrun += p.drop_count;
          end
          if (strict_accept)
            check(p.fate == PRI_ACCEPTED, $sformatf("PRI %0d starts with a free record bank", p.seq));
          if (p.live()) begin
            p.keep = active.span();
            for (int c = 0; c < NUM_CH; c++) if (active.chmask()[c]) p.chans.push_back(c);
            due.push_back(p);
          end
        end
        if (verbose) info($sformatf("PRI %0d starts: %s", p.seq, p.fate.name()));
        open_pri = p;
        in_pri = 1;
      end else if (!in_pri) begin
        add_cnt(CNT_FRAMING, cycle, cycle + INPUT_SLACK, 1);
        add_irq(IRQ_FRAMING, cycle, cycle + INPUT_SLACK);
        framing_beats++;
        return;
      end

      p = open_pri;
      if (p.live() && p.beats < p.keep) begin
        for (int c = 0; c < NUM_CH; c++) begin
          p.raw_re[c].push_back(int'($signed(d[32*c+:16])));
          p.raw_im[c].push_back(int'($signed(d[32*c+16+:16])));
        end
      end
      p.beats++;
      if (b.tlast) close_pri(b.at);
    endfunction

    function void close_pri(longint port_cycle);
      apc_pri_rec p;
      apc_calc calc;
      int clamps, sats, ch;
      p = open_pri;
      in_pri = 0;
      open_pri = null;
      p.closed = 1;
      p.close_cycle = cycle;
      p.tlast_cycle = port_cycle;
      if (verbose) info($sformatf("PRI %0d closes after %0d beats", p.seq, p.beats));
      if (!p.live()) return;

      foreach (p.chans[i]) begin
        ch = p.chans[i];
        calc = p.set.calc(p.n_rec());
        for (int t = 0; t < p.raw_re[ch].size(); t++) begin
          calc.raw_re.push_back(p.raw_re[ch][t]);
          calc.raw_im.push_back(p.raw_im[ch][t]);
        end
        calc.record(p.out_re[ch], p.out_im[ch], p.out_sat[ch], clamps, sats);
        p.clamps += clamps;
        p.fpsats += sats;
        for (int j = 0; j < p.out_sat[ch].size(); j++) p.sat_beats += p.out_sat[ch][j];
      end
    endfunction

    // Output

    function void resolve(apc_pri_rec p, pri_fate_e fate);
      p.fate = fate;
      if (fate == PRI_OVERRUN) begin
        add_cnt(CNT_OVERRUN, p.start_cycle, p.start_cycle + INPUT_SLACK, p.drop_count);
        add_irq(IRQ_DROP_OVERRUN, p.start_cycle, p.start_cycle + INPUT_SLACK);
        records_dropped_overrun += p.drop_count;
        info($sformatf("PRI %0d was dropped for lack of a record bank", p.seq));
      end
    endfunction

    function void on_output();
      bit [63:0] d;
      bit [19:0] u;
      bit last;
      apc_pri_rec p;
      int ch, exp_re, exp_im;
      bit exp_sat, exp_last;
      d = out_vif.tdata;
      u = out_vif.tuser;
      last = out_vif.tlast;
      beats_out++;

      while (due.size() > 0 && due[0].fate == PRI_UNSURE && due[0].rec_index == 0 && due[0].cell_index == 0 &&
             int'(u[18:3]) != due[0].seq) begin
        resolve(due[0], PRI_OVERRUN);
        void'(due.pop_front());
      end
      // dump line: channel, sequence number, cell index in the record, I, Q, saturation
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %0d", u[2:0], u[18:3], (due.size() > 0) ? due[0].cell_index : -1,
                  $signed(d[31:0]), $signed(d[63:32]), u[19]);
      if (due.size() == 0) begin
        check(0, $sformatf("output beat with no record due: ch %0d seq %0d I %0d Q %0d", u[2:0], u[18:3],
                           $signed(d[31:0]), $signed(d[63:32])));
        return;
      end

      p = due[0];
      if (p.fate == PRI_UNSURE) resolve(p, PRI_ACCEPTED);
      if (!p.closed) begin
        check(0, $sformatf("output beat of PRI %0d before its TLAST", p.seq));
        return;
      end
      ch = p.chans[p.rec_index];
      exp_re = p.out_re[ch][p.cell_index];
      exp_im = p.out_im[ch][p.cell_index];
      exp_sat = p.out_sat[ch][p.cell_index];
      exp_last = p.cell_index == p.set.l() - 1;
      if (p.cell_index == 0 && p.rec_index == 0) p.first_out_cycle = cycle;
      if (verbose && p.cell_index == 0) info($sformatf("PRI %0d ch %0d record starts", p.seq, ch));
      check(int'(u[2:0]) == ch && int'(u[18:3]) == p.seq && u[19] == exp_sat && last == exp_last &&
            $signed(d[31:0]) == exp_re && $signed(d[63:32]) == exp_im,
            $sformatf("PRI %0d ch %0d cell_index %0d (l = %0d): seen ch %0d seq %0d sat %0d last %0d I %0d Q %0d, expected sat %0d last %0d I %0d Q %0d",
                      p.seq, ch, p.cell_index, p.set.r0() + p.cell_index, u[2:0], u[18:3], u[19], last, $signed(d[31:0]),
                      $signed(d[63:32]), exp_sat, exp_last, exp_re, exp_im));
      if (int'(u[2:0]) != ch || int'(u[18:3]) != p.seq) info($sformatf("expected set %s", p.set.sprint()));
      if (exp_sat) add_cnt(CNT_SAT, cycle - EVENT_SLACK, cycle, 1);

      p.cell_index++;
      if (p.cell_index == p.set.l()) begin
        p.cell_index = 0;
        p.rec_index++;
        records_out++;
        out_ch_seen[ch]++;
        add_cnt(CNT_RECORDS, cycle, cycle + EVENT_SLACK, 1);
        if (p.rec_index == p.chans.size()) begin
          p.done_cycle = cycle;
          lat_seq.push_back(p.seq);
          lat_value.push_back(cycle - p.tlast_cycle);
          pri_done(p);
          last_done = cycle;
          void'(due.pop_front());
        end
      end
    endfunction

    // PRIs left unsure once the output has gone quiet were dropped
    function void settle();
      while (due.size() > 0 && due[0].fate == PRI_UNSURE && due[0].rec_index == 0 && due[0].cell_index == 0) begin
        resolve(due[0], PRI_OVERRUN);
        void'(due.pop_front());
      end
    endfunction

    function bit quiet();
      return due.size() == 0 && !(in_pri && open_pri.live());
    endfunction

    // Events

    function void add_cnt(int which, longint s, longint f, int amount, bit maybe = 0);
      apc_event e;
      e = new(s, f, amount, maybe);
      cnt_events[which].push_back(e);
    endfunction

    function void add_irq(int bit_index, longint s, longint f, bit maybe = 0);
      apc_event e;
      e = new(s, f, 1, maybe);
      irq_events[bit_index].push_back(e);
    endfunction

    // Counter bounds for a read held somewhere in cycles rs .. rc. Events of the past fold into a base.
    function void counter_range(int which, longint rs, longint rc, output longint lo, output longint hi);
      apc_event keep[$];
      for (int i = 0; i < cnt_events[which].size(); i++) begin
        if (!cnt_events[which][i].maybe && cnt_events[which][i].f < cycle - 1 && cnt_events[which][i].f < rs)
          cnt_base[which] += cnt_events[which][i].amount;
        else keep.push_back(cnt_events[which][i]);
      end
      cnt_events[which] = keep;
      lo = cnt_base[which];
      hi = cnt_base[which];
      foreach (keep[i]) begin
        if (keep[i].f < rs && !keep[i].maybe) lo += keep[i].amount;
        if (keep[i].s < rc) hi += keep[i].amount;
      end

      // PRIs in flight: their work runs between TLAST and the last beat, and an unsure one may never run
      foreach (due[i]) begin
        if (which == CNT_OVERRUN && due[i].fate == PRI_UNSURE && due[i].start_cycle < rc) hi += due[i].drop_count;
        if (!due[i].closed || due[i].close_cycle >= rc) continue;
        case (which)
          CNT_CLAMP: hi += due[i].clamps;
          CNT_FPSAT: hi += due[i].fpsats;
          CNT_SAT: hi += due[i].sat_beats - sat_left(due[i]);
          default: ;
        endcase
      end
      lo = sat_count(lo);
      hi = sat_count(hi);
    endfunction

    function int sat_left(apc_pri_rec p);
      int n;
      n = 0;
      for (int r = 0; r < p.rec_index; r++)
        for (int j = 0; j < p.out_sat[p.chans[r]].size(); j++) n += p.out_sat[p.chans[r]][j];
      if (p.rec_index < p.chans.size())
        for (int j = 0; j < p.cell_index; j++) n += p.out_sat[p.chans[p.rec_index]][j];
      return n;
    endfunction

    // A PRI whose last beat has left turns its work into fixed events
    function void pri_done(apc_pri_rec p);
      longint f;
      f = cycle + EVENT_SLACK;
      if (p.clamps > 0) begin
        add_cnt(CNT_CLAMP, p.close_cycle, f, p.clamps);
        add_irq(IRQ_PIVOT_CLAMP, p.close_cycle, f);
      end
      if (p.fpsats > 0) begin
        add_cnt(CNT_FPSAT, p.close_cycle, f, p.fpsats);
        add_irq(IRQ_FP_SATURATED, p.close_cycle, f);
      end
      if (p.sat_beats > 0) add_irq(IRQ_SATURATION, p.close_cycle, f);
    endfunction

    // Status bit at cycle x: must be set, or may be. Events that are over fold into must_from and may_from.
    function void irq_bit(int b, longint x, output bit must, output bit may);
      longint cl, s, f;
      apc_event keep[$];
      bit has;
      cl = irq_clear[b];
      for (int i = 0; i < irq_events[b].size(); i++) begin
        s = irq_events[b][i].s;
        f = irq_events[b][i].f;
        if (f < cycle - 1) begin
          if (s >= cl && !irq_events[b][i].maybe) must_from[b] = min_l(must_from[b], f + 1);
          if (f >= cl) may_from[b] = min_l(may_from[b], max_l(s, cl) + 1);
        end else begin
          keep.push_back(irq_events[b][i]);
        end
      end
      irq_events[b] = keep;
      must = x >= must_from[b];
      may = x >= may_from[b];
      foreach (keep[i]) begin
        if (keep[i].s >= cl && keep[i].f < x && !keep[i].maybe) must = 1;
        if (keep[i].f >= cl && keep[i].s < x) may = 1;
      end

      foreach (due[i]) begin
        case (b)
          IRQ_DROP_OVERRUN: has = due[i].fate == PRI_UNSURE && due[i].start_cycle + INPUT_SLACK >= cl;
          IRQ_SATURATION: has = due[i].closed && due[i].sat_beats > 0;
          IRQ_PIVOT_CLAMP: has = due[i].closed && due[i].clamps > 0;
          IRQ_FP_SATURATED: has = due[i].closed && due[i].fpsats > 0;
          default: has = 0;
        endcase
        if (!has) continue;
        s = (b == IRQ_DROP_OVERRUN) ? due[i].start_cycle : due[i].close_cycle;
        if (s < x) may = 1;
      end
      if (must) may = 1;
    endfunction

    function void irq_status(longint rs, longint rc, output bit [8:0] value, output bit [8:0] known);
      bit must, may_end, must_start, dummy;
      for (int b = 0; b < NUM_IRQ; b++) begin
        irq_bit(b, rs, must_start, dummy);
        irq_bit(b, rc, must, may_end);
        value[b] = must_start;
        known[b] = must_start || !may_end;
      end
    endfunction

    function void clear_irq(int b);
      irq_clear[b] = cycle;
      must_from[b] = NEVER;
      may_from[b] = NEVER;
      // events still open may land in the cycle of the clear, which they win
      for (int i = 0; i < irq_events[b].size(); i++) if (irq_events[b][i].f < cycle) irq_events[b][i].f = cycle - 1;
    endfunction

    function bit [8:0] enable_at(longint x);
      return (x > enable_cycle) ? irq_enable : enable_before;
    endfunction

    bit irq_was;

    function void check_irq_pin();
      bit [8:0] en, value, known;
      bit must, may, m, y;
      if (verbose && sys_vif.irq !== irq_was) info($sformatf("irq_o goes %0d", sys_vif.irq));
      irq_was = sys_vif.irq;
      en = enable_at(cycle);
      must = 0;
      may = 0;
      if (en == 0) begin
        check(sys_vif.irq === 1'b0, "irq_o low with IRQ_ENABLE zero");
        return;
      end
      for (int b = 0; b < NUM_IRQ; b++) begin
        if (!en[b]) continue;
        irq_bit(b, cycle, m, y);
        must |= m;
        may |= y;
      end
      if (must) check(sys_vif.irq === 1'b1, $sformatf("irq_o high with an enabled status bit set (enable %03h)", en));
      else if (!may) check(sys_vif.irq === 1'b0, $sformatf("irq_o low with no enabled status bit set (enable %03h)", en));
    endfunction

    // Register port

    function bit mapped(bit [11:0] addr);
      if (addr[1:0] != 0) return 0;
      if (addr <= REG_NEED) return 1;
      if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC) return 1;
      if (addr >= REG_ACT_N && addr <= REG_ACT_PRI_CYC) return 1;
      if (addr >= REG_ES_LO && addr <= REG_PRI_SEQ) return 1;
      return addr >= REG_SH_TAP0 && addr < 12'h200;
    endfunction

    function bit writable(bit [11:0] addr);
      if (addr == REG_CMD || addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE) return 1;
      if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC) return 1;
      return addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0;
    endfunction

    function bit refused(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      if (!mapped(addr)) return 1;
      if (!write) return 0;
      if (strb != 4'hF) return 1;
      if (!writable(addr)) return 1;
      return addr == REG_CMD && data != CMD_COMMIT && data != CMD_ABORT;
    endfunction

    function void set_values(apc_set s, bit [11:0] addr, ref cand_t c);
      c.mask = '1;
      c.value = '0;
      if (s == null) return;
      if (addr >= REG_ACT_N && addr <= REG_ACT_PRI_CYC) c.value = s.field[(addr-REG_ACT_N)/4];
      else if (addr >= REG_ACT_TAP0 && addr < 12'h200) c.value = s.tap[(addr-REG_ACT_TAP0)/4];
      else if (addr == REG_ES_LO) c.value = s.e_s[31:0];
      else if (addr == REG_ES_HI) c.value = {27'b0, s.e_s[36:32]};
      else if (addr == REG_INV_ES) c.value = leading(s.inv_es);
      else if (addr == REG_SQRT_ES) c.value = leading(s.sqrt_es);
    endfunction

    // Values a read held in cycles rs .. rc may return
    function void predict(bit [11:0] addr, longint rs, longint rc, output cand_t cands[$], output bit is_range,
                          output longint lo, output longint hi);
      cand_t c;
      int index[$];
      bit [8:0] value, known;
      cands.delete();
      is_range = 0;
      lo = 0;
      hi = 0;
      c.mask = '1;
      c.value = '0;
      if (addr == REG_ID) begin
        c.value = ID_VALUE;
      end else if (addr == REG_STATUS) begin
        // bank busy and processing bits are checked only when the engine is surely idle
        c.mask = '1;
        if (!idle_since(rs)) c.mask[4:2] = '0;
        begin
          int ia[$], ip[$];
          act_hist.visible(rs, rc, ia);
          pend_hist.visible(rs, rc, ip);
          foreach (ia[i])
            foreach (ip[j]) begin
              c.value = '0;
              c.value[0] = act_hist.sets[ia[i]] != null;
              c.value[1] = pend_hist.values[ip[j]] != 0;
              cands.push_back(c);
            end
        end
        return;
      end else if (addr == REG_IRQ_STATUS) begin
        irq_status(rs, rc, value, known);
        c.value = {23'b0, value};
        c.mask = {23'h7FFFFF, known};
      end else if (addr == REG_IRQ_ENABLE) begin
        c.value = {23'b0, irq_enable};
      end else if (addr == REG_CAUSE) begin
        c.value = cause;
      end else if (addr == REG_NEED) begin
        c.value = (need < 0) ? 0 : need;
        if (need < 0) c.mask = 32'hFF00_0000;
      end else if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC) begin
        c.value = shadow.field[(addr-REG_SH_N)/4];
      end else if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0) begin
        c.value = shadow.tap[(addr-REG_SH_TAP0)/4];
      end else if ((addr >= REG_ACT_N && addr <= REG_ACT_PRI_CYC) || (addr >= REG_ES_LO && addr <= REG_SQRT_ES) ||
                   (addr >= REG_ACT_TAP0 && addr < 12'h200)) begin
        act_hist.visible(rs, rc, index);
        foreach (index[i]) begin
          set_values(act_hist.sets[index[i]], addr, c);
          cands.push_back(c);
        end
        return;
      end else if (addr >= REG_CNT_OVERRUN && addr <= REG_CNT_FPSAT) begin
        is_range = 1;
        counter_range((addr - REG_CNT_OVERRUN) / 4, rs, rc, lo, hi);
        return;
      end else if (addr == REG_PRI_SEQ) begin
        seq_hist.visible(rs, rc, index);
        foreach (index[i]) begin
          c.value = seq_hist.values[index[i]] & 16'hFFFF;
          cands.push_back(c);
        end
        return;
      end
      cands.push_back(c);
    endfunction

    // No PRI in the engine since cycle x
    function bit idle_since(longint x);
      if (due.size() > 0 || (in_pri && open_pri.live())) return 0;
      return last_done + RELEASE_SLACK <= x;
    endfunction

    function void on_apb();
      bit write, err, ok;
      bit [11:0] addr;
      bit [31:0] wdata, rdata;
      bit [3:0] strb;
      cand_t cands[$];
      bit is_range;
      longint lo, hi;
      string text;
      int chosen;

      if (apb_vif.psel !== 1'b1) begin
        apb_open = 0;
        return;
      end
      if (apb_vif.penable !== 1'b1) begin
        apb_open = 1;
        apb_setup = cycle;
        check(apb_vif.pready === 1'b0 || apb_vif.pready === 1'b1, "pready_o known in the setup cycle");
        return;
      end
      if (!apb_open) return;
      if (apb_vif.pready !== 1'b1) return;

      apb_open = 0;
      write = apb_vif.pwrite;
      addr = apb_vif.paddr;
      wdata = apb_vif.pwdata;
      strb = apb_vif.pstrb;
      rdata = apb_vif.prdata;
      err = apb_vif.pslverr;
      text = $sformatf("APB %s %s", write ? "write" : "read", reg_name(addr));
      if (verbose) info($sformatf("%s data %08h strobes %04b PSLVERR %0d, setup in cycle %0d", text,
                                  write ? wdata : rdata, strb, err, apb_setup));
      if (write && addr == REG_CMD && wdata == CMD_COMMIT && strb == 4'hF)
        check(cycle - apb_setup == commit_cycles(shadow.n()),
              $sformatf("COMMIT at N = %0d completes in access cycle %0d, expected %0d", shadow.n(), cycle - apb_setup,
                        commit_cycles(shadow.n())));
      else
        check(cycle == apb_setup + 2, $sformatf("%s completes in its second access cycle (%0d)", text,
                                               cycle - apb_setup));

      // Refused accesses
      if (refused(write, addr, wdata, strb)) begin
        check(err === 1'b1, $sformatf("%s data %08h strobes %04b is refused with PSLVERR", text, wdata, strb));
        add_cnt(CNT_REFUSED, cycle, cycle, 1);
        refused_accesses++;
        add_irq(IRQ_REFUSED_WRITE, cycle, cycle);
        return;
      end

      // Reads
      if (!write) begin
        check(err === 1'b0, $sformatf("%s completes without PSLVERR", text));
        if (addr == REG_CMD) begin
          check(rdata === 0, $sformatf("CMD reads as zero (%08h)", rdata));
          return;
        end
        predict(addr, apb_setup + 1, apb_setup + 1, cands, is_range, lo, hi);
        if (is_range) begin
          check(rdata >= lo && rdata <= hi, $sformatf("%s = %0d, expected %0d .. %0d", text, rdata, lo, hi));
        end else begin
          ok = 0;
          foreach (cands[i]) if (((rdata ^ cands[i].value) & cands[i].mask) == 0) ok = 1;
          text = $sformatf("%s = %08h, expected", text, rdata);
          foreach (cands[i]) text = $sformatf("%s %08h/%08h", text, cands[i].value, cands[i].mask);
          check(ok, text);
        end
        return;
      end

      // Writes
      if (addr == REG_CMD && wdata == CMD_ABORT) begin
        check(err === 1'b0, "ABORT completes without PSLVERR");
        aborts++;
        if (pending != null) pend_hist.push(cycle, 0, null, 0);
        pending = null;
      end else if (addr == REG_CMD) begin
        // PENDING looks at the pending set one cycle before completion
        chosen = commit_cause(pend_held_prev);
        if (last_pri_start > apb_setup) begin
          commit_races++;
          if (verbose) info($sformatf("PRI start in access cycle %0d of a COMMIT that completes in %0d",
                                      last_pri_start - apb_setup, cycle - apb_setup));
        end
        check(err === (chosen != CAUSE_NONE), $sformatf("COMMIT of %s: PSLVERR %0d, expected cause %0d", shadow.sprint(),
                                                        err, chosen));
        if (err) commits_refused++;
        else commits_taken++;
        if (err) begin
          cause = chosen;
          add_cnt(CNT_COMMIT_REF, cycle, cycle, 1);
          add_irq(IRQ_COMMIT_REFUSED, cycle, cycle);
        end else begin
          pending = shadow.copy();
          pending.derive();
          pend_hist.push(cycle, 0, null, 1);
        end
        if (chosen == CAUSE_NONE || chosen == CAUSE_BUDGET) need = compute_need(shadow);
      end else if (addr == REG_IRQ_STATUS) begin
        check(err === 1'b0, "IRQ_STATUS write completes without PSLVERR");
        for (int b = 0; b < NUM_IRQ; b++) if (wdata[b]) clear_irq(b);
      end else if (addr == REG_IRQ_ENABLE) begin
        check(err === 1'b0, "IRQ_ENABLE write completes without PSLVERR");
        enable_before = enable_at(cycle);
        irq_enable = wdata[8:0];
        enable_cycle = cycle;
      end else if (addr >= REG_SH_N && addr <= REG_SH_PRI_CYC) begin
        check(err === 1'b0, $sformatf("%s completes without PSLVERR", text));
        shadow.set_field((addr - REG_SH_N) / 4, wdata);
      end else if (addr >= REG_SH_TAP0 && addr < REG_ACT_TAP0) begin
        check(err === 1'b0, $sformatf("%s completes without PSLVERR", text));
        shadow.tap[(addr-REG_SH_TAP0)/4] = wdata;
      end
    endfunction

    // Access cycle in which a COMMIT completes: the derivation walks min(N, 32) taps, one at N = 0
    function int commit_cycles(int n);
      int m;
      m = (n == 0) ? 1 : ((n > N_MAX) ? N_MAX : n);
      return m + 29;
    endfunction

    // First failing check of a COMMIT
    function int commit_cause(bit pending_now);
      int c;
      if (pending_now) return CAUSE_PENDING;
      c = shadow.set_cause();
      if (c != CAUSE_NONE) return c;
      return (compute_need(shadow) > shadow.pri_cycles()) ? CAUSE_BUDGET : CAUSE_NONE;
    endfunction
  endclass

  // Environment

  class apc_env;
    virtual fbk_sys_if      sys;
    virtual fbk_axis_in_if  axis_in;
    virtual fbk_axis_out_if axis_out;
    virtual fbk_apb_if      apb;
    apc_apb_agent bus;
    apc_source    source;
    apc_sink      sink;
    apc_model     model;
    longint       watchdog = 4000000;
    int           drain_limit = 2000000;

    function new(virtual fbk_sys_if sys, virtual fbk_axis_in_if axis_in, virtual fbk_axis_out_if axis_out,
                 virtual fbk_apb_if apb);
      this.sys = sys;
      this.axis_in = axis_in;
      this.axis_out = axis_out;
      this.apb = apb;
      bus = new(apb);
      source = new(axis_in);
      sink = new(axis_out);
      model = new(axis_in, axis_out, apb, sys);
    endfunction

    task start();
      bus.idle();
      source.idle();
      fork
        source.run();
        sink.run();
        monitor();
        count_cycles();
      join_none
    endtask

    task count_cycles();
      forever begin
        @(posedge sys.clk_i);
        cycle++;
        model.posedge_seen();
        if (cycle == watchdog) begin
          $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
          $fatal(1, "watchdog: %0d cycles", watchdog);
        end
      end
    endtask

    task monitor();
      forever begin
        @(negedge sys.clk_i);
        model.sample();
      end
    endtask

    task step(int n = 1);
      repeat (n) begin
        @(posedge sys.clk_i);
        #0.1;
      end
    endtask

    // Assert reset for the given cycles, then wait until the engine is out of it
    task reset(int cycles = 4);
      source.flush();
      sys.rst_ni = 1'b0;
      step(cycles);
      sys.rst_ni = 1'b1;
      step(RESET_LATENCY);
    endtask

    // Register helpers, named after the register map

    task write(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit cut;
      bus.access(1, addr, data, strb, rdata, err, cut);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit err);
      bit cut;
      bus.access(0, addr, '0, 4'h0, data, err, cut);
    endtask

    task wr(bit [11:0] addr, bit [31:0] data);
      bit err;
      write(addr, data, err);
    endtask

    task rd(bit [11:0] addr, output bit [31:0] data);
      bit err;
      read(addr, data, err);
    endtask

    task set_n(int v);
      wr(REG_SH_N, v);
    endtask

    task set_k(int v);
      wr(REG_SH_K, v);
    endtask

    task set_mode(bit alpha_half, bit gc);
      wr(REG_SH_MODE, {gc, alpha_half});
    endtask

    task set_sigma2(bit [31:0] v);
      wr(REG_SH_SIGMA2, v);
    endtask

    task set_r0(int v);
      wr(REG_SH_R0, v);
    endtask

    task set_l(int v);
      wr(REG_SH_L, v);
    endtask

    task set_m(int v);
      wr(REG_SH_M, v);
    endtask

    task set_chmask(bit [7:0] v);
      wr(REG_SH_CHMASK, v);
    endtask

    task set_pri_cycles(int v);
      wr(REG_SH_PRI_CYC, v);
    endtask

    task set_tap(int i, bit [31:0] v);
      wr(REG_SH_TAP0 + 12'(4 * i), v);
    endtask

    task irq_enable(bit [8:0] v);
      wr(REG_IRQ_ENABLE, v);
    endtask

    task irq_clear(bit [8:0] v);
      wr(REG_IRQ_STATUS, v);
    endtask

    // Shadow set, fields and taps 0 .. N-1 (or all 32)
    task write_set(apc_set s, bit all_taps = 0);
      for (int i = 0; i < NUM_FIELDS; i++) wr(REG_SH_N + 12'(4 * i), s.field[i]);
      for (int i = 0; i < N_MAX; i++) if (all_taps || i < s.n()) set_tap(i, s.tap[i]);
    endtask

    task commit(output bit err);
      write(REG_CMD, CMD_COMMIT, err);
    endtask

    task abort();
      wr(REG_CMD, CMD_ABORT);
    endtask

    // Program and commit a set, expecting it accepted
    task load(apc_set s);
      bit err;
      write_set(s);
      commit(err);
      check(!err, $sformatf("COMMIT of %s accepted", s.sprint()));
    endtask

    task read_need(output int need);
      bit [31:0] v;
      rd(REG_NEED, v);
      need = int'(v[23:0]);
    endtask

    // Every register the model tracks; the monitor checks each read
    task read_all();
      bit [31:0] v;
      rd(REG_ID, v);
      rd(REG_STATUS, v);
      rd(REG_IRQ_STATUS, v);
      rd(REG_IRQ_ENABLE, v);
      rd(REG_CAUSE, v);
      rd(REG_NEED, v);
      for (bit [11:0] a = REG_SH_N; a <= REG_SH_PRI_CYC; a += 4) rd(a, v);
      for (bit [11:0] a = REG_ACT_N; a <= REG_ACT_PRI_CYC; a += 4) rd(a, v);
      for (bit [11:0] a = REG_ES_LO; a <= REG_PRI_SEQ; a += 4) rd(a, v);
    endtask

    task read_taps();
      bit [31:0] v;
      for (int i = 0; i < N_MAX; i++) begin
        rd(REG_SH_TAP0 + 12'(4 * i), v);
        rd(REG_ACT_TAP0 + 12'(4 * i), v);
      end
    endtask

    task send(apc_pri_stim p);
      source.queue.push_back(p);
    endtask

    task wait_sent();
      while (!source.done()) step();
    endtask

    // Until every record due has left, then until unsure PRIs have had time to show
    task drain(int settle_cycles = 2000);
      longint start, last_beats;
      int quiet_for;
      wait_sent();
      start = cycle;
      while (!model.quiet() && cycle - start < drain_limit) begin
        if (model.due.size() > 0 && model.due[0].fate == PRI_UNSURE) begin
          last_beats = model.beats_out;
          quiet_for = 0;
          while (model.beats_out == last_beats && quiet_for < settle_cycles) begin
            step();
            quiet_for++;
          end
          if (model.beats_out == last_beats) model.settle();
        end else begin
          step();
        end
      end
      check(model.quiet(), $sformatf("every record due has left within %0d cycles (%0d PRIs left)", drain_limit,
                                     model.due.size()));
      if (!model.quiet()) begin
        foreach (model.due[i]) info($sformatf("PRI %0d due, fate %s, record %0d cell_index %0d", model.due[i].seq,
                                               model.due[i].fate.name(), model.due[i].rec_index,
                                               model.due[i].cell_index));
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "records still due after %0d cycles", drain_limit);
      end
      step(RELEASE_SLACK + EVENT_SLACK);
    endtask

    // After a drain every counter and bit is exact
    task check_quiet();
      bit [31:0] v;
      read_all();
      rd(REG_STATUS, v);
      check(v[4:2] == 0, $sformatf("STATUS %08h shows no bank busy and no processing when idle", v));
    endtask

    function void report_latency(string what, int pri_cycles);
      real worst;
      longint worst_seq;
      worst = 0.0;
      foreach (model.lat_value[i]) begin
        if (real'(model.lat_value[i]) / real'(pri_cycles) > worst) begin
          worst = real'(model.lat_value[i]) / real'(pri_cycles);
          worst_seq = model.lat_seq[i];
        end
      end
      info($sformatf("%s: %0d PRIs, worst TLAST to last beat %0.4f of PRI_CYCLES %0d (PRI %0d)", what,
                     model.lat_value.size(), worst, pri_cycles, worst_seq));
    endfunction

    function void finish();
      info($sformatf("%0d PRI starts, %0d output beats, %0d records, %0d records dropped for lack of a bank",
                     model.pris_started, model.beats_out, model.records_out, model.records_dropped_overrun));
      info($sformatf("%0d commits taken, %0d refused, %0d of them with a PRI start inside, %0d aborts, %0d resets",
                     model.commits_taken, model.commits_refused, model.commit_races, model.aborts, model.resets));
      info($sformatf("%0d framing beats, %0d refused accesses", model.framing_beats, model.refused_accesses));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
    endfunction
  endclass
endpackage
