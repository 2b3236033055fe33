// Bit-exact class model of the adaptive engine's arithmetic
package fbk_apc_model_pkg;
  import fbk_apc_pkg::*;

  typedef bit [63:0] mag_t;
  typedef bit [127:0] wide_t;

  // Format operations on words. A word is taken apart into its sign, its significand m
  // and the exponent e of the significand's last bit, so that its value is m * 2^e.
  // Intermediate results keep a sticky bit below every bit that matters for rounding.
  //
  // In a clocked block, Verilator 5.052 can move a plain read or write of sat across a call, so
  // there it is read and cleared with take_sat() and set with raise_sat().
  class apc_fp;
    static bit sat;

    localparam int LAST_EXP = 255 - FP_BIAS;  // exponent of MAX's leading one
    localparam int FIRST_EXP = 1 - FP_BIAS;
    // Guard bits of the sum and extra bits of the quotient and the root. With the sticky bit below
    // them they round exactly as the exact result does, and up to F = 32 the sum and the product
    // stay within 64 bits.
    localparam int ADD_GUARD = 3;
    localparam int RECIP_SHIFT = 2 * FP_MANT_W + 2;
    localparam int SQRT_SHIFT = FP_MANT_W + 2 - FP_MANT_W % 2;

    // Rounding ties and flushed results, for coverage reports
    static longint ties = 0;
    static longint flushes = 0;

    static function longint tie_count();
      return ties;
    endfunction

    static function longint flush_count();
      return flushes;
    endfunction

    static function bit take_sat();
      bit s;
      s = sat;
      sat = 1'b0;
      return s;
    endfunction

    static function void raise_sat(bit s);
      sat |= s;
    endfunction

    static function int msb(mag_t x);
      int p;
      p = 0;
      for (int s = 32; s > 0; s >>= 1) if ((x >> (p + s)) != 0) p += s;
      return p;
    endfunction

    static function mag_t mant(fp_t a);
      return mag_t'({1'b1, a.frac});
    endfunction

    static function int expo(fp_t a);
      return int'(a.exp) - FP_BIAS - FP_FRAC_W;
    endfunction

    // Round m * 2^e to FP_MANT_W bits, then flush or saturate
    static function fp_t pack(bit sign, mag_t m, int e);
      fp_t r;
      int p, shift;
      mag_t keep, rest, half;
      if (m == 0) return FP_ZERO;

      p = msb(m);
      if (p >= FP_MANT_W) begin
        shift = p - FP_FRAC_W;
        keep = m >> shift;
        rest = m & ((mag_t'(1) << shift) - 1);
        half = mag_t'(1) << (shift - 1);
        if (rest == half) ties++;
        if (rest > half || (rest == half && keep[0])) keep++;
        if (keep[FP_MANT_W]) begin
          keep >>= 1;
          shift++;
        end
        e += shift;
      end else begin
        keep = m << (FP_FRAC_W - p);
        e -= FP_FRAC_W - p;
      end

      e += FP_FRAC_W;
      if (e < FIRST_EXP) begin
        flushes++;
        return FP_ZERO;
      end
      if (e > LAST_EXP) begin
        sat = 1'b1;
        r = FP_MAX;
        r.sign = sign;
        return r;
      end
      r.sign = sign;
      r.exp = FP_EXP_W'(e + FP_BIAS);
      r.frac = keep[FP_FRAC_W-1:0];
      return r;
    endfunction

    static function fp_t neg(fp_t a);
      if (a.exp == 0) return FP_ZERO;
      a.sign = ~a.sign;
      return a;
    endfunction

    static function fp_t add(fp_t a, fp_t b);
      fp_t t;
      mag_t upper, lower, lost;
      int d, e;
      if (a.exp == 0) return (b.exp == 0) ? FP_ZERO : b;
      if (b.exp == 0) return a;
      if (b.exp > a.exp) begin
        t = a;
        a = b;
        b = t;
      end

      // align b below a, the last bit being sticky only
      d = int'(a.exp) - int'(b.exp);
      upper = mant(a) << (ADD_GUARD + 1);
      e = expo(a) - ADD_GUARD - 1;
      if (d > FP_MANT_W + ADD_GUARD) begin
        lower = 1;
      end else begin
        lower = mant(b) << ADD_GUARD;
        lost = lower & ((mag_t'(1) << d) - 1);
        lower = ((lower >> d) << 1) | mag_t'(lost != 0);
      end

      if (a.sign == b.sign) return pack(a.sign, upper + lower, e);
      if (upper == lower) return FP_ZERO;
      if (upper > lower) return pack(a.sign, upper - lower, e);
      return pack(b.sign, lower - upper, e);
    endfunction

    static function fp_t sub(fp_t a, fp_t b);
      return add(a, neg(b));
    endfunction

    static function fp_t mul(fp_t a, fp_t b);
      if (a.exp == 0 || b.exp == 0) return FP_ZERO;
      return pack(a.sign ^ b.sign, mant(a) * mant(b), expo(a) + expo(b));
    endfunction

    static function fp_t recip(fp_t a);
      wide_t num, quo, rem;
      if (a.exp == 0) begin
        sat = 1'b1;
        return FP_MAX;
      end
      num = wide_t'(1) << RECIP_SHIFT;
      quo = num / wide_t'(mant(a));
      rem = num % wide_t'(mant(a));
      return pack(a.sign, mag_t'((quo << 1) | wide_t'(rem != 0)), -RECIP_SHIFT - 1 - expo(a));
    endfunction

    static function wide_t isqrt(wide_t x);
      wide_t r, one;
      r = 0;
      one = wide_t'(1) << (2 * ((FP_MANT_W + 2 + SQRT_SHIFT) / 2));  // an even power above x
      while (one > x) one >>= 2;
      while (one != 0) begin
        if (x >= r + one) begin
          x -= r + one;
          r = (r >> 1) + one;
        end else begin
          r >>= 1;
        end
        one >>= 2;
      end
      return r;
    endfunction

    static function fp_t sqrt(fp_t a);
      wide_t m, root;
      int e;
      if (a.exp == 0 || a.sign) return FP_ZERO;
      m = wide_t'(mant(a));
      e = expo(a);
      if (e % 2 != 0) begin
        m <<= 1;
        e -= 1;
      end
      m <<= SQRT_SHIFT;
      root = isqrt(m);
      return pack(1'b0, mag_t'((root << 1) | wide_t'(m != root * root)), (e - SQRT_SHIFT) / 2 - 1);
    endfunction

    static function fp_t cvt(longint n);
      if (n == 0) return FP_ZERO;
      return pack(n < 0, (n < 0) ? mag_t'(-n) : mag_t'(n), 0);
    endfunction

    // Order of values; shift scales the word by 2^shift
    static function longint order(fp_t a, int shift);
      longint k;
      if (a.exp == 0) return 0;
      k = ((longint'(a.exp) + longint'(shift) + 64) << FP_FRAC_W) | longint'(a.frac);
      return a.sign ? -k : k;
    endfunction

    static function bit less(fp_t a, fp_t b);
      return order(a, 0) < order(b, 0);
    endfunction

    // a < b / 2, exactly
    static function bit less_half(fp_t a, fp_t b);
      return order(a, 0) < order(b, -1);
    endfunction

    // Complex forms

    static function cfp_t cvtc(longint re, longint im);
      cfp_t z;
      z.re = cvt(re);
      z.im = cvt(im);
      return z;
    endfunction

    static function cfp_t conj(cfp_t z);
      z.im = neg(z.im);
      return z;
    endfunction

    static function cfp_t scale(cfp_t z, fp_t r);
      cfp_t y;
      y.re = mul(z.re, r);
      y.im = mul(z.im, r);
      return y;
    endfunction

    static function cfp_t cmulc(cfp_t a, cfp_t b);
      cfp_t y;
      y.re = add(mul(a.re, b.re), mul(a.im, b.im));
      y.im = sub(mul(a.im, b.re), mul(a.re, b.im));
      return y;
    endfunction

    static function fp_t norm(cfp_t z);
      return add(mul(z.re, z.re), mul(z.im, z.im));
    endfunction

    // With real_only the imaginary part is not computed, so it cannot saturate
    static function cfp_t cmac(cfp_t c, cfp_t a, cfp_t b, bit sub, bit real_only);
      cfp_t t, y;
      t.re = add(mul(a.re, b.re), mul(a.im, b.im));
      y.re = add(c.re, sub ? neg(t.re) : t.re);
      if (real_only) begin
        y.im = FP_ZERO;
      end else begin
        t.im = add(mul(a.im, b.re), neg(mul(a.re, b.im)));
        y.im = add(c.im, sub ? neg(t.im) : t.im);
      end
      return y;
    endfunction

    // floor(a * 2^OUT_FRAC + 1/2), clamped to OUT_W bits
    static function logic signed [31:0] to_fixed(fp_t a, output bit clamped);
      longint v, top, bottom;
      int shift;
      top = (longint'(1) <<< (OUT_W - 1)) - 1;
      bottom = -(longint'(1) <<< (OUT_W - 1));
      clamped = 1'b0;
      if (a.exp == 0) return '0;

      // Past 32 - F the magnitude is at least 2^32, and the shift could overflow 64 bits
      shift = expo(a) + OUT_FRAC;
      if (shift >= 0) begin
        if (shift > 32 - FP_MANT_W) v = longint'(1) <<< 62;
        else v = longint'(mant(a)) <<< shift;
        if (a.sign) v = -v;
      end else if (shift < -FP_MANT_W - 1) begin
        v = 0;
      end else begin
        v = a.sign ? -longint'(mant(a)) : longint'(mant(a));
        v = (v + (longint'(1) <<< (-shift - 1))) >>> (-shift);
      end

      if (v > top) begin
        clamped = 1'b1;
        v = top;
      end else if (v < bottom) begin
        clamped = 1'b1;
        v = bottom;
      end
      return v[31:0];
    endfunction

    // Reals for stimulus and reports only

    static function real to_real(fp_t a);
      real v;
      if (a.exp == 0) return 0.0;
      v = (1.0 + real'(a.frac) / real'(longint'(1) << FP_FRAC_W)) * $pow(2.0, real'(int'(a.exp) - int'(FP_BIAS)));
      return a.sign ? -v : v;
    endfunction

    static function fp_t from_real(real v);
      bit outer, sign;
      int e;
      real whole;
      mag_t m;
      fp_t r;
      if (v == 0.0) return FP_ZERO;
      sign = v < 0.0;
      if (sign) v = -v;
      // values far out of range end in a flush or saturation
      e = 0;
      while (v >= 2.0 && e < 1100) begin
        v /= 2.0;
        e++;
      end
      if (v >= 2.0) v = 1.0;
      while (v < 1.0) begin
        v *= 2.0;
        e--;
      end
      v *= $pow(2.0, 52.0);
      whole = $floor(v);
      m = (mag_t'(longint'(whole)) << 1) | mag_t'(v != whole);
      outer = take_sat();
      r = pack(sign, m, e - 53);
      void'(take_sat());
      raise_sat(outer);
      return r;
    endfunction
  endclass

  // One PRI's arithmetic for one channel. The solver step is solve_cell, because solve is a
  // keyword of the language.
  class apc_calc;
    typedef cfp_t dwin_t[DWIN_ROWS][DWIN_COLS];

    int n, k, r0, l, m, n_rec;
    bit alpha_half, gc;
    fp_t sigma2;
    int tap_re[N_MAX], tap_im[N_MAX];
    int raw_re[$], raw_im[$];

    longint e_s;
    fp_t inv_es, sqrt_es;
    cfp_t lag[N_MAX][N_MAX];

    function void derive();
      longint re, im;
      e_s = 0;
      for (int i = 0; i < n; i++) e_s += longint'(tap_re[i]) * tap_re[i] + longint'(tap_im[i]) * tap_im[i];
      inv_es = apc_fp::recip(apc_fp::cvt(e_s));
      sqrt_es = apc_fp::sqrt(apc_fp::cvt(e_s));

      foreach (lag[d, i]) lag[d][i] = '0;
      for (int d = 0; d < n; d++) begin
        for (int i = 0; i < n - d; i++) begin
          re = longint'(tap_re[i]) * tap_re[i+d] + longint'(tap_im[i]) * tap_im[i+d];
          im = longint'(tap_im[i]) * tap_re[i+d] - longint'(tap_re[i]) * tap_im[i+d];
          lag[d][i] = apc_fp::cvtc(re, im);
        end
      end
    endfunction

    function void sample(int t, output int re, output int im);
      re = 0;
      im = 0;
      if (t < 0 || t < m || t >= n_rec) return;
      if (t < raw_re.size()) re = raw_re[t];
      if (t < raw_im.size()) im = raw_im[t];
    endfunction

    function cfp_t mf(int pos, output bit sat);
      bit outer;
      longint zr, zi;
      int yr, yi, p;
      cfp_t x;
      p = r0 - (n - 1) + pos;
      zr = 0;
      zi = 0;
      for (int i = 0; i < n; i++) begin
        sample(p + i, yr, yi);
        zr += longint'(tap_re[i]) * yr + longint'(tap_im[i]) * yi;
        zi += longint'(tap_re[i]) * yi - longint'(tap_im[i]) * yr;
      end

      outer = apc_fp::take_sat();
      x = apc_fp::scale(apc_fp::cvtc(zr, zi), inv_es);
      sat = apc_fp::take_sat();
      apc_fp::raise_sat(outer | sat);
      return x;
    endfunction

    function fp_t rho(cfp_t x, output bit sat);
      bit outer;
      fp_t r;
      outer = apc_fp::take_sat();
      r = apc_fp::norm(x);
      if (alpha_half) r = apc_fp::sqrt(r);
      sat = apc_fp::take_sat();
      apc_fp::raise_sat(outer | sat);
      return r;
    endfunction

    // Positions past the extended window read as zero
    function fp_t rho_at(const ref fp_t rho_prev[], input int pos);
      if (pos < 0 || pos >= l + 2 * (n - 1) || pos >= rho_prev.size()) return FP_ZERO;
      return rho_prev[pos];
    endfunction

    function void lag_window(const ref fp_t rho_prev[], input int b, output dwin_t w,
                             output bit col_sat[DWIN_COLS]);
      bit outer, entry_sat;
      int base, last, yr, yi;
      cfp_t acc;
      fp_t r;
      base = r0 + LANES * b;
      foreach (w[i, j]) w[i][j] = '0;
      foreach (col_sat[j]) col_sat[j] = 1'b0;

      // Only the lag sums that a cell of the window uses count
      last = (r0 + l - 1 - base < LANES - 1) ? r0 + l - 1 - base : LANES - 1;
      outer = apc_fp::take_sat();
      for (int c = 0; c < LANES + n - 1; c++) begin
        for (int d = 0; d < n && c < LANES + n - 1 - d; d++) begin
          acc = '0;
          for (int i = 0; i <= n - 1 - d; i++) begin
            r = rho_at(rho_prev, base + c - i - r0 + n - 1);
            acc.re = apc_fp::add(acc.re, apc_fp::mul(r, lag[d][i].re));
            acc.im = apc_fp::add(acc.im, apc_fp::mul(r, lag[d][i].im));
          end
          if (d == 0) acc.re = apc_fp::add(acc.re, sigma2);
          w[d][c] = acc;
          entry_sat = apc_fp::take_sat();
          outer |= entry_sat;
          if (c <= last + n - 1 - d) col_sat[c] |= entry_sat;
        end

        // The record bank keeps no sample past the extended window's reach
        yr = 0;
        yi = 0;
        if (base + c < r0 + l + 2 * (n - 1)) sample(base + c, yr, yi);
        w[DWIN_ROW_Y][c] = apc_fp::cvtc(longint'(yr), longint'(yi));
        if (c < LANES) w[DWIN_ROW_RHO][c].re = rho_at(rho_prev, base + c - r0 + n - 1);
      end
      apc_fp::raise_sat(outer);
    endfunction

    function void solve_cell(const ref dwin_t w, input int lane, output fp_t q, output cfp_t g,
                             output fp_t rho, output bit clamp, output bit sat);
      cfp_t b[BORDER_MAX][BORDER_MAX];
      cfp_t scaled[BORDER_MAX];
      fp_t pivot, r;
      bit outer;

      // bordered matrix, lower triangle
      foreach (b[i, j]) b[i][j] = '0;
      for (int i = 0; i < n; i++) begin
        b[i][i].re = w[0][lane+i].re;
        for (int j = 0; j < i; j++) b[i][j] = apc_fp::conj(w[i-j][lane+j]);
        b[n][i] = apc_fp::conj(apc_fp::cvtc(longint'(tap_re[i]), longint'(tap_im[i])));
        b[n+1][i] = apc_fp::conj(w[DWIN_ROW_Y][lane+i]);
      end
      rho = w[DWIN_ROW_RHO][lane].re;

      outer = apc_fp::take_sat();
      clamp = 1'b0;
      for (int j = 0; j < n; j++) begin
        pivot = b[j][j].re;
        if (apc_fp::less(pivot, sigma2)) begin
          if (apc_fp::less_half(pivot, sigma2)) clamp = 1'b1;
          pivot = sigma2;
        end
        r = apc_fp::recip(pivot);

        for (int i = j + 1; i <= n + 1; i++) scaled[i] = apc_fp::scale(b[i][j], r);
        for (int i = j + 1; i <= n + 1; i++)
          for (int c = j + 1; c <= i; c++)
            if (!(i == n + 1 && c == n + 1)) b[i][c] = apc_fp::cmac(b[i][c], scaled[i], b[c][j], 1'b1, i == c);
      end

      q = apc_fp::neg(b[n][n].re);
      g.re = apc_fp::neg(b[n+1][n].re);
      g.im = b[n+1][n].im;
      sat = apc_fp::take_sat();
      apc_fp::raise_sat(outer | sat);
    endfunction

    function void estimate(int stage, fp_t q, cfp_t g, fp_t rho_prev, output cfp_t x, output fp_t rho_new,
                           output cfp_t o, output bit sat);
      bit outer, rho_sat;
      outer = apc_fp::take_sat();
      if (gc) x = apc_fp::scale(g, apc_fp::recip(q));
      else x = apc_fp::scale(g, rho_prev);
      rho_new = FP_ZERO;
      o = '0;
      if (stage < k) rho_new = rho(x, rho_sat);
      else o = apc_fp::scale(x, sqrt_es);
      sat = apc_fp::take_sat();
      apc_fp::raise_sat(outer | sat);
    endfunction

    // Stage 0 of one position: rho_0 when later stages follow, otherwise the output
    function void estimate_mf(cfp_t x0, output fp_t rho_new, output cfp_t o, output bit sat);
      bit outer, rho_sat;
      outer = apc_fp::take_sat();
      rho_new = FP_ZERO;
      o = '0;
      if (k > 0) rho_new = rho(x0, rho_sat);
      else o = apc_fp::scale(x0, sqrt_es);
      sat = apc_fp::take_sat();
      apc_fp::raise_sat(outer | sat);
    endfunction

    function void record(output int out_re[], output int out_im[], output bit out_sat[], output int clamps,
                         output int sats);
      fp_t rho_prev[], rho_next[];
      dwin_t w;
      bit col_sat[DWIN_COLS];
      cfp_t x, o;
      fp_t q, r, rho_cell;
      cfp_t g;
      bit flag, clamp, clamp_re, clamp_im;
      int ext, index;

      derive();
      ext = l + 2 * (n - 1);
      out_re = new[l];
      out_im = new[l];
      out_sat = new[l];
      rho_prev = new[ext];
      clamps = 0;
      sats = 0;

      // stage 0
      for (int pos = 0; pos < ext; pos++) begin
        x = mf(pos, flag);
        sats += flag;
        if (k > 0) begin
          estimate_mf(x, rho_prev[pos], o, flag);
          sats += flag;
        end else if (pos >= n - 1 && pos < n - 1 + l) begin
          estimate_mf(x, r, o, flag);
          sats += flag;
          out_re[pos-n+1] = apc_fp::to_fixed(o.re, clamp_re);
          out_im[pos-n+1] = apc_fp::to_fixed(o.im, clamp_im);
          out_sat[pos-n+1] = clamp_re | clamp_im;
        end
      end

      // stages 1 .. K, batch by batch
      for (int stage = 1; stage <= k; stage++) begin
        rho_next = rho_prev;
        for (int b = 0; b < (l + LANES - 1) / LANES; b++) begin
          lag_window(rho_prev, b, w, col_sat);
          foreach (col_sat[c]) sats += col_sat[c];
          for (int lane = 0; lane < LANES; lane++) begin
            index = LANES * b + lane;
            if (index >= l) break;
            solve_cell(w, lane, q, g, rho_cell, clamp, flag);
            clamps += clamp;
            sats += flag;
            estimate(stage, q, g, rho_cell, x, r, o, flag);
            sats += flag;
            if (stage < k) begin
              rho_next[index+n-1] = r;
            end else begin
              out_re[index] = apc_fp::to_fixed(o.re, clamp_re);
              out_im[index] = apc_fp::to_fixed(o.im, clamp_im);
              out_sat[index] = clamp_re | clamp_im;
            end
          end
        end
        rho_prev = rho_next;
      end
    endfunction
  endclass

endpackage
