// Stimulus, check tally and scene classes shared by the adaptive engine's unit testbenches
package fbk_apc_unit_tb_pkg;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;

  localparam real PI = 3.14159265358979323846;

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
    if (checks_failed <= 40) $error("[cycle %0d] %s", cycle, what);
    else if (checks_failed == 41) $display("further failures are not printed");
  endfunction

  function automatic void info(string what);
    $display("[cycle %0d] %s", cycle, what);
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

  function automatic int rand_sample();
    return int'($signed(16'($urandom)));
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  // Format words by their unbiased exponent; e_lo >= -126, e_hi <= 128
  // Exponents below the format's range give the zero word
  function automatic fp_t fp_rand(int e_lo, int e_hi, bit negative = 1'b0);
    fp_t v;
    int e;
    e = rand_range(e_lo, e_hi);
    if (e < 1 - int'(FP_BIAS)) return FP_ZERO;
    if (e > 255 - int'(FP_BIAS)) e = 255 - int'(FP_BIAS);
    v.sign = negative;
    v.exp = FP_EXP_W'(e + int'(FP_BIAS));
    v.frac = FP_FRAC_W'($urandom);
    return v;
  endfunction

  function automatic fp_t fp_rand_signed(int e_lo, int e_hi);
    return fp_rand(e_lo, e_hi, $urandom_range(0, 1));
  endfunction

  function automatic fp_t fp_pow2(int e);
    fp_t v;
    v = '0;
    v.exp = FP_EXP_W'(e + FP_BIAS);
    return v;
  endfunction

  function automatic cfp_t cfp_rand(int e_lo, int e_hi);
    cfp_t v;
    v.re = fp_rand_signed(e_lo, e_hi);
    v.im = fp_rand_signed(e_lo, e_hi);
    return v;
  endfunction

  function automatic real fp_value(fp_t v);
    real r;
    if (v.exp == 0) return 0.0;
    r = (1.0 + real'(v.frac) / real'(longint'(1) << FP_FRAC_W)) * $pow(2.0, real'(int'(v.exp) - int'(FP_BIAS)));
    return v.sign ? -r : r;
  endfunction

  function automatic string fp_str(fp_t v);
    return $sformatf("%h(%g)", v, fp_value(v));
  endfunction

  function automatic string cfp_str(cfp_t v);
    return $sformatf("(%s, %s)", fp_str(v.re), fp_str(v.im));
  endfunction

  function automatic string tag_str(apc_tag_t t);
    return $sformatf("bank %0d ctx %0d ch %0d stage %0d batch %0d", t.bank, t.ctx, t.ch, t.stage, t.batch);
  endfunction

  function automatic apc_tag_t rand_tag();
    return apc_tag_t'($urandom);
  endfunction

  typedef enum int {
    TAPS_RANDOM,
    TAPS_CHIRP,
    TAPS_PHASE,
    TAPS_SMALL,
    TAPS_EXTREME
  } taps_kind_e;

  typedef enum int {
    REC_TARGETS,
    REC_NOISE,
    REC_ZERO,
    REC_FULL
  } rec_kind_e;

  // One PRI of one channel: bound set, taps and record, with the model that computes it
  class apc_scene;
    apc_calc    calc;
    taps_kind_e taps_kind;
    rec_kind_e  rec_kind;
    real        noise_rms;
    int         targets;
    fp_t        rho0[];
    bit         rho0_sat[];
    fp_t        rho1[];
    cfp_t       x0[];
    bit         x0_sat[];

    function new(int n, int r0, int l, int m, int n_rec);
      calc = new();
      calc.n = n;
      calc.r0 = r0;
      calc.l = l;
      calc.m = m;
      calc.n_rec = n_rec;
      calc.k = 1;
      calc.alpha_half = 1'b0;
      calc.gc = 1'b0;
      calc.sigma2 = FP_ONE;
      noise_rms = 0.0;
      targets = 0;
    endfunction

    function int ext_len();
      return calc.l + 2 * (calc.n - 1);
    endfunction

    function int batches();
      return (calc.l + LANES - 1) / LANES;
    endfunction

    // Lanes with a cell of the window in batch b
    function int lanes_of(int b);
      int left;
      left = calc.l - LANES * b;
      return (left > LANES) ? LANES : left;
    endfunction

    function void make_taps(taps_kind_e kind);
      real amp, phase, bw;
      taps_kind = kind;
      amp = 32767.0 * (0.3 + 0.7 * uniform01());
      bw = 0.5 + uniform01();
      for (int i = 0; i < N_MAX; i++) begin
        calc.tap_re[i] = 0;
        calc.tap_im[i] = 0;
      end
      for (int i = 0; i < calc.n; i++) begin
        case (kind)
          TAPS_CHIRP: begin
            phase = PI * bw * (i - calc.n / 2.0) * (i - calc.n / 2.0) / calc.n;
            calc.tap_re[i] = clip16(amp * $cos(phase));
            calc.tap_im[i] = clip16(amp * $sin(phase));
          end
          TAPS_PHASE: begin
            calc.tap_re[i] = $urandom_range(0, 1) ? clip16(amp) : -clip16(amp);
            calc.tap_im[i] = 0;
          end
          TAPS_SMALL: begin
            calc.tap_re[i] = rand_range(-7, 7);
            calc.tap_im[i] = rand_range(-7, 7);
          end
          TAPS_EXTREME: begin
            calc.tap_re[i] = $urandom_range(0, 3) == 0 ? 32767 : -32768;
            calc.tap_im[i] = $urandom_range(0, 3) == 0 ? 32767 : -32768;
          end
          default: begin
            calc.tap_re[i] = rand_sample();
            calc.tap_im[i] = rand_sample();
          end
        endcase
      end
      // an all-zero waveform has no energy
      if (calc.tap_re[0] == 0 && calc.tap_im[0] == 0) calc.tap_re[0] = 1;
    endfunction

    // Point targets over noise, some of them close together, so that the matrices are ill-conditioned
    function void make_record(rec_kind_e kind);
      real yr[], yi[];
      int span_lo, span_hi, spot;
      real gain, phase, sr, si;
      rec_kind = kind;
      calc.raw_re.delete();
      calc.raw_im.delete();
      yr = new[calc.n_rec];
      yi = new[calc.n_rec];
      noise_rms = (kind == REC_ZERO) ? 0.0 : $pow(2.0, rand_range(0, 6)) * (0.5 + uniform01());
      foreach (yr[t]) begin
        yr[t] = noise_rms * gauss();
        yi[t] = noise_rms * gauss();
      end
      targets = 0;
      if (kind == REC_TARGETS) begin
        span_lo = calc.r0 - 2 * calc.n;
        span_hi = calc.r0 + calc.l + calc.n;
        targets = rand_range(1, 6);
        for (int j = 0; j < targets; j++) begin
          spot = (j > 0 && $urandom_range(0, 2) == 0) ? spot + rand_range(1, 3) : rand_range(span_lo, span_hi);
          gain = $pow(10.0, -uniform01() * 3.5);
          phase = 2.0 * PI * uniform01();
          for (int i = 0; i < calc.n; i++) begin
            if (spot + i < 0 || spot + i >= calc.n_rec) continue;
            sr = calc.tap_re[i] * $cos(phase) - calc.tap_im[i] * $sin(phase);
            si = calc.tap_re[i] * $sin(phase) + calc.tap_im[i] * $cos(phase);
            yr[spot+i] += gain * sr;
            yi[spot+i] += gain * si;
          end
        end
      end
      foreach (yr[t]) begin
        if (kind == REC_FULL) begin
          calc.raw_re.push_back(rand_sample());
          calc.raw_im.push_back(rand_sample());
        end else if (kind == REC_ZERO) begin
          calc.raw_re.push_back(0);
          calc.raw_im.push_back(0);
        end else begin
          calc.raw_re.push_back(clip16(yr[t]));
          calc.raw_im.push_back(clip16(yi[t]));
        end
      end
    endfunction

    // Loading at the noise power times a factor, kept inside the register's range
    function void set_loading(real factor);
      real p;
      p = 2.0 * noise_rms * noise_rms * factor;
      if (p < $pow(2.0, -16)) p = $pow(2.0, -16) * (1.0 + uniform01());
      if (p > $pow(2.0, 40)) p = $pow(2.0, 40);
      calc.sigma2 = apc_fp::from_real(p);
    endfunction

    // Stage 0 on the extended window
    function void run_mf();
      int len;
      bit sat;
      len = ext_len();
      x0 = new[len];
      x0_sat = new[len];
      rho0 = new[len];
      rho0_sat = new[len];
      for (int pos = 0; pos < len; pos++) begin
        x0[pos] = calc.mf(pos, sat);
        x0_sat[pos] = sat;
        rho0[pos] = calc.rho(x0[pos], sat);
        rho0_sat[pos] = sat;
      end
    endfunction

    // Stage 1 on the model, batch by batch: rho_1 on the window's cells, rho_0 elsewhere
    function void run_stage1();
      apc_calc::dwin_t w;
      bit col_sat[DWIN_COLS];
      fp_t q, rho, rho_new;
      cfp_t g, x, o;
      bit clamp, sat;
      int keep_k;
      keep_k = calc.k;
      calc.k = 2;
      rho1 = rho0;
      for (int b = 0; b < batches(); b++) begin
        calc.lag_window(rho0, b, w, col_sat);
        for (int p = 0; p < lanes_of(b); p++) begin
          calc.solve_cell(w, p, q, g, rho, clamp, sat);
          calc.estimate(1, q, g, rho, x, rho_new, o, sat);
          rho1[LANES * b + p + calc.n - 1] = rho_new;
        end
      end
      calc.k = keep_k;
    endfunction

    function apc_set_t set_word();
      apc_set_t s;
      s.n = N_W'(calc.n);
      s.k = K_W'(calc.k);
      s.alpha_half = calc.alpha_half;
      s.gc = calc.gc;
      s.sigma2 = calc.sigma2;
      s.r0 = POS_W'(calc.r0);
      s.l = L_W'(calc.l);
      s.m = POS_W'(calc.m);
      s.n_rec = (POS_W + 1)'(calc.n_rec);
      s.inv_es = calc.inv_es;
      s.sqrt_es = calc.sqrt_es;
      s.chmask = '1;
      s.seq = SEQ_W'($urandom);
      return s;
    endfunction

    // Taps past N hold junk, which no unit may use
    function apc_taps_t taps_word();
      apc_taps_t t;
      for (int i = 0; i < N_MAX; i++) begin
        t[i].re = (i < calc.n) ? SAMPLE_W'(calc.tap_re[i]) : SAMPLE_W'($urandom);
        t[i].im = (i < calc.n) ? SAMPLE_W'(calc.tap_im[i]) : SAMPLE_W'($urandom);
      end
      return t;
    endfunction

    function string name();
      return $sformatf("N %0d R0 %0d L %0d M %0d n_rec %0d K %0d alpha %s GC %0d sigma2 %s taps %s record %s",
                       calc.n, calc.r0, calc.l, calc.m, calc.n_rec, calc.k, calc.alpha_half ? "1/2" : "1",
                       calc.gc, fp_str(calc.sigma2), taps_kind.name(), rec_kind.name());
    endfunction
  endclass

  // Another channel of the same PRI: the set and taps of the first, a record of its own
  function automatic apc_scene sibling(apc_scene first, rec_kind_e rec);
    apc_scene s;
    s = new(first.calc.n, first.calc.r0, first.calc.l, first.calc.m, first.calc.n_rec);
    s.calc.k = first.calc.k;
    s.calc.alpha_half = first.calc.alpha_half;
    s.calc.gc = first.calc.gc;
    s.taps_kind = first.taps_kind;
    for (int i = 0; i < N_MAX; i++) begin
      s.calc.tap_re[i] = first.calc.tap_re[i];
      s.calc.tap_im[i] = first.calc.tap_im[i];
    end
    s.make_record(rec);
    s.calc.sigma2 = first.calc.sigma2;
    s.calc.derive();
    return s;
  endfunction

  // A scene of random size around a window of L cells
  function automatic apc_scene new_scene(int n, int l, taps_kind_e taps, rec_kind_e rec, int r0 = -1, int m = -1,
                                         int n_rec = -1);
    apc_scene s;
    if (r0 < 0) r0 = ($urandom_range(0, 3) == 0) ? 0 : rand_range(0, 200);
    if (r0 + l > POS_MAX) r0 = POS_MAX - l;
    if (n_rec < 0) n_rec = r0 + l + 2 * (n - 1) + rand_range(-n, 3 * n);
    if (n_rec < 1) n_rec = 1;
    if (m < 0) m = ($urandom_range(0, 2) == 0) ? 0 : rand_range(0, r0 + n);
    s = new(n, r0, l, m, n_rec);
    s.make_taps(taps);
    s.make_record(rec);
    s.set_loading($pow(10.0, uniform01() * 2.0 - 1.0));
    s.calc.derive();
    return s;
  endfunction
endpackage
