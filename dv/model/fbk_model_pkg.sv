// Bit-exact transaction-level model of the pulse-compression engine
package fbk_model_pkg;
  import fbk_pkg::*;

  typedef struct {
    logic [63:0] tdata;
    logic [19:0] tuser;
    logic        tlast;
  } out_beat_t;

  typedef struct {
    longint re;
    longint im;
  } cpx_t;

  typedef cpx_t cpx_arr_t[];
  typedef fold_t fold_arr_t[];
  typedef bit signed [127:0] wide_t;

  // Arithmetic helpers

  function automatic longint rnd(longint x, int s);
    if (s > 0) return (x + (longint'(1) <<< (s - 1))) >>> s;
    return x <<< (-s);
  endfunction

  function automatic wide_t rnd_wide(wide_t x, int s);
    if (s > 0) return (x + (wide_t'(1) <<< (s - 1))) >>> s;
    return x <<< (-s);
  endfunction

  function automatic int bitlen(wide_t x);
    int b;
    b = 0;
    while (x > 0) begin
      x = x >>> 1;
      b++;
    end
    return b;
  endfunction

  function automatic longint labs(longint x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic longint l1(cpx_t x);
    return labs(x.re) + labs(x.im);
  endfunction

  function automatic int brev(int t, int n);
    int r;
    r = 0;
    for (int b = 0; b < n; b++) r |= ((t >> b) & 1) << (n - 1 - b);
    return r;
  endfunction

  function automatic wide_t wmin(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  // Short float, rounded up

  function automatic fl8_t f8(longint x);
    fl8_t f;
    int e;
    longint m;
    if (x < 256) begin
      f.mant = x[7:0];
      f.exp = '0;
      return f;
    end
    e = bitlen(x) - 8;
    m = (x + (longint'(1) <<< e) - 1) >>> e;
    if (m == 256) begin
      m = 128;
      e++;
    end
    f.mant = m[7:0];
    f.exp = e[FL_EXP_W-1:0];
    return f;
  endfunction

  function automatic longint f8_val(fl8_t f);
    return longint'(f.mant) <<< f.exp;
  endfunction

  // Twiddle table

  localparam int TW_Q = 4096;
  int tw_cos[0:TW_Q];
  bit tw_built = 1'b0;

  function automatic void tw_build();
    real v;
    if (tw_built) return;
    for (int i = 0; i <= TW_Q; i++) begin
      v = $cos(3.141592653589793 * i / (2.0 * TW_Q)) * 262144.0;
      if (v >= 0.0) tw_cos[i] = int'($floor(v + 0.5));
      else tw_cos[i] = -int'($floor(-v + 0.5));
    end
    tw_built = 1'b1;
  endfunction

  function automatic cpx_t w16(int e);
    cpx_t w;
    int h, r;
    tw_build();
    h = e >> 12;
    r = e % 4096;
    case (h)
      0: begin w.re = tw_cos[r];         w.im = -tw_cos[TW_Q - r]; end
      1: begin w.re = -tw_cos[TW_Q - r]; w.im = -tw_cos[r];        end
      2: begin w.re = -tw_cos[r];        w.im = tw_cos[TW_Q - r];  end
      default: begin w.re = tw_cos[TW_Q - r]; w.im = tw_cos[r];    end
    endcase
    return w;
  endfunction

  function automatic cpx_t twiddle(int e, int len);
    return w16(e * (16384 / len));
  endfunction

  function automatic cpx_t tw_mul(cpx_t x, cpx_t w, bit inverse);
    cpx_t y;
    if (inverse) w.im = -w.im;
    y.re = rnd(x.re * w.re - x.im * w.im, TW_FRAC);
    y.im = rnd(x.re * w.im + x.im * w.re, TW_FRAC);
    return y;
  endfunction

  // Radix-2² transform core, input already in bit-reversed order.
  // peak returns the largest component magnitude after any twiddle or butterfly.
  function automatic cpx_arr_t sdf_core(cpx_arr_t a, int n, bit inverse, bit [INV_MAX_LOG2-1:0] shift,
                                        output longint peak);
    int len, half;
    cpx_t u, v, sum, dif;
    len = 1 << n;
    peak = 0;
    for (int s = 1; s <= n; s++) begin
      // twiddles before a stage pair or the lone last stage
      if ((s % 2 == 1) && (s > 1)) begin
        if (s + 1 <= n) begin
          int q, blk, kmask;
          q = (s - 1) / 2;
          blk = 1 << (2 * q + 2);
          kmask = (1 << (2 * q)) - 1;
          for (int idx = 0; idx < len; idx++) begin
            int off, c, k, m;
            off = idx & (blk - 1);
            c = off >> (2 * q);
            k = off & kmask;
            m = ((c & 1) << 1) | (c >> 1);
            if (m * k != 0) begin
              a[idx] = tw_mul(a[idx], twiddle(m * k, blk), inverse);
              if (labs(a[idx].re) > peak) peak = labs(a[idx].re);
              if (labs(a[idx].im) > peak) peak = labs(a[idx].im);
            end
          end
        end else begin
          for (int k = 1; k < len / 2; k++) begin
            a[len / 2 + k] = tw_mul(a[len / 2 + k], twiddle(k, len), inverse);
            if (labs(a[len / 2 + k].re) > peak) peak = labs(a[len / 2 + k].re);
            if (labs(a[len / 2 + k].im) > peak) peak = labs(a[len / 2 + k].im);
          end
        end
      end

      // butterflies
      half = 1 << (s - 1);
      for (int base = 0; base < len; base += 2 * half) begin
        for (int k = 0; k < half; k++) begin
          u = a[base + k];
          v = a[base + k + half];
          if ((s % 2 == 0) && (k >= half / 2)) begin
            longint t;
            t = v.re;
            if (inverse) begin
              v.re = -v.im;
              v.im = t;
            end else begin
              v.re = v.im;
              v.im = -t;
            end
          end
          sum.re = u.re + v.re;
          sum.im = u.im + v.im;
          dif.re = u.re - v.re;
          dif.im = u.im - v.im;
          if (!inverse || shift[s-1]) begin
            sum.re = rnd(sum.re, 1);
            sum.im = rnd(sum.im, 1);
            dif.re = rnd(dif.re, 1);
            dif.im = rnd(dif.im, 1);
          end
          a[base + k] = sum;
          a[base + k + half] = dif;
          if (labs(sum.re) > peak) peak = labs(sum.re);
          if (labs(sum.im) > peak) peak = labs(sum.im);
          if (labs(dif.re) > peak) peak = labs(dif.re);
          if (labs(dif.im) > peak) peak = labs(dif.im);
        end
      end
    end
    return a;
  endfunction

  // Record input shift: the largest kept sample brought to 2^14 or above
  function automatic int input_shift(cpx_arr_t rec);
    longint m;
    int len;
    m = 0;
    foreach (rec[p]) begin
      if (labs(rec[p].re) > m) m = labs(rec[p].re);
      if (labs(rec[p].im) > m) m = labs(rec[p].im);
    end
    len = 0;
    while (m >= (longint'(1) << len)) len++;
    return (len < 15) ? 15 - len : 0;
  endfunction

  // Forward transform of a record r[0 .. 2^n - 1]
  function automatic cpx_arr_t fwd_transform(cpx_arr_t rec, int n, int in_shift = 0);
    cpx_arr_t a;
    longint peak;
    a = new[1 << n];
    for (int t = 0; t < (1 << n); t++) begin
      a[t].re = rec[brev(t, n)].re <<< (FWD_FRAC + in_shift);
      a[t].im = rec[brev(t, n)].im <<< (FWD_FRAC + in_shift);
    end
    return sdf_core(a, n, 1'b0, '0, peak);
  endfunction

  // Real-input split of Z in place, Y[0] = Z[0]
  function automatic cpx_arr_t real_split(cpx_arr_t z, int n);
    cpx_arr_t y;
    int len;
    len = 1 << n;
    y = new[len];
    y[0] = z[0];
    for (int k = 1; k < len; k++) begin
      cpx_t sum, dif, t;
      sum.re = z[k].re + z[len - k].re;
      sum.im = z[k].im - z[len - k].im;
      dif.re = z[k].re - z[len - k].re;
      dif.im = z[k].im + z[len - k].im;
      t = tw_mul(dif, twiddle(k, 2 * len), 1'b0);
      y[k].re = rnd(sum.re + t.im, 1);
      y[k].im = rnd(sum.im - t.re, 1);
    end
    return y;
  endfunction

  // Spectrum the statistics and the multiplier see: Z in complex mode, the split in real mode
  function automatic cpx_arr_t fwd_spectrum(cpx_arr_t rec, int n, bit real_mode, int in_shift = 0);
    cpx_arr_t z;
    z = fwd_transform(rec, n, in_shift);
    return real_mode ? real_split(z, n) : z;
  endfunction

  // Inverse transform of a frame given in natural index order x[j]
  function automatic cpx_arr_t inv_transform(cpx_arr_t x, int n, bit [INV_MAX_LOG2-1:0] shift,
                                             output longint peak);
    cpx_arr_t a;
    a = new[1 << n];
    for (int t = 0; t < (1 << n); t++) a[t] = x[brev(t, n)];
    return sdf_core(a, n, 1'b1, shift, peak);
  endfunction

  // Scaling schedule
  function automatic bit [INV_MAX_LOG2-1:0] schedule(wide_t pb, wide_t sb, int n, int sh, output int k);
    bit [INV_MAX_LOG2-1:0] mask;
    mask = '0;
    k = 0;
    for (int s = 1; s <= n; s++) begin
      if (wmin(pb <<< s, sb) > (wide_t'(1) <<< (INV_LIMIT_LOG2 + sh + k))) begin
        mask[s-1] = 1'b1;
        k++;
      end
    end
    return mask;
  endfunction

  // Record statistics against folded tables
  function automatic void record_stats(cpx_arr_t y, fold_arr_t fold, output wide_t peak, output wide_t sum);
    wide_t term;
    peak = 0;
    sum = 0;
    foreach (y[k]) begin
      fl8_t f;
      f = f8(l1(y[k]));
      term = wide_t'(f8_val(f)) * wide_t'(f8_val(fold[k].peak));
      if (term > peak) peak = term;
      sum += wide_t'(f8_val(f)) * wide_t'(f8_val(fold[k].sum));
    end
  endfunction

  // Reciprocal square root, g = sqrt(U / E) = gm * 2^eg
  function automatic void rsqrt(longint energy, int u_log2, output int gm, output int eg);
    wide_t lhs, rhs, e;
    int t;
    real guess;
    e = energy;
    eg = 0;
    while ((wide_t'(1) <<< (u_log2 - 2 * eg)) < (e <<< 34)) eg--;
    t = u_log2 - 2 * eg + 2;
    rhs = wide_t'(1) <<< t;
    guess = $sqrt((2.0 ** u_log2) / $itor(energy)) * (2.0 ** (-eg));
    gm = int'($floor(guess + 0.5));
    forever begin
      lhs = wide_t'(2 * (gm + 1) - 1);
      if (lhs * lhs * e <= rhs) gm++;
      else break;
    end
    forever begin
      lhs = wide_t'(2 * gm - 1);
      if (lhs * lhs * e > rhs) gm--;
      else break;
    end
    if (gm == (1 << GM_W)) begin
      gm = 1 << (GM_W - 1);
      eg++;
    end
  endfunction

  // Waveform commit result
  class fbk_wave_result;
    int        nfft_log2;
    int        u_log2;
    int        l_u;
    longint    energy;
    int        gm;
    int        eg;
    wide_t     pb;
    wide_t     sb;
    int        kw;
    bit [INV_MAX_LOG2-1:0] shift;
    longint    inv_peak;
    cpx_arr_t  ow;
    longint    pk;
    int        sa;
    int        ea;
    cpx_arr_t  ast;
    fold_arr_t fold;
    bit [GAIN_W-1:0] gain[];

    function void compute(cpx_arr_t replica, int nfft_log2_i, int u_log2_i, int l_u_i);
      cpx_arr_t x;
      int nt, nf;
      nfft_log2 = nfft_log2_i;
      u_log2 = u_log2_i;
      l_u = l_u_i;
      nf = 1 << nfft_log2;
      nt = nf << u_log2;

      // pre-pass
      energy = 0;
      pb = 0;
      sb = 0;
      x = new[nt];
      for (int j = 0; j < nt; j++) begin
        x[j].re = 0;
        x[j].im = 0;
        if (j < l_u) begin
          energy += replica[j].re * replica[j].re + replica[j].im * replica[j].im;
          x[j].re = replica[j].re <<< WF_SHIFT;
          x[j].im = -(replica[j].im <<< WF_SHIFT);
          if (l1(x[j]) > pb) pb = l1(x[j]);
          sb += l1(x[j]);
        end
      end
      if (energy == 0) return;
      rsqrt(energy, u_log2, gm, eg);

      // waveform frame
      shift = schedule(pb, sb, nfft_log2 + u_log2, 0, kw);
      ow = inv_transform(x, nfft_log2 + u_log2, shift, inv_peak);

      // post-pass
      pk = 0;
      foreach (ow[j]) begin
        if (labs(ow[j].re) > pk) pk = labs(ow[j].re);
        if (labs(ow[j].im) > pk) pk = labs(ow[j].im);
      end
      sa = bitlen(pk) - MANT_PEAK_LOG2;
      ea = sa + kw - WF_SHIFT;
      ast = new[nt];
      foreach (ow[j]) begin
        ast[j].re = rnd(ow[j].re, sa);
        ast[j].im = rnd(ow[j].im, sa);
      end
      fold = new[nf];
      for (int k = 0; k < nf; k++) begin
        longint amax, asum;
        amax = 0;
        asum = 0;
        for (int v = 0; v < (1 << u_log2); v++) begin
          if (l1(ast[k + v * nf]) > amax) amax = l1(ast[k + v * nf]);
          asum += l1(ast[k + v * nf]);
        end
        fold[k].peak = f8(amax);
        fold[k].sum = f8(asum);
      end
    endfunction
  endclass

  // One channel record from acceptance to egress
  class fbk_record_result;
    cpx_arr_t rec;
    cpx_arr_t spec;
    wide_t    peak;
    wide_t    sum;
    wide_t    pb;
    wide_t    sb;
    int       in_shift;
    int       sh;
    int       ep;
    int       k;
    int       exp_rec;
    bit [INV_MAX_LOG2-1:0] shift;
    longint   inv_peak;
    cpx_arr_t pm;
    cpx_arr_t o;
    bit [63:0] bin_data[];
    bit        bin_sat[];
    int        first_bin;
    int        last_bin;
    wide_t     noise_sum;
    int        noise_count;
  endclass

  // Record r[] of one channel from its kept samples
  function automatic cpx_arr_t build_record(cpx_arr_t samples, int kept, regset_t rs, wavecfg_t wc);
    cpx_arr_t r;
    int nf, un, fill, m, nrec;
    nf = 1 << wc.nfft_log2;
    un = 1 << wc.u_log2;
    m = rs.m;
    nrec = rs.n_rec;
    fill = (int'(wc.l_u) - 1 + un - 1) / un;
    r = new[nf];
    foreach (r[p]) begin
      r[p].re = 0;
      r[p].im = 0;
    end
    for (int p = m; p < kept; p++) r[p] = samples[p];
    if (!rs.zmf && !(m == 0 && nrec == nf)) begin
      for (int q = nrec; q < nrec + fill; q++) r[q % nf] = r[q - (nrec - m)];
    end
    return r;
  endfunction

  function automatic longint sat32(wide_t x, output bit sat);
    sat = 1'b0;
    if (x > 64'sh7fff_ffff) begin
      sat = 1'b1;
      return 64'sh7fff_ffff;
    end
    if (x < -64'sh8000_0000) begin
      sat = 1'b1;
      return -64'sh8000_0000;
    end
    return longint'(x);
  endfunction

  // Multiplier, inverse and egress of one record with its slot
  function automatic fbk_record_result compute_record(cpx_arr_t rec, regset_t rs, fbk_wave_result slot);
    fbk_record_result res;
    cpx_arr_t prod_in;
    int nf, nt, nlog2;
    res = new();
    res.rec = rec;
    nf = 1 << slot.nfft_log2;
    nt = nf << slot.u_log2;
    nlog2 = slot.nfft_log2 + slot.u_log2;

    res.in_shift = input_shift(rec);
    res.spec = fwd_spectrum(rec, slot.nfft_log2, rs.real_mode, res.in_shift);
    record_stats(res.spec, slot.fold, res.peak, res.sum);

    // mantissa shift and product
    res.pb = res.peak * slot.gm;
    res.sb = res.sum * slot.gm;
    res.sh = 0;
    while (res.pb > (wide_t'(1) <<< (MANT_PEAK_LOG2 + res.sh))) res.sh++;
    res.pm = new[nt];
    for (int j = 0; j < nt; j++) begin
      cpx_t y, a;
      wide_t pr, pi;
      y = res.spec[j % nf];
      a = slot.ast[j];
      pr = wide_t'(y.re * a.re - y.im * a.im) * slot.gm;
      pi = wide_t'(y.re * a.im + y.im * a.re) * slot.gm;
      res.pm[j].re = longint'(rnd_wide(pr, res.sh));
      res.pm[j].im = longint'(rnd_wide(pi, res.sh));
    end
    res.ep = (slot.nfft_log2 - FWD_FRAC - res.in_shift) + slot.ea + slot.eg + res.sh;

    // inverse
    res.shift = schedule(res.pb, res.sb, nlog2, res.sh, res.k);
    res.o = inv_transform(res.pm, nlog2, res.shift, res.inv_peak);
    res.exp_rec = res.ep + res.k - nlog2;

    // egress alignment, blind-range gain and window
    res.first_bin = rs.zmf ? 0 : (int'(rs.m) << slot.u_log2);
    res.last_bin = (int'(rs.n_rec) << slot.u_log2) - 1;
    res.bin_data = new[nt];
    res.bin_sat = new[nt];
    for (int i = 0; i < nt; i++) begin
      bit sat_re, sat_im;
      longint vre, vim;
      if (rs.zmf && i < (int'(rs.m) << slot.u_log2)) begin
        wide_t g;
        g = 0;
        if (i < slot.gain.size()) g = wide_t'(slot.gain[i]);
        else $error("model: gain entry %0d read beyond the slot's table", i);
        vre = sat32(rnd_wide(wide_t'(res.o[i].re) * g, GAIN_FRAC - (res.exp_rec + OUT_FRAC)), sat_re);
        vim = sat32(rnd_wide(wide_t'(res.o[i].im) * g, GAIN_FRAC - (res.exp_rec + OUT_FRAC)), sat_im);
      end else begin
        vre = sat32(rnd_wide(res.o[i].re, -(res.exp_rec + OUT_FRAC)), sat_re);
        vim = sat32(rnd_wide(res.o[i].im, -(res.exp_rec + OUT_FRAC)), sat_im);
      end
      res.bin_data[i] = {vim[31:0], vre[31:0]};
      res.bin_sat[i] = sat_re | sat_im;
    end

    // noise gate over the emitted bins
    res.noise_sum = 0;
    res.noise_count = 0;
    for (int i = res.first_bin; i <= res.last_bin; i++) begin
      wide_t vre, vim;
      if (i < int'(rs.gate_start) || i >= int'(rs.gate_start) + int'(rs.gate_len)) continue;
      vre = wide_t'(signed'(res.bin_data[i][31:0]));
      vim = wide_t'(signed'(res.bin_data[i][63:32]));
      res.noise_sum += vre * vre + vim * vim;
      res.noise_count++;
    end
    return res;
  endfunction

  // Bookkeeping of predicted output, used for counters that depend on egress timing
  class fbk_pri_info;
    bit [SEQ_W-1:0] seq;
    int  beats;
    int  records;
    int  sat_emitted;
    int  sat_all;
    bit  short_pri;
    bit  dropped;
    longint close_cycle;
    int  record_end[$];   // cumulative beat count at the end of each record
    int  record_chan[$];
    wide_t record_noise[$];
    int  record_noise_count[$];
    bit  slot;
    bit  short_counted;
  endclass

  // A cause counted and raised some cycles after the port event behind it: an input beat, or the end
  // of a table burst
  class fbk_stream_event;
    longint      due;
    longint      beat_cycle;
    int          cause;
    fbk_pri_info pri;
  endclass

  // What a register read returns: the value held in its first access cycle
  typedef struct packed {
    bit [IRQ_W-1:0] irq;
    bit [IRQ_W-1:0] enable;
    int             framing;
    int             inact;
    int             short_pri;
    int             refused;
    int             wlast;
  } reg_view_t;

  // Registers that a PRI start changes, as they were just before it
  typedef struct packed {
    bit [SEQ_W-1:0] seq;
    bit             act_valid;
    bit             act_slot;
    regset_t        act_rs;
  } start_regs_t;

  // The model cannot see when a computation ends or when a RETIRED slot drains. While SHADOW_READY
  // is enabled and clear, and every other enabled cause is known to be low, the testbench's sample
  // of irq_o in every cycle gives the exact cycle a slot becomes READY. Otherwise the model takes
  // every STATUS read as the truth for those transitions (after checking that they are legal), and
  // CAUSE reads for the outcome of a computation, so tests must poll STATUS before relying on such
  // a transition. STATUS itself is predicted exactly, with the lags the interface gives after a PRI
  // start and after READY, and every other read returns what was held in its first access cycle. Values that depend on that timing, or on points the interface leaves open,
  // are returned with pred_valid low and checked here against every allowed value.
  // Overrun drops cannot be predicted either: the scoreboard reports them through drop_head_pri().
  // Noise publishes are tracked from reset through irq_o. While NOISE_READY is enabled and clear,
  // and every other enabled cause is known to be low, irq_o rises in the cycle after a publish, so
  // the model learns each publish cycle and checks NOISE_LO reads exactly. Tracking is lost until
  // the next reset once a record could have published in a cycle irq_o could not show, or a PRI
  // was dropped for lack of a record bank. From then on a record's estimate counts as published
  // once a later record has left egress, or once expected[] is empty. A test that reads the noise registers without tracking must therefore drain the
  // output and wait a few cycles first. Before that, each read is checked against every value it
  // may hold.
  class fbk_model;
    out_beat_t expected[$];

    // Last record computed, for debugging a mismatch
    fbk_record_result last_record;

    // Shadow registers
    bit [11:0] sh_m;
    bit [12:0] sh_nrec;
    bit [1:0]  sh_mode;
    bit [7:0]  sh_chmask;
    bit [14:0] sh_gate_st;
    bit [14:0] sh_gate_len;
    bit [23:0] sh_pri_cyc;
    bit [3:0]  sh_nfft;
    bit [1:0]  sh_u;
    bit [14:0] sh_lu;

    // Sets and slots
    bit        act_valid;
    bit        act_slot;
    regset_t   act_rs;
    bit        pend_valid;
    bit        pend_wave;
    bit        pend_slot;
    regset_t   pend_rs;
    slot_state_e slot_state[2];
    wavecfg_t  slot_cfg[2];
    fbk_wave_result slot_res[2];       // published once READY
    fbk_wave_result slot_calc[2];      // computed at the waveform commit
    bit        slot_aborted[2];
    cpx_t      replica[2][INV_MAX_N];
    bit [15:0] gain[2][GAIN_MAX_N];
    int        rep_len[2];
    int        gain_len[2];

    // Interrupts and cause; irq_event holds the bits set by events of the current cycle
    bit [IRQ_W-1:0] irq_val;
    bit [IRQ_W-1:0] irq_unknown;
    bit [IRQ_W-1:0] irq_event;
    bit [IRQ_W-1:0] irq_event_prev;
    bit [IRQ_W-1:0] irq_enable;
    bit        ready_irq_taken;
    bit        refuse_irq_taken;
    bit [3:0]  cause_cands[$];
    bit [3:0]  cause_future[$];

    // Counters
    int        cnt_refused;
    int        cnt_wlast;
    int        cnt_framing;
    int        cnt_inact;
    int        cnt_short;
    int        overrun_known;
    bit [SEQ_W-1:0] pri_seq;

    // Events not yet due, and the register view of this cycle and of the last
    fbk_stream_event stream_events[$];
    reg_view_t view_now;
    reg_view_t view_prev;

    // Noise registers: published values, the words captured by a NOISE_LO read, and how
    // many records (in output order, dropped PRIs left out) have surely published
    wide_t     noise_sum[NUM_CH];
    int        noise_count[NUM_CH];
    wide_t     noise_cap_sum[NUM_CH][$];
    int        noise_cap_count[NUM_CH][$];
    int        noise_applied;
    int        noise_clear_upto;

    // Publishes seen on irq_o: the cycle of the last one, each channel's value before its last one
    // and the cycle from which the new value is held, and how many NOISE_LO reads met a publish
    bit        noise_tracked;
    bit        noise_seen_any;
    longint    noise_last_publish;
    wide_t     noise_prev_sum[NUM_CH];
    int        noise_prev_count[NUM_CH];
    longint    noise_held_from[NUM_CH];
    int        noise_meets;

    // Ingress
    bit        pri_open;
    bit        pri_accepted;
    bit [SEQ_W-1:0] pri_cur_seq;
    int        pri_beats;
    regset_t   pri_rs;
    bit        pri_slot;
    cpx_t      pri_samples[NUM_CH][$];

    // Output bookkeeping
    fbk_pri_info pris[$];
    longint    beats_pushed;

    // Cycle count, recent PRI starts with STATUS as it was just before each, the cycle irq_o first
    // showed each slot READY, and the cycle SWAP_DONE is set for the last swap
    longint    cycles;
    longint    start_cycles[$];
    bit [31:0] start_before[$];
    start_regs_t start_regs[$];
    longint    ready_cycle[2];
    longint    swap_done_at;

    // Retired slots: the swap cycle, PRIs accepted while ACTIVE, when the last of them closed, and the
    // FREE of a slot retired with none of them (due cycle, and the cycle it was set)
    longint    retire_cycle[2];
    int        slot_pris[2];
    longint    slot_last_close[2];
    longint    free_due[2];
    longint    free_event[2];

    // A PRI start that may meet READY. A slot is READY from the edge before irq_o first shows it, and
    // a TUSER beat on that edge already swaps, but the model only learns that edge from irq_o one cycle
    // later. The start is therefore taken without the swap and held with the state from before it, and
    // redone with the swap if irq_o rises in the next cycle.
    bit        held;
    longint    held_cycle;
    bit [255:0] held_tdata;
    bit        held_tlast;
    bit        held_write;
    bit        held_act_valid;
    bit        held_act_slot;
    regset_t   held_act_rs;
    bit        held_pend_valid;
    bit        held_pend_wave;
    bit        held_pend_slot;
    regset_t   held_pend_rs;
    slot_state_e held_slot_state[2];
    bit [SEQ_W-1:0] held_pri_seq;
    int        held_slot_pris[2];

    function new();
      for (int s = 0; s < 2; s++) begin
        slot_res[s] = null;
        slot_calc[s] = null;
        rep_len[s] = 0;
        gain_len[s] = 0;
      end
      reset();
    endfunction

    function void reset();
      expected.delete();
      pris.delete();
      beats_pushed = 0;
      sh_m = '0;
      sh_nrec = '0;
      sh_mode = '0;
      sh_chmask = '0;
      sh_gate_st = '0;
      sh_gate_len = '0;
      sh_pri_cyc = '0;
      sh_nfft = '0;
      sh_u = '0;
      sh_lu = '0;
      act_valid = 1'b0;
      act_slot = 1'b0;
      act_rs = '0;
      pend_valid = 1'b0;
      pend_wave = 1'b0;
      pend_slot = 1'b0;
      pend_rs = '0;
      for (int s = 0; s < 2; s++) begin
        slot_state[s] = SLOT_FREE;
        slot_cfg[s] = '0;
        slot_aborted[s] = 1'b0;
        rep_len[s] = 0;
        gain_len[s] = 0;
      end
      irq_val = '0;
      irq_unknown = '0;
      irq_event = '0;
      irq_event_prev = '0;
      irq_enable = '0;
      ready_irq_taken = 1'b0;
      refuse_irq_taken = 1'b0;
      cause_cands.delete();
      cause_cands.push_back(CAUSE_NONE);
      cause_future.delete();
      cnt_refused = 0;
      cnt_wlast = 0;
      cnt_framing = 0;
      cnt_inact = 0;
      cnt_short = 0;
      overrun_known = 0;
      pri_seq = '0;
      stream_events.delete();
      view_now = '0;
      view_prev = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        noise_sum[c] = 0;
        noise_count[c] = 0;
        noise_cap_sum[c].delete();
        noise_cap_sum[c].push_back(0);
        noise_cap_count[c].delete();
        noise_cap_count[c].push_back(0);
        noise_prev_sum[c] = 0;
        noise_prev_count[c] = 0;
        noise_held_from[c] = cycles;
      end
      noise_applied = 0;
      noise_clear_upto = 0;
      noise_tracked = 1'b1;
      noise_seen_any = 1'b0;
      noise_last_publish = cycles;
      pri_open = 1'b0;
      pri_accepted = 1'b0;
      pri_beats = 0;
      for (int c = 0; c < NUM_CH; c++) pri_samples[c].delete();
      start_cycles.delete();
      start_before.delete();
      start_regs.delete();
      ready_cycle = '{-1, -1};
      retire_cycle = '{-10, -10};
      slot_pris = '{0, 0};
      slot_last_close = '{-10, -10};
      free_due = '{-1, -1};
      free_event = '{-10, -10};
      swap_done_at = -1;
      held = 1'b0;
    endfunction

    // Called once per clock cycle, before that cycle's port events
    function void cycle_start();
      cycles++;
      irq_event_prev = irq_event;
      irq_event = '0;
      view_prev = view_now;
      view_now = current_view();
    endfunction

    function reg_view_t current_view();
      reg_view_t v;
      v.irq = irq_val;
      v.enable = irq_enable;
      v.framing = cnt_framing;
      v.inact = cnt_inact;
      v.short_pri = cnt_short;
      v.refused = cnt_refused;
      v.wlast = cnt_wlast;
      return v;
    endfunction

    // Queue an input-stream cause for edge t + 2 of its beat. A TUSER beat that closes a short PRI
    // and is itself a one-beat short PRI counts the second one an edge later.
    function void stream_event(int cause, longint at, fbk_pri_info pri = null);
      fbk_stream_event e;
      e = new();
      e.due = at + 2;
      e.beat_cycle = at;
      e.cause = cause;
      e.pri = pri;
      if (cause == IRQ_SHORT_PRI)
        foreach (stream_events[i])
          if (stream_events[i].cause == IRQ_SHORT_PRI && stream_events[i].beat_cycle == at) e.due = at + 3;
      stream_events.push_back(e);
    endfunction

    // A refused or WLAST fault of a table burst that ends in this cycle counts at the next edge
    function void burst_event(int cause);
      fbk_stream_event e;
      e = new();
      e.due = cycles + 1;
      e.beat_cycle = cycles;
      e.cause = cause;
      stream_events.push_back(e);
    endfunction

    // Events of this cycle that were decided earlier. Called before any port event of the cycle, so
    // that they win over a W1C clear completing in the same cycle.
    function void due_events();
      fbk_stream_event keep[$];
      foreach (stream_events[i]) begin
        fbk_stream_event e;
        e = stream_events[i];
        if (e.due > cycles) begin
          keep.push_back(e);
          continue;
        end
        case (e.cause)
          IRQ_FRAMING: cnt_framing++;
          IRQ_DROP_INACTIVE: cnt_inact++;
          IRQ_REFUSED_WRITE: cnt_refused++;
          IRQ_WLAST: cnt_wlast++;
          default: begin
            if (e.pri.dropped) continue;
            cnt_short++;
            e.pri.short_counted = 1'b1;
          end
        endcase
        raise(e.cause);
      end
      stream_events = keep;
      for (int s = 0; s < 2; s++)
        if (free_due[s] >= 0 && cycles >= free_due[s]) begin
          free_due[s] = -1;
          if (slot_state[s] == SLOT_RETIRED) begin
            slot_to_free(s);
            free_event[s] = cycles;
          end
        end
    endfunction

    // An interrupt cause set by an event of this cycle, which wins over a clear of the same cycle
    function void raise(int cause);
      irq_val[cause] = 1'b1;
      irq_event[cause] = 1'b1;
    endfunction

    // Slots

    function bit shadow_slot();
      return act_valid ? !act_slot : 1'b0;
    endfunction

    function void slot_to_free(int s);
      slot_state[s] = SLOT_FREE;
      rep_len[s] = 0;
      gain_len[s] = 0;
    endfunction

    function bit computing_slot(output int s);
      for (s = 0; s < 2; s++) if (slot_state[s] == SLOT_COMPUTING) return 1'b1;
      return 1'b0;
    endfunction

    // Outcome of the computation running in slot s: READY, or FREE after ZERO_ENERGY or ABORT
    function bit ends_ready(int s);
      return !slot_aborted[s] && slot_calc[s] != null && slot_calc[s].energy != 0;
    endfunction

    // Counters

    static function int clamp16(longint x);
      return (x > 65535) ? 65535 : int'(x);
    endfunction

    function longint beats_popped();
      return beats_pushed - expected.size();
    endfunction

    // Egress progress as far as the scoreboard has popped beats
    function void egress_progress(output int unconfirmed, output int unconfirmed_short,
                                  output int rec_lo, output int rec_hi,
                                  output int sat_lo, output int sat_hi);
      longint popped, base;
      popped = beats_popped();
      base = 0;
      unconfirmed = 0;
      unconfirmed_short = 0;
      rec_lo = 0;
      rec_hi = 0;
      sat_lo = 0;
      sat_hi = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        if (popped <= base) begin
          unconfirmed++;
          if (pris[i].short_pri) unconfirmed_short++;
        end
        rec_hi += pris[i].records;
        sat_hi += pris[i].sat_all;
        foreach (pris[i].record_end[r]) if (popped >= base + pris[i].record_end[r]) rec_lo++;
        if (popped >= base + pris[i].beats) sat_lo += pris[i].sat_emitted;
        base += pris[i].beats;
      end
      rec_lo = (rec_lo > 0) ? rec_lo - 1 : 0;

      // A PRI is dropped for lack of a bank at its start, before it closes and joins pris
      if (pri_open && pri_accepted) unconfirmed++;
    endfunction

    // Noise estimates

    function int records_pushed();
      int total;
      total = 0;
      foreach (pris[i]) if (!pris[i].dropped) total += pris[i].records;
      return total;
    endfunction

    // Publish the estimates of records that have surely left egress. A record published
    // around a NOISE_READY clear leaves that bit open until the next IRQ_STATUS read. Without the
    // publish cycle the bit is taken as held since before the read that learns it.
    function void noise_update();
      longint popped, base;
      int ended, ordinal;
      if (noise_tracked) return;
      popped = beats_popped();
      ended = 0;
      base = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        foreach (pris[i].record_end[r]) if (popped >= base + pris[i].record_end[r]) ended++;
        base += pris[i].beats;
      end
      if (expected.size() != 0 && ended > 0) ended--;
      if (ended <= noise_applied) return;

      ordinal = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        foreach (pris[i].record_chan[r]) begin
          if (ordinal >= noise_applied && ordinal < ended) begin
            noise_sum[pris[i].record_chan[r]] = pris[i].record_noise[r];
            noise_count[pris[i].record_chan[r]] = pris[i].record_noise_count[r];
            if (ordinal < noise_clear_upto) begin
              irq_unknown[IRQ_NOISE_READY] = 1'b1;
            end else begin
              irq_val[IRQ_NOISE_READY] = 1'b1;
              view_now.irq[IRQ_NOISE_READY] = 1'b1;
              view_prev.irq[IRQ_NOISE_READY] = 1'b1;
            end
          end
          ordinal++;
        end
      end
      noise_applied = ended;
    endfunction

    // Record in output order, dropped PRIs left out, as its PRI's index and its index in that PRI
    function bit record_at(int ordinal, output int p, output int r);
      int n;
      n = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        if (ordinal < n + pris[i].records) begin
          p = i;
          r = ordinal - n;
          return 1'b1;
        end
        n += pris[i].records;
      end
      return 1'b0;
    endfunction

    // Earliest cycle in which the next record can publish: after the cycle its PRI closed, and at
    // least as many cycles after the last publish as the record has bins, because its bins enter the
    // output FIFO one per cycle after those of the record before. Returns 0 while no record waits.
    function bit noise_earliest(output longint earliest);
      int p, r, length;
      if (!record_at(noise_applied, p, r)) return 1'b0;
      earliest = pris[p].close_cycle + 1;
      length = pris[p].record_end[r] - ((r == 0) ? 0 : pris[p].record_end[r-1]);
      if (noise_seen_any && noise_last_publish + length > earliest) earliest = noise_last_publish + length;
      return 1'b1;
    endfunction

    // irq_o shows a publish in the cycle after it: NOISE_READY is enabled and clear, and every other
    // enabled cause is known to be low
    function bit noise_watch();
      bit [IRQ_W-1:0] others;
      if (!irq_enable[IRQ_NOISE_READY] || irq_val[IRQ_NOISE_READY] || irq_unknown[IRQ_NOISE_READY]) return 1'b0;
      others = irq_enable;
      others[IRQ_NOISE_READY] = 1'b0;
      if (others == 0) return 1'b1;
      return ((irq_val | irq_timing_base()) & others) == 0;
    endfunction

    // Publishes of the last cycle, from irq_o sampled in this one
    function void noise_track(bit irq);
      longint earliest;
      int p, r, c;
      if (!noise_tracked) return;
      if (!noise_watch()) begin
        if (noise_earliest(earliest) && cycles - 1 >= earliest) noise_tracked = 1'b0;
        return;
      end
      if (!irq) return;

      if (!record_at(noise_applied, p, r)) begin
        $error("model: irq_o shows NOISE_READY with no record left to publish");
        noise_tracked = 1'b0;
        return;
      end
      void'(noise_earliest(earliest));
      if (cycles - 1 < earliest)
        $error("model: record of PRI %0d published in cycle %0d, before cycle %0d (its PRI's end, or one cycle per bin after the last publish)",
               pris[p].seq, cycles - 1, earliest);
      c = pris[p].record_chan[r];
      noise_prev_sum[c] = noise_sum[c];
      noise_prev_count[c] = noise_count[c];
      noise_sum[c] = pris[p].record_noise[r];
      noise_count[c] = pris[p].record_noise_count[r];
      noise_held_from[c] = cycles;
      noise_last_publish = cycles - 1;
      noise_seen_any = 1'b1;
      noise_applied++;
      irq_val[IRQ_NOISE_READY] = 1'b1;
    endfunction

    // Values the channel's noise registers may hold now, the surely published one first
    function void noise_candidates(int c, ref wide_t sums[$], ref int counts[$]);
      int ordinal;
      sums.delete();
      counts.delete();

      // A read is sampled in the cycle after its first access cycle, which gets the value held at its start
      if (noise_tracked) begin
        if (noise_held_from[c] <= cycles - 1) begin
          sums.push_back(noise_sum[c]);
          counts.push_back(noise_count[c]);
        end else begin
          sums.push_back(noise_prev_sum[c]);
          counts.push_back(noise_prev_count[c]);
        end
        return;
      end

      sums.push_back(noise_sum[c]);
      counts.push_back(noise_count[c]);
      ordinal = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        foreach (pris[i].record_chan[r]) begin
          if (ordinal >= noise_applied && pris[i].record_chan[r] == c) begin
            sums.push_back(pris[i].record_noise[r]);
            counts.push_back(pris[i].record_noise_count[r]);
          end
          ordinal++;
        end
      end
    endfunction

    function bit noise_read(bit [11:0] addr, bit [31:0] rdata, output bit [31:0] v);
      int c, word;
      bit agree, found;
      wide_t sums[$];
      int counts[$];
      bit [31:0] words[$];
      c = int'(addr - REG_NOISE_BASE) >> 4;
      word = addr[3:2];

      // NOISE_LO picks among the candidates and captures the other words
      if (word == 0) begin
        if (noise_tracked && noise_seen_any && noise_held_from[c] == cycles) noise_meets++;
        noise_candidates(c, sums, counts);
        noise_cap_sum[c].delete();
        noise_cap_count[c].delete();
        foreach (sums[i]) begin
          if (sums[i][31:0] != rdata) continue;
          noise_cap_sum[c].push_back(sums[i]);
          noise_cap_count[c].push_back(counts[i]);
        end
        if (noise_cap_sum[c].size() == 0) begin
          $error("model: NOISE_LO of channel %0d read %08h, expected %08h%s", c, rdata, sums[sums.size()-1][31:0],
                 sums.size() > 1 ? " or an earlier record's value" : "");
          noise_cap_sum[c] = sums;
          noise_cap_count[c] = counts;
        end
        foreach (sums[i]) words.push_back(sums[i][31:0]);
      end else begin
        for (int i = 0; i < noise_cap_sum[c].size(); i++) begin
          case (word)
            1: words.push_back(noise_cap_sum[c][i][63:32]);
            2: words.push_back({18'd0, noise_cap_sum[c][i][77:64]});
            default: words.push_back(noise_cap_count[c][i]);
          endcase
        end
      end

      // exact when every candidate agrees
      v = words[words.size()-1];
      agree = 1'b1;
      found = 1'b0;
      foreach (words[i]) begin
        if (words[i] != v) agree = 1'b0;
        if (words[i] == rdata) found = 1'b1;
      end
      if (!agree && !found && word != 0)
        $error("model: noise word %0d of channel %0d read %08h, not among the captured values", word, c, rdata);
      return agree;
    endfunction

    // Scoreboard hook: the PRI at the head of expected[] was not emitted because it was dropped
    // for lack of a record bank, which the model cannot predict. Returns the beats removed.
    function int drop_head_pri();
      longint popped, base;
      int removed;
      popped = beats_popped();
      base = 0;
      foreach (pris[i]) begin
        if (pris[i].dropped) continue;
        if (popped < base + pris[i].beats) begin
          if (popped != base) begin
            $error("model: PRI %0d dropped after %0d of its beats left", pris[i].seq, popped - base);
            return 0;
          end
          removed = pris[i].beats;
          for (int b = 0; b < removed; b++) void'(expected.pop_front());
          beats_pushed -= removed;
          // The drop happened at the PRI start, long before this call, so the interrupt bits
          // it touched are left open until the next IRQ_STATUS read.
          pris[i].dropped = 1'b1;
          noise_tracked = 1'b0;
          overrun_known++;
          irq_unknown[IRQ_DROP_OVERRUN] = 1'b1;
          if (pris[i].short_counted) begin
            cnt_short--;
            view_now.short_pri--;
            view_prev.short_pri--;
          end
          if (pris[i].short_pri) irq_unknown[IRQ_SHORT_PRI] = 1'b1;
          return removed;
        end
        base += pris[i].beats;
      end
      $error("model: no PRI left to drop");
      return 0;
    endfunction

    // Commit checks of a register set against slot sizes, failing causes in the order CAUSE
    // reports them: RANGE, FILL, MASK, BUDGET
    function void check_set(regset_t rs, wavecfg_t wc, ref bit [3:0] causes[$]);
      int n, u, un, nf, fill, m, nrec, lu, chans;
      bit range_bad;
      n = wc.nfft_log2;
      u = wc.u_log2;
      un = 1 << u;
      nf = 1 << n;
      m = rs.m;
      nrec = rs.n_rec;
      lu = wc.l_u;
      range_bad = 1'b0;
      if (n < 8 || n > 12 || u > 3 || n + u > 14) range_bad = 1'b1;
      if (nrec < 1 || nrec > nf || m >= nrec) range_bad = 1'b1;
      if (lu < 1 || lu > (un << n) || un * m > 8192) range_bad = 1'b1;
      if (range_bad) causes.push_back(CAUSE_RANGE);

      fill = (lu >= 1) ? (lu - 1 + un - 1) / un : 0;
      if (!rs.zmf) begin
        if (!(m == 0 && nrec == nf) && (nrec + fill > nf + m || fill > nrec - m)) causes.push_back(CAUSE_FILL);
      end else begin
        if (nrec + fill > nf + m) causes.push_back(CAUSE_FILL);
      end

      if (rs.ch_mask == 0) causes.push_back(CAUSE_MASK);

      chans = $countones(rs.ch_mask);
      if (!budget_ok(chans, n, u, rs.real_mode, nrec, rs.pri_cycles)) causes.push_back(CAUSE_BUDGET);
    endfunction

    // Compute budget: inverse side with one waveform frame and 5% backpressure, forward side
    // with the spectrum buffer held from the read to the end of the inverse frame, and latency
    // side from TLAST to the last output beat, also with a waveform frame after the last channel
    // frame of a PRI
    static function bit budget_ok(int chans, int nfft_log2, int u_log2, bit real_mode, int n_rec, int pri_cycles);
      longint nf, un, frame, first, spread, latency, inv_need, fwd_need, pri;
      nf = longint'(1) << nfft_log2;
      un = longint'(1) << u_log2;
      pri = longint'(pri_cycles);
      inv_need = 20 * (chans * un * nf + longint'(INV_MAX_N));
      fwd_need = chans * ((1 + real_mode) * nf + longint'(FWD_HOLD) + un * nf);

      // frame length at the inverse input, TLAST to the first channel frame, and from there to the last
      frame = un * nf;
      first = (1 + real_mode) * nf + 4240;
      spread = 0;
      if (chans >= 1)
        spread = ((chans - 1) / 2) * (frame + ((frame > first) ? frame : first)) + ((chans - 1) % 2) * frame;
      latency = first + spread + longint'(FWD_MAX_N) + un * n_rec + 16464;

      return inv_need <= 19 * pri && fwd_need <= 2 * pri && latency <= pri &&
             latency + spread + longint'(FWD_MAX_N) + frame + 16384 <= 2 * pri;
    endfunction

    // The ZMF window multiplies its first U·M bins by loaded gain entries
    static function bit gain_short(regset_t rs, wavecfg_t wc, int loaded);
      return rs.zmf && (int'(rs.m) << wc.u_log2) > loaded;
    endfunction

    function regset_t shadow_set();
      regset_t rs;
      rs = '0;
      rs.m = sh_m;
      rs.n_rec = sh_nrec;
      rs.real_mode = sh_mode[0];
      rs.zmf = sh_mode[1];
      rs.ch_mask = sh_chmask;
      rs.gate_start = sh_gate_st;
      rs.gate_len = sh_gate_len;
      rs.pri_cycles = sh_pri_cyc;
      return rs;
    endfunction

    // A refused commit reports the first failing cause through CAUSE and COMMIT_REFUSED only. Both are
    // set at the edge before the one that completes the access, so irq_o already shows the bit in this
    // cycle. No other access can complete at that edge, so no W1C clear meets it.
    function void refuse_commit(bit [3:0] causes[$]);
      int s;
      cause_cands.delete();
      cause_cands.push_back(causes[0]);
      irq_val[IRQ_COMMIT_REFUSE] = 1'b1;
      irq_event_prev[IRQ_COMMIT_REFUSE] = 1'b1;
      view_now.irq[IRQ_COMMIT_REFUSE] = 1'b1;

      // irq_o of this cycle was taken for READY before the model knew of the refusal
      for (s = 0; s < 2; s++)
        if (ready_cycle[s] == cycles && irq_enable[IRQ_COMMIT_REFUSE])
          $error("model: slot %0d READY taken from irq_o in cycle %0d, which a refused commit also raised", s, cycles);
    endfunction

    // Commands; returns PSLVERR
    function bit command(bit [31:0] value);
      bit [3:0] causes[$];
      wavecfg_t wc;
      int s;
      if (!(value == 32'd1 || value == 32'd2 || value == 32'd4)) begin
        cnt_refused++;
        raise(IRQ_REFUSED_WRITE);
        return 1'b1;
      end

      // abort
      if (value[CMD_ABORT]) begin
        if (!pend_valid) return 1'b0;
        pend_valid = 1'b0;
        if (pend_wave) begin
          s = pend_slot;
          if (slot_state[s] == SLOT_READY) begin
            slot_to_free(s);
          end else if (slot_state[s] == SLOT_COMPUTING) begin
            // The computation may have finished just before the ABORT, so SHADOW_READY is open until read.
            slot_aborted[s] = 1'b1;
            if (slot_calc[s] != null && slot_calc[s].energy != 0 && !ready_irq_taken)
              irq_unknown[IRQ_SHADOW_READY] = 1'b1;
          end
        end
        return 1'b0;
      end

      if (pend_valid) begin
        causes.push_back(CAUSE_PENDING);
        refuse_commit(causes);
        return 1'b1;
      end

      // register commit
      if (value[CMD_REG_COMMIT]) begin
        if (!act_valid) begin
          causes.push_back(CAUSE_NO_ACTIVE);
          refuse_commit(causes);
          return 1'b1;
        end
        check_set(shadow_set(), slot_cfg[act_slot], causes);
        if (gain_short(shadow_set(), slot_cfg[act_slot], gain_len[act_slot])) causes.push_back(CAUSE_GAIN_LEN);
        if (causes.size() != 0) begin
          refuse_commit(causes);
          return 1'b1;
        end
        pend_valid = 1'b1;
        pend_wave = 1'b0;
        pend_rs = shadow_set();
        return 1'b0;
      end

      // waveform commit
      s = shadow_slot();
      wc.nfft_log2 = sh_nfft;
      wc.u_log2 = sh_u;
      wc.l_u = sh_lu;
      if (slot_state[s] != SLOT_FREE) causes.push_back(CAUSE_SLOT_BUSY);
      check_set(shadow_set(), wc, causes);
      if (rep_len[s] < int'(sh_lu)) causes.push_back(CAUSE_NOT_LOADED);
      if (gain_short(shadow_set(), wc, gain_len[s])) causes.push_back(CAUSE_GAIN_LEN);
      if (causes.size() != 0) begin
        refuse_commit(causes);
        return 1'b1;
      end
      slot_cfg[s] = wc;
      slot_state[s] = SLOT_COMPUTING;
      slot_aborted[s] = 1'b0;
      pend_valid = 1'b1;
      pend_wave = 1'b1;
      pend_slot = s;
      pend_rs = shadow_set();
      begin
        cpx_arr_t rep;
        rep = new[int'(sh_lu)];
        foreach (rep[j]) rep[j] = replica[s][j];
        slot_calc[s] = new();
        slot_calc[s].compute(rep, sh_nfft, sh_u, sh_lu);
        slot_calc[s].gain = new[GAIN_MAX_N];
        for (int e = 0; e < GAIN_MAX_N; e++) slot_calc[s].gain[e] = gain[s][e];
      end
      ready_irq_taken = 1'b0;
      refuse_irq_taken = 1'b0;
      if (slot_calc[s].energy == 0) cause_future.push_back(CAUSE_ZERO_ENERGY);
      else cause_future.push_back(CAUSE_NONE);
      return 1'b0;
    endfunction

    // Slot s left COMPUTING, as seen in STATUS
    function void computation_ended(int s, slot_state_e seen);
      bit [3:0] now[$];
      if (seen == SLOT_READY) begin
        if (!ends_ready(s)) $error("model: slot %0d READY, expected FREE after %s", s,
                                   slot_aborted[s] ? "ABORT" : "ZERO_ENERGY");
        slot_state[s] = SLOT_READY;
        slot_res[s] = slot_calc[s];
        if (!ready_irq_taken) irq_val[IRQ_SHADOW_READY] = 1'b1;
        now = cause_cands;
        now.push_back(CAUSE_NONE);
      end else begin
        if (ends_ready(s)) $error("model: slot %0d went FREE, expected READY", s);
        slot_to_free(s);
        if (pend_valid && pend_wave && pend_slot == s) pend_valid = 1'b0;
        if (slot_aborted[s]) begin
          now = cause_cands;
        end else begin
          now.push_back(CAUSE_ZERO_ENERGY);
          if (!refuse_irq_taken) irq_val[IRQ_COMMIT_REFUSE] = 1'b1;
        end
      end
      cause_cands = now;
      cause_future.delete();
    endfunction

    function bit [31:0] status_value();
      bit [31:0] v;
      v = '0;
      v[0] = act_valid;
      v[1] = pend_valid;
      v[2] = act_slot;
      v[5:3] = slot_state[0];
      v[8:6] = slot_state[1];
      v[9] = shadow_slot();
      return v;
    endfunction

    static function slot_state_e status_slot(bit [31:0] status, int s);
      return slot_state_e'(s == 0 ? status[5:3] : status[8:6]);
    endfunction

    static function bit [31:0] with_slot(bit [31:0] status, int s, slot_state_e state);
      if (s == 0) status[5:3] = state;
      else status[8:6] = state;
      return status;
    endfunction

    // STATUS as a read that completes in this cycle returns it: the state held in its first access
    // cycle. A PRI start shows from the third cycle after its TUSER beat, and READY from the cycle
    // after the one in which irq_o first shows it.
    function bit [31:0] status_visible();
      bit [31:0] v;
      while (start_cycles.size() != 0 && start_cycles[0] < cycles - 2) begin
        void'(start_cycles.pop_front());
        void'(start_before.pop_front());
        void'(start_regs.pop_front());
      end
      v = (start_cycles.size() != 0) ? start_before[0] : status_value();
      for (int s = 0; s < 2; s++) begin
        if (ready_cycle[s] >= cycles && status_slot(v, s) == SLOT_READY) v = with_slot(v, s, SLOT_COMPUTING);
        if (free_event[s] >= cycles - 1 && status_slot(v, s) == SLOT_FREE) v = with_slot(v, s, SLOT_RETIRED);
      end
      return v;
    endfunction

    // A transition adopted from STATUS, also applied to the states kept from before recent PRI starts
    function void adopt_in_starts(int s, slot_state_e from, slot_state_e to);
      foreach (start_before[i])
        if (status_slot(start_before[i], s) == from) begin
          start_before[i] = with_slot(start_before[i], s, to);
          if (from == SLOT_COMPUTING && to == SLOT_FREE) start_before[i][1] = 1'b0;
        end
    endfunction

    // Adopt slot transitions from a STATUS read. A slot that an event not yet visible has changed is
    // checked exactly, and so is every field once the open transitions are adopted.
    function bit status_read(bit [31:0] rdata, output bit [31:0] pred);
      slot_state_e seen;
      slot_state_e visible;
      int watched;
      pred = status_visible();
      for (int s = 0; s < 2; s++) begin
        seen = status_slot(rdata, s);
        visible = status_slot(pred, s);
        if (visible != slot_state[s]) continue;
        case (slot_state[s])
          SLOT_COMPUTING: begin
            if (seen == SLOT_READY && ready_watch(watched) && watched == s)
              $error("model: slot %0d READY in STATUS while irq_o has not shown SHADOW_READY", s);
            if (seen == SLOT_READY || seen == SLOT_FREE) begin
              // READY seen here held two cycles ago, so a PRI start since then has taken it
              if (seen == SLOT_READY && pend_valid && pend_wave && pend_slot == s && start_cycles.size() != 0)
                $error("model: slot %0d READY seen only in STATUS after the PRI start in cycle %0d, which took it",
                       s, start_cycles[0]);
              computation_ended(s, seen);
              adopt_in_starts(s, SLOT_COMPUTING, seen);
            end else if (seen != SLOT_COMPUTING)
              $error("model: slot %0d COMPUTING seen as %0d (a PRI start may have met an unpolled READY)", s, seen);
          end
          SLOT_RETIRED: begin
            if (seen == SLOT_FREE) begin
              // FREE comes at edge t + 2 of the swap at the earliest, and only after the frames of
              // every PRI the slot ran have left egress, which is after each PRI's last beat
              if (cycles < retire_cycle[s] + 4)
                $error("model: slot %0d FREE in a read completing %0d cycles after the swap in cycle %0d",
                       s, cycles - retire_cycle[s], retire_cycle[s]);
              if (pri_open && pri_accepted && pri_slot == s)
                $error("model: slot %0d FREE while one of its PRIs is still open", s);
              else if (slot_last_close[s] > cycles - 4)
                $error("model: slot %0d FREE in cycle %0d, too soon after its last PRI closed in cycle %0d",
                       s, cycles, slot_last_close[s]);
              slot_to_free(s);
              adopt_in_starts(s, SLOT_RETIRED, SLOT_FREE);
            end else if (seen != SLOT_RETIRED) $error("model: slot %0d RETIRED seen as %0d", s, seen);
          end
          default: ;
        endcase
      end
      pred = status_visible();
      return 1'b1;
    endfunction

    // Slot s is computing towards READY, and irq_o rises exactly when it gets there: SHADOW_READY is
    // enabled and clear, and every other enabled cause is known to be low
    function bit ready_watch(output int s);
      bit [IRQ_W-1:0] others;
      bit [IRQ_W-1:0] mask;
      if (!irq_enable[IRQ_SHADOW_READY] || irq_val[IRQ_SHADOW_READY] || irq_unknown[IRQ_SHADOW_READY] ||
          ready_irq_taken)
        return 1'b0;
      if (!computing_slot(s) || !ends_ready(s)) return 1'b0;
      others = irq_enable;
      others[IRQ_SHADOW_READY] = 1'b0;
      if (others == 0) return 1'b1;
      mask = irq_timing_base();
      return ((irq_val | mask) & others) == 0;
    endfunction

    // irq_o in this cycle, sampled before the cycle's port events
    function void irq_sample(bit irq);
      held_decide(irq);
      irq_checks(irq);

      // Bits learnt from irq_o were set at the last edge, so they are held in this cycle
      view_now.irq = irq_val;
      due_events();
      if (swap_done_at >= 0 && cycles >= swap_done_at) begin
        raise(IRQ_SWAP_DONE);
        swap_done_at = -1;
      end
    endfunction

    function void irq_checks(bit irq);
      bit [IRQ_W-1:0] mask;
      int s;
      noise_track(irq);
      if (noise_tracked && irq_enable == IRQ_W'(1 << IRQ_NOISE_READY) && irq_val[IRQ_NOISE_READY] &&
          !irq_unknown[IRQ_NOISE_READY] && !irq)
        $error("model: irq_o low with NOISE_READY set and enabled alone");
      if (ready_watch(s)) begin
        if (irq) begin
          computation_ended(s, SLOT_READY);
          ready_cycle[s] = cycles;
        end
        return;
      end

      // With SHADOW_READY enabled alone, irq_o follows its predicted value
      if (irq_enable == IRQ_W'(1 << IRQ_SHADOW_READY)) begin
        mask = irq_timing_mask();
        if (!mask[IRQ_SHADOW_READY] && irq != irq_val[IRQ_SHADOW_READY])
          $error("model: irq_o %0d with SHADOW_READY alone enabled, expected %0d", irq, irq_val[IRQ_SHADOW_READY]);
      end
    endfunction

    // A start may meet READY when the slot of a pending waveform commit is computing and irq_o will
    // show the cycle it gets there
    function bit start_may_meet_ready();
      int s;
      return pend_valid && pend_wave && slot_state[pend_slot] == SLOT_COMPUTING && ready_watch(s) &&
             s == pend_slot;
    endfunction

    function void hold_start(bit [255:0] tdata);
      held = 1'b1;
      held_cycle = cycles;
      held_tdata = tdata;
      held_tlast = 1'b0;
      held_write = 1'b0;
      held_act_valid = act_valid;
      held_act_slot = act_slot;
      held_act_rs = act_rs;
      held_pend_valid = pend_valid;
      held_pend_wave = pend_wave;
      held_pend_slot = pend_slot;
      held_pend_rs = pend_rs;
      held_slot_state = slot_state;
      held_pri_seq = pri_seq;
      held_slot_pris = slot_pris;
    endfunction

    // irq_o of the cycle after a held start tells whether READY came on the start's edge. A
    // DROP_INACTIVE of the start as taken is still queued then, so irq_o cannot show it.
    function void held_decide(bit irq);
      fbk_stream_event keep[$];
      bit watching;
      int s;
      if (!held) return;
      held = 1'b0;
      watching = ready_watch(s) && s == held_pend_slot;
      if (!(irq && watching)) begin
        if (held_tlast) pri_close(held_cycle);
        return;
      end
      if (held_write)
        $error("model: a CMD or IRQ_ENABLE write came in the cycle of a PRI start that met READY (cycle %0d)",
               held_cycle);

      // Undo the start as taken, then take it again with the slot READY
      act_valid = held_act_valid;
      act_slot = held_act_slot;
      act_rs = held_act_rs;
      pend_valid = held_pend_valid;
      pend_wave = held_pend_wave;
      pend_slot = held_pend_slot;
      pend_rs = held_pend_rs;
      slot_state = held_slot_state;
      pri_seq = held_pri_seq;
      slot_pris = held_slot_pris;
      foreach (stream_events[i])
        if (!(stream_events[i].cause == IRQ_DROP_INACTIVE && stream_events[i].beat_cycle == held_cycle))
          keep.push_back(stream_events[i]);
      stream_events = keep;
      void'(start_cycles.pop_back());
      void'(start_before.pop_back());
      void'(start_regs.pop_back());
      computation_ended(s, SLOT_READY);
      ready_cycle[s] = cycles;
      pri_begin(held_cycle);
      pri_sample(held_tdata);
      if (held_tlast) pri_close(held_cycle);
    endfunction

    // Interrupt bits whose value can change at a time the model cannot know
    function bit [IRQ_W-1:0] irq_timing_mask();
      bit [IRQ_W-1:0] mask;
      int s;
      mask = irq_timing_base();
      if (ready_watch(s)) mask[IRQ_SHADOW_READY] = 1'b0;
      return mask;
    endfunction

    function bit [IRQ_W-1:0] irq_timing_base();
      bit [IRQ_W-1:0] mask;
      int unconfirmed, unconfirmed_short, rec_lo, rec_hi, sat_lo, sat_hi, s;
      egress_progress(unconfirmed, unconfirmed_short, rec_lo, rec_hi, sat_lo, sat_hi);
      mask = irq_unknown;
      if (records_pushed() > noise_applied) mask[IRQ_NOISE_READY] = 1'b1;
      if (unconfirmed > 0 || overrun_known > 0) mask[IRQ_DROP_OVERRUN] = 1'b1;
      if (unconfirmed_short > 0) mask[IRQ_SHORT_PRI] = 1'b1;
      if (sat_hi > 0) mask[IRQ_SATURATION] = 1'b1;
      if (computing_slot(s)) begin
        if (ends_ready(s) && !ready_irq_taken) mask[IRQ_SHADOW_READY] = 1'b1;
        if (!ends_ready(s) && !slot_aborted[s] && !refuse_irq_taken) mask[IRQ_COMMIT_REFUSE] = 1'b1;
      end
      return mask;
    endfunction

    function bit check_range(string name, int lo, int hi, bit [31:0] rdata);
      if (rdata < clamp16(lo) || rdata > clamp16(hi)) begin
        $error("model: %s read %0d, expected %0d .. %0d", name, rdata, clamp16(lo), clamp16(hi));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    static function bit [31:0] start_reg(bit [11:0] addr, start_regs_t r, wavecfg_t wc);
      bit [31:0] v;
      v = '0;
      case (addr)
        REG_ACT_M: v[11:0] = r.act_rs.m;
        REG_ACT_NREC: v[12:0] = r.act_rs.n_rec;
        REG_ACT_MODE: v[1:0] = {r.act_rs.zmf, r.act_rs.real_mode};
        REG_ACT_CHMASK: v[7:0] = r.act_rs.ch_mask;
        REG_ACT_WAVE: begin
          if (r.act_valid) begin
            v[3:0] = wc.nfft_log2;
            v[5:4] = wc.u_log2;
            v[20:6] = wc.l_u;
          end
        end
        default: v[15:0] = r.seq;
      endcase
      return v;
    endfunction

    // PRI_SEQ and the active set change with STATUS, so a read shows a PRI start from the third cycle
    // after its TUSER beat
    function bit [31:0] start_read(bit [11:0] addr);
      start_regs_t held_regs;
      void'(status_visible());
      if (start_regs.size() != 0) begin
        held_regs = start_regs[0];
      end else begin
        held_regs.seq = pri_seq;
        held_regs.act_valid = act_valid;
        held_regs.act_slot = act_slot;
        held_regs.act_rs = act_rs;
      end
      return start_reg(addr, held_regs, slot_cfg[held_regs.act_slot]);
    endfunction

    // Register read value; valid is cleared where timing decides it
    function void reg_read(bit [11:0] addr, bit [31:0] rdata, output bit [31:0] v, output bit valid);
      int unconfirmed, unconfirmed_short, rec_lo, rec_hi, sat_lo, sat_hi;
      bit [IRQ_W-1:0] mask;
      v = '0;
      valid = 1'b1;
      noise_update();
      if (is_noise(addr)) begin
        valid = noise_read(addr, rdata, v);
        return;
      end
      case (addr)
        REG_ID: v = ID_VALUE;
        REG_CMD: v = '0;
        REG_STATUS: valid = status_read(rdata, v);
        REG_IRQ_STATUS: begin
          bit [IRQ_W-1:0] held_irq;
          bit [IRQ_W-1:0] later;
          mask = irq_timing_mask();
          if (noise_tracked) mask[IRQ_NOISE_READY] = 1'b0;
          held_irq = view_prev.irq;
          v[IRQ_W-1:0] = held_irq;
          if (mask != 0) begin
            valid = 1'b0;
            if ((held_irq & ~rdata[IRQ_W-1:0] & ~irq_unknown) != 0)
              $error("model: IRQ_STATUS bits %b cleared without a write", held_irq & ~rdata[IRQ_W-1:0]);
            if (((rdata[IRQ_W-1:0] ^ held_irq) & ~mask) != 0)
              $error("model: IRQ_STATUS %h, expected %h outside bits %b", rdata[IRQ_W-1:0], held_irq, mask);
            if (mask[IRQ_SHADOW_READY] && rdata[IRQ_SHADOW_READY] && !held_irq[IRQ_SHADOW_READY]) ready_irq_taken = 1'b1;
            if (mask[IRQ_COMMIT_REFUSE] && rdata[IRQ_COMMIT_REFUSE] && !held_irq[IRQ_COMMIT_REFUSE]) refuse_irq_taken = 1'b1;

            // Adopt the open bits, keeping what was set after the read's first access cycle
            later = irq_event_prev | irq_event;
            irq_val = (irq_val & ~mask) | ((rdata[IRQ_W-1:0] | later) & mask);
            view_now.irq = (view_now.irq & ~mask) | ((rdata[IRQ_W-1:0] | irq_event_prev) & mask);
            irq_unknown = '0;
          end
        end
        REG_IRQ_ENABLE: v[IRQ_W-1:0] = irq_enable;
        REG_CAUSE: begin
          bit found;
          found = 1'b0;
          foreach (cause_cands[i]) if (cause_cands[i] == rdata[3:0]) found = 1'b1;
          foreach (cause_future[i]) if (cause_future[i] == rdata[3:0]) found = 1'b1;
          v[3:0] = cause_cands[0];
          if (cause_cands.size() != 1 || cause_future.size() != 0) begin
            valid = 1'b0;
            if (!found || rdata[31:4] != 0) $error("model: CAUSE read %0d, not among the possible causes", rdata);
            cause_cands.delete();
            cause_cands.push_back(rdata[3:0]);
          end
        end
        REG_SH_M: v[11:0] = sh_m;
        REG_SH_NREC: v[12:0] = sh_nrec;
        REG_SH_MODE: v[1:0] = sh_mode;
        REG_SH_CHMASK: v[7:0] = sh_chmask;
        REG_SH_GATE_ST: v[14:0] = sh_gate_st;
        REG_SH_GATE_LEN: v[14:0] = sh_gate_len;
        REG_SH_PRI_CYC: v[23:0] = sh_pri_cyc;
        REG_SH_NFFT: v[3:0] = sh_nfft;
        REG_SH_U: v[1:0] = sh_u;
        REG_SH_LU: v[14:0] = sh_lu;
        REG_ACT_M, REG_ACT_NREC, REG_ACT_MODE, REG_ACT_CHMASK, REG_ACT_WAVE, REG_PRI_SEQ: v = start_read(addr);
        REG_SLOT0_EU_LO, REG_SLOT0_EU_HI, REG_SLOT0_G, REG_SLOT1_EU_LO, REG_SLOT1_EU_HI, REG_SLOT1_G: begin
          int s;
          s = addr[4];
          if (slot_res[s] == null || !(slot_state[s] inside {SLOT_READY, SLOT_ACTIVE, SLOT_RETIRED})) begin
            valid = 1'b0;
          end else begin
            case (addr[3:0])
              4'h0: v = slot_res[s].energy[31:0];
              4'h4: v[13:0] = slot_res[s].energy[45:32];
              default: begin
                v[17:0] = slot_res[s].gm[17:0];
                v[26:18] = slot_res[s].eg[8:0];
              end
            endcase
          end
        end
        REG_CNT_OVERRUN, REG_CNT_SHORT, REG_CNT_SAT, REG_CNT_RECORDS: begin
          egress_progress(unconfirmed, unconfirmed_short, rec_lo, rec_hi, sat_lo, sat_hi);
          valid = 1'b0;
          case (addr)
            REG_CNT_OVERRUN: begin
              v = clamp16(overrun_known);
              void'(check_range("CNT_OVERRUN", overrun_known, overrun_known + unconfirmed, rdata));
            end
            REG_CNT_SHORT: begin
              v = clamp16(view_prev.short_pri);
              void'(check_range("CNT_SHORT", view_prev.short_pri - unconfirmed_short, view_prev.short_pri, rdata));
            end
            REG_CNT_SAT: begin
              v = clamp16(sat_hi);
              void'(check_range("CNT_SAT", sat_lo, sat_hi, rdata));
            end
            default: begin
              v = clamp16(rec_hi);
              void'(check_range("CNT_RECORDS", rec_lo, rec_hi, rdata));
            end
          endcase
          if (unconfirmed == 0 && addr == REG_CNT_OVERRUN) valid = 1'b1;
          if (unconfirmed_short == 0 && addr == REG_CNT_SHORT) valid = 1'b1;
        end
        REG_CNT_INACT: v = clamp16(view_prev.inact);
        REG_CNT_FRAMING: v = clamp16(view_prev.framing);
        REG_CNT_REFUSED: v = clamp16(view_prev.refused);
        REG_CNT_WLAST: v = clamp16(view_prev.wlast);
        default: v = '0;
      endcase
    endfunction

    function bit is_noise(bit [11:0] addr);
      return addr >= REG_NOISE_BASE && addr < REG_NOISE_BASE + 16 * NUM_CH && addr[1:0] == 0;
    endfunction

    function bit mapped(bit [11:0] addr);
      if (is_noise(addr)) return 1'b1;
      return addr inside {REG_ID, REG_CMD, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CAUSE,
                          REG_SH_M, REG_SH_NREC, REG_SH_MODE, REG_SH_CHMASK, REG_SH_GATE_ST,
                          REG_SH_GATE_LEN, REG_SH_PRI_CYC, REG_SH_NFFT, REG_SH_U, REG_SH_LU,
                          REG_ACT_M, REG_ACT_NREC, REG_ACT_MODE, REG_ACT_CHMASK, REG_ACT_WAVE,
                          REG_SLOT0_EU_LO, REG_SLOT0_EU_HI, REG_SLOT0_G,
                          REG_SLOT1_EU_LO, REG_SLOT1_EU_HI, REG_SLOT1_G,
                          REG_CNT_OVERRUN, REG_CNT_INACT, REG_CNT_FRAMING, REG_CNT_SHORT,
                          REG_CNT_SAT, REG_CNT_REFUSED, REG_CNT_WLAST, REG_CNT_RECORDS, REG_PRI_SEQ};
    endfunction

    function bit writable(bit [11:0] addr);
      return addr inside {REG_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SH_M, REG_SH_NREC, REG_SH_MODE,
                          REG_SH_CHMASK, REG_SH_GATE_ST, REG_SH_GATE_LEN, REG_SH_PRI_CYC,
                          REG_SH_NFFT, REG_SH_U, REG_SH_LU};
    endfunction

    // The shadow slot is not FREE in the first access cycle of an access that completes now
    function bit first_cycle_busy();
      bit [31:0] status;
      status = status_visible();
      return status_slot(status, status[9]) != SLOT_FREE;
    endfunction

    function bit apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            bit [31:0] rdata, output bit [31:0] pred_rdata, output bit pred_valid);
      pred_rdata = '0;
      pred_valid = 1'b0;
      due_events();

      // reads
      if (!write) begin
        if (!mapped(addr)) begin
          cnt_refused++;
          raise(IRQ_REFUSED_WRITE);
          return 1'b1;
        end
        reg_read(addr, rdata, pred_rdata, pred_valid);
        return 1'b0;
      end

      // writes
      if (!mapped(addr) || !writable(addr) || strb != 4'hf) begin
        cnt_refused++;
        raise(IRQ_REFUSED_WRITE);
        return 1'b1;
      end
      if (addr inside {REG_SH_NFFT, REG_SH_U, REG_SH_LU} && first_cycle_busy()) begin
        cnt_refused++;
        raise(IRQ_REFUSED_WRITE);
        return 1'b1;
      end
      if (held && addr inside {REG_CMD, REG_IRQ_ENABLE}) held_write = 1'b1;
      case (addr)
        REG_CMD: return command(wdata);
        REG_IRQ_STATUS: begin
          if (wdata[IRQ_NOISE_READY]) begin
            noise_update();
            noise_clear_upto = records_pushed();
          end
          irq_val &= ~(wdata[IRQ_W-1:0] & ~irq_event);
        end
        REG_IRQ_ENABLE: irq_enable = wdata[IRQ_W-1:0];
        REG_SH_M: sh_m = wdata[11:0];
        REG_SH_NREC: sh_nrec = wdata[12:0];
        REG_SH_MODE: sh_mode = wdata[1:0];
        REG_SH_CHMASK: sh_chmask = wdata[7:0];
        REG_SH_GATE_ST: sh_gate_st = wdata[14:0];
        REG_SH_GATE_LEN: sh_gate_len = wdata[14:0];
        REG_SH_PRI_CYC: sh_pri_cyc = wdata[23:0];
        REG_SH_NFFT: sh_nfft = wdata[3:0];
        REG_SH_U: sh_u = wdata[1:0];
        REG_SH_LU: sh_lu = wdata[14:0];
        default: ;
      endcase
      return 1'b0;
    endfunction

    // Table port

    // A burst as far as the W beat that ends it: its WLAST beat, an early WLAST, or beat AWLEN without
    // WLAST. Returns the response that its B must carry. The interface does not say whether an AW taken
    // in the cycle a COMMIT or ABORT completes sees the slot before or after it, so the shadow slot is
    // taken as it stands at that last beat.
    function bit [1:0] tbl_burst(bit [31:0] awaddr, bit [7:0] awlen, bit [2:0] awsize, bit [1:0] awburst,
                                 bit [63:0] wdata[$], bit [7:0] wstrb[$], bit wlast[$]);
      int s, sel, off, table_bytes, beats, entry_bytes, start, stop, written;
      bit refuse, strobe_bad, wlast_bad;
      due_events();
      s = shadow_slot();
      sel = awaddr[TBL_SEL_BIT];
      off = awaddr[15:0];
      table_bytes = sel ? 2 * GAIN_MAX_N : 4 * INV_MAX_N;
      entry_bytes = sel ? 2 : 4;
      beats = int'(awlen) + 1;
      refuse = slot_state[s] != SLOT_FREE || awaddr[31:17] != 0 || awsize != 3'd3 || awburst != 2'b01 ||
               awaddr[2:0] != 0 || off + 8 * beats > table_bytes;

      // WLAST must come on beat awlen and nowhere else
      wlast_bad = wdata.size() != beats;
      foreach (wlast[i]) if (wlast[i] != (i == beats - 1)) wlast_bad = 1'b1;

      if (refuse) begin
        burst_event(IRQ_REFUSED_WRITE);
        if (wlast_bad) burst_event(IRQ_WLAST);
        return 2'b10;
      end

      // data
      strobe_bad = 1'b0;
      written = (wdata.size() < beats) ? wdata.size() : beats;
      for (int i = 0; i < written; i++) begin
        if (wstrb[i] != 8'hff) begin
          strobe_bad = 1'b1;
          continue;
        end
        for (int h = 0; h < 2; h++) begin
          if (!sel) begin
            int j;
            j = off / 4 + 2 * i + h;
            replica[s][j].re = longint'(signed'(wdata[i][32*h+:16]));
            replica[s][j].im = longint'(signed'(wdata[i][32*h+16+:16]));
          end
        end
        if (sel) for (int e = 0; e < 4; e++) gain[s][off / 2 + 4 * i + e] = wdata[i][16*e+:16];
        if (i < beats && wlast[i] && i != beats - 1) break;
      end

      // Every burst that ends with SLVERR counts as refused
      if (wlast_bad) begin
        burst_event(IRQ_WLAST);
        burst_event(IRQ_REFUSED_WRITE);
        gain_len[s] = 0;
        rep_len[s] = 0;
        return 2'b10;
      end
      if (strobe_bad) begin
        burst_event(IRQ_REFUSED_WRITE);
        return 2'b10;
      end

      // loaded length
      start = off / entry_bytes;
      stop = (off + 8 * beats) / entry_bytes;
      if (sel) begin
        if (start <= gain_len[s] && stop > gain_len[s]) gain_len[s] = stop;
      end else begin
        if (start <= rep_len[s] && stop > rep_len[s]) rep_len[s] = stop;
      end
      return 2'b00;
    endfunction

    // Ingress

    function void pri_close(longint at);
      int kept, nrec;
      fbk_pri_info info;
      pri_open = 1'b0;
      if (!pri_accepted) return;
      nrec = pri_rs.n_rec;
      kept = (pri_beats < nrec) ? pri_beats : nrec;
      info = new();
      info.seq = pri_cur_seq;
      info.close_cycle = at;
      info.short_pri = kept < nrec;
      info.slot = pri_slot;
      slot_last_close[pri_slot] = at;
      if (info.short_pri) stream_event(IRQ_SHORT_PRI, at, info);
      info.beats = 0;
      info.records = 0;
      info.sat_emitted = 0;
      info.sat_all = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        cpx_arr_t samples, rec;
        fbk_record_result res;
        if (!pri_rs.ch_mask[c]) continue;
        samples = new[kept];
        foreach (samples[p]) samples[p] = pri_samples[c][p];
        rec = build_record(samples, kept, pri_rs, slot_cfg[pri_slot]);
        res = compute_record(rec, pri_rs, slot_res[pri_slot]);
        last_record = res;
        for (int i = 0; i < res.bin_data.size(); i++) begin
          if (res.bin_sat[i]) info.sat_all++;
          if (i >= res.first_bin && i <= res.last_bin) begin
            out_beat_t b;
            b.tdata = res.bin_data[i];
            b.tuser = {res.bin_sat[i], pri_cur_seq, 3'(c)};
            b.tlast = (i == res.last_bin);
            expected.push_back(b);
            beats_pushed++;
            info.beats++;
            if (res.bin_sat[i]) info.sat_emitted++;
          end
        end
        info.records++;
        info.record_end.push_back(info.beats);
        info.record_chan.push_back(c);
        info.record_noise.push_back(res.noise_sum);
        info.record_noise_count.push_back(res.noise_count);
      end
      pris.push_back(info);
      for (int c = 0; c < NUM_CH; c++) pri_samples[c].delete();
    endfunction

    function void pri_begin(longint at);
      start_regs_t prior;
      prior.seq = pri_seq;
      prior.act_valid = act_valid;
      prior.act_slot = act_slot;
      prior.act_rs = act_rs;
      start_cycles.push_back(at);
      start_before.push_back(status_value());
      start_regs.push_back(prior);

      // pending swap, before acceptance
      if (pend_valid) begin
        if (!pend_wave) begin
          act_rs = pend_rs;
          pend_valid = 1'b0;
          swap_done_at = at + 1;
        end else if (slot_state[pend_slot] == SLOT_READY) begin
          if (act_valid) begin
            slot_state[act_slot] = SLOT_RETIRED;
            retire_cycle[act_slot] = at;
            free_due[act_slot] = (slot_pris[act_slot] == 0) ? at + 2 : -1;
          end
          slot_pris[pend_slot] = 0;
          slot_state[pend_slot] = SLOT_ACTIVE;
          act_slot = pend_slot;
          act_valid = 1'b1;
          act_rs = pend_rs;
          pend_valid = 1'b0;
          swap_done_at = at + 1;
        end
      end

      pri_cur_seq = pri_seq;
      pri_seq++;
      pri_open = 1'b1;
      pri_beats = 0;
      pri_accepted = act_valid;
      if (act_valid) slot_pris[act_slot]++;
      else stream_event(IRQ_DROP_INACTIVE, at);
      pri_rs = act_rs;
      pri_slot = act_slot;
      for (int c = 0; c < NUM_CH; c++) pri_samples[c].delete();
    endfunction

    function void pri_sample(bit [255:0] tdata);
      if (pri_accepted && pri_beats < int'(pri_rs.n_rec)) begin
        for (int c = 0; c < NUM_CH; c++) begin
          cpx_t x;
          x.re = longint'(signed'(tdata[32*c+:16]));
          x.im = longint'(signed'(tdata[32*c+16+:16]));
          pri_samples[c].push_back(x);
        end
      end
      pri_beats++;
    endfunction

    function void axis_beat(bit [255:0] tdata, bit tuser, bit tlast);
      if (held && cycles > held_cycle) held_decide(1'b0);
      due_events();
      if (tuser) begin
        if (pri_open) begin
          stream_event(IRQ_FRAMING, cycles);
          pri_close(cycles);
        end
        if (start_may_meet_ready()) hold_start(tdata);
        pri_begin(cycles);
      end else if (!pri_open) begin
        stream_event(IRQ_FRAMING, cycles);
        return;
      end

      pri_sample(tdata);

      // A one-beat PRI closes once its start is decided
      if (tlast) begin
        if (held && held_cycle == cycles) held_tlast = 1'b1;
        else pri_close(cycles);
      end
    endfunction
  endclass

endpackage
