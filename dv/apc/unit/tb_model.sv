// Self-test of the adaptive engine's class model
module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;

  localparam int IDENTITY_ROUNDS = 20000;
  localparam int PRINT_LIMIT = 40;
  localparam int XCHECK_PRINT = 8;
  localparam int EXACT_ROUNDS = 20000;

  // 2^-8, the last bit of an output word
  localparam fp_t OUT_LSB = '{sign: 1'b0, exp: FP_EXP_W'(FP_BIAS - OUT_FRAC), frac: '0};

  // Integers of this many bits, sign included, convert exactly and fit an output word
  localparam int EXACT_INT_W = (FP_MANT_W + 1 < OUT_W) ? FP_MANT_W + 1 : OUT_W;

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
      return;
    end
    failed++;
    if (failed <= PRINT_LIMIT) $error("%s", what);
  endfunction

  function automatic string show(fp_t a);
    return $sformatf("%h (%g)", a, apc_fp::to_real(a));
  endfunction

  function automatic bit pick_bit();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic fp_t rand_word(int e_lo, int e_hi);
    fp_t w;
    w.sign = pick_bit();
    w.exp = FP_EXP_W'(e_lo + int'($urandom_range(0, e_hi - e_lo)));
    w.frac = FP_FRAC_W'($urandom);
    return w;
  endfunction

  function automatic fp_t any_word();
    case ($urandom_range(0, 7))
      0: return FP_ZERO;
      1: return rand_word(1, 4);
      2: return rand_word(251, 255);
      3: return rand_word(100, 154);
      default: return rand_word(1, 255);
    endcase
  endfunction

  function automatic cfp_t any_complex();
    cfp_t z;
    z.re = any_word();
    z.im = any_word();
    return z;
  endfunction

  // Hand-checked results

  task automatic expect_op(string what, fp_t seen, bit seen_sat, logic [FP_W-1:0] want, bit want_sat);
    check(seen === fp_t'(want) && seen_sat == want_sat,
          $sformatf("%s: expected %h sat %b, seen %s sat %b", what, want, want_sat, show(seen), seen_sat));
  endtask

  task automatic binary_case(string op, logic [FP_W-1:0] a, logic [FP_W-1:0] b, logic [FP_W-1:0] want,
                             bit want_sat);
    fp_t r;
    bit s;
    void'(apc_fp::take_sat());
    case (op)
      "add": r = apc_fp::add(a, b);
      "sub": r = apc_fp::sub(a, b);
      "mul": r = apc_fp::mul(a, b);
      "recip": r = apc_fp::recip(a);
      "sqrt": r = apc_fp::sqrt(a);
      default: r = 'x;
    endcase
    s = apc_fp::take_sat();
    expect_op($sformatf("%s(%h, %h)", op, a, b), r, s, want, want_sat);
  endtask

  task automatic expect_fixed(logic [FP_W-1:0] a, logic signed [31:0] want, bit want_clamped);
    bit clamped;
    logic signed [31:0] word;
    word = apc_fp::to_fixed(a, clamped);
    check(word == want && clamped == want_clamped,
          $sformatf("to_fixed(%h): expected %0d clamped %b, seen %0d clamped %b", a, want, want_clamped, word,
                    clamped));
  endtask

  // Words of F = 24
  task automatic hand_cases();
    bit clamped;
    logic signed [31:0] word;

    // ties to even and the sticky bit
    binary_case("add", 32'h3f80_0000, 32'h3380_0000, 32'h3f80_0000, 0);
    binary_case("add", 32'h3f80_0001, 32'h3380_0000, 32'h3f80_0002, 0);
    binary_case("add", 32'h3f80_0000, 32'h3380_0001, 32'h3f80_0001, 0);
    binary_case("sub", 32'h3f80_0000, 32'h3300_0000, 32'h3f80_0000, 0);
    binary_case("sub", 32'h3f80_0000, 32'h3380_0000, 32'h3f7f_ffff, 0);

    // exact zero, flush and saturation of sums
    binary_case("add", 32'h3fc0_0000, 32'hbfc0_0000, 32'h0000_0000, 0);
    binary_case("add", 32'h00c0_0000, 32'h8080_0000, 32'h0000_0000, 0);
    binary_case("add", 32'h7fff_ffff, 32'h7380_0000, 32'h7fff_ffff, 1);
    binary_case("add", 32'h7fff_ffff, 32'h7300_0000, 32'h7fff_ffff, 0);
    binary_case("add", 32'hffff_ffff, 32'hf380_0000, 32'hffff_ffff, 1);
    binary_case("add", 32'h0000_0000, 32'hc040_0000, 32'hc040_0000, 0);

    // products at the ends of the range; the first rounds up to 2^-126
    binary_case("mul", 32'h2000_0001, 32'h1fff_fffe, 32'h0080_0000, 0);
    binary_case("mul", 32'h2000_0001, 32'h1fff_fffd, 32'h0000_0000, 0);
    binary_case("mul", 32'h1f80_0000, 32'h2000_0000, 32'h0000_0000, 0);
    binary_case("mul", 32'h7fff_ffff, 32'h3f80_0001, 32'h7fff_ffff, 1);
    binary_case("mul", 32'h5f80_0000, 32'h5f80_0000, 32'h7f80_0000, 0);
    binary_case("mul", 32'h5f80_0000, 32'h6000_0000, 32'h7fff_ffff, 1);
    binary_case("mul", 32'hc000_0000, 32'h0000_0000, 32'h0000_0000, 0);

    // reciprocals: 1/3, the zero operand and both ends
    binary_case("recip", 32'h4040_0000, 0, 32'h3eaa_aaab, 0);
    binary_case("recip", 32'hc040_0000, 0, 32'hbeaa_aaab, 0);
    binary_case("recip", 32'h0000_0000, 0, 32'h7fff_ffff, 1);
    binary_case("recip", 32'h0080_0000, 0, 32'h7e80_0000, 0);
    binary_case("recip", 32'h7e80_0000, 0, 32'h0080_0000, 0);
    binary_case("recip", 32'h7eff_ffff, 0, 32'h0000_0000, 0);
    binary_case("recip", 32'h7fff_ffff, 0, 32'h0000_0000, 0);

    // square roots
    binary_case("sqrt", 32'h4000_0000, 0, 32'h3fb5_04f3, 0);
    binary_case("sqrt", 32'h4080_0000, 0, 32'h4000_0000, 0);
    binary_case("sqrt", 32'hc080_0000, 0, 32'h0000_0000, 0);
    binary_case("sqrt", 32'h7fff_ffff, 0, 32'h5fb5_04f3, 0);
    binary_case("sqrt", 32'h0080_0000, 0, 32'h2000_0000, 0);

    // integers
    expect_op("cvt(2^24 + 1)", apc_fp::cvt(64'd16777217), 0, 32'h4b80_0000, 0);
    expect_op("cvt(2^24 + 3)", apc_fp::cvt(64'd16777219), 0, 32'h4b80_0002, 0);
    expect_op("cvt(2^24 - 1)", apc_fp::cvt(64'd16777215), 0, 32'h4b7f_ffff, 0);
    expect_op("cvt(-2^63)", apc_fp::cvt(64'h8000_0000_0000_0000), 0, 32'hdf00_0000, 0);
    expect_op("cvt(2^63 - 1)", apc_fp::cvt(64'h7fff_ffff_ffff_ffff), 0, 32'h5f00_0000, 0);
    expect_op("cvt(-1)", apc_fp::cvt(-64'sd1), 0, 32'hbf80_0000, 0);
    expect_op("cvt(0)", apc_fp::cvt(0), 0, 32'h0000_0000, 0);
    expect_op("neg(0)", apc_fp::neg(FP_ZERO), 0, 32'h0000_0000, 0);

    // output words, floor(x + 1/2)
    word = apc_fp::to_fixed(32'h3c20_0000, clamped);
    check(word == 3 && !clamped, $sformatf("to_fixed(2.5 / 256) = %0d clamped %b", word, clamped));
    word = apc_fp::to_fixed(32'hbc20_0000, clamped);
    check(word == -2 && !clamped, $sformatf("to_fixed(-2.5 / 256) = %0d clamped %b", word, clamped));
    word = apc_fp::to_fixed(32'h3b00_0000, clamped);
    check(word == 1 && !clamped, $sformatf("to_fixed(1 / 512) = %0d", word));
    word = apc_fp::to_fixed(32'hbb00_0000, clamped);
    check(word == 0 && !clamped, $sformatf("to_fixed(-1 / 512) = %0d", word));
    word = apc_fp::to_fixed(32'h4b00_0000, clamped);
    check(word == 32'sh7fff_ffff && clamped, $sformatf("to_fixed(2^23) = %0d clamped %b", word, clamped));
    word = apc_fp::to_fixed(32'hcb00_0000, clamped);
    check(word == 32'sh8000_0000 && !clamped, $sformatf("to_fixed(-2^23) = %0d clamped %b", word, clamped));
    word = apc_fp::to_fixed(32'h4aff_ffff, clamped);
    check(word == 32'sh7fff_ff80 && !clamped, $sformatf("to_fixed(2^23 - 1/2) = %h", word));

    // comparisons
    check(apc_fp::less(32'h8080_0000, FP_ZERO), "-2^-126 < 0");
    check(apc_fp::less(FP_ZERO, 32'h0080_0000), "0 < 2^-126");
    check(!apc_fp::less(32'h3f80_0000, 32'h3f80_0000), "1 < 1");
    check(apc_fp::less(32'h3f80_0000, 32'h3f80_0001), "1 < 1 + 2^-23");
    check(apc_fp::less(32'hbf80_0001, 32'hbf80_0000), "-(1 + 2^-23) < -1");
    check(apc_fp::less_half(32'h0000_0000, 32'h0080_0000), "0 < 2^-127");
    check(!apc_fp::less_half(32'h3f00_0000, 32'h3f80_0000), "1/2 < 1/2");
    check(apc_fp::less_half(32'h3eff_ffff, 32'h3f80_0000), "1/2 - 2^-25 < 1/2");
  endtask

  // Words of F = 32
  task automatic hand_cases_32();
    // ties to even and the sticky bit, with 2^-32 half of 1's last bit
    binary_case("add", 40'h3f_8000_0000, 40'h2f_8000_0000, 40'h3f_8000_0000, 0);
    binary_case("add", 40'h3f_8000_0001, 40'h2f_8000_0000, 40'h3f_8000_0002, 0);
    binary_case("add", 40'h3f_8000_0000, 40'h2f_8000_0001, 40'h3f_8000_0001, 0);
    binary_case("sub", 40'h3f_8000_0000, 40'h2f_8000_0000, 40'h3f_7fff_ffff, 0);
    binary_case("sub", 40'h3f_8000_0000, 40'h2f_0000_0000, 40'h3f_8000_0000, 0);
    binary_case("add", 40'h7f_ffff_ffff, 40'h6f_8000_0000, 40'h7f_ffff_ffff, 1);
    binary_case("add", 40'h7f_ffff_ffff, 40'h6f_0000_0000, 40'h7f_ffff_ffff, 0);

    // the tie (1 + 2^-16)^2 = 1 + 2^-15 + 2^-32, and both ends of the range
    binary_case("mul", 40'h3f_8000_8000, 40'h3f_8000_8000, 40'h3f_8001_0000, 0);
    binary_case("mul", 40'h20_0000_0001, 40'h1f_ffff_fffe, 40'h00_8000_0000, 0);
    binary_case("mul", 40'h20_0000_0001, 40'h1f_ffff_fffd, 40'h00_0000_0000, 0);
    binary_case("mul", 40'h7f_ffff_ffff, 40'h3f_8000_0001, 40'h7f_ffff_ffff, 1);
    binary_case("mul", 40'h5f_8000_0000, 40'h5f_8000_0000, 40'h7f_8000_0000, 0);

    // reciprocals and square roots
    binary_case("recip", 40'h40_4000_0000, 0, 40'h3e_aaaa_aaab, 0);
    binary_case("recip", 40'hc0_4000_0000, 0, 40'hbe_aaaa_aaab, 0);
    binary_case("recip", 40'h00_0000_0000, 0, 40'h7f_ffff_ffff, 1);
    binary_case("recip", 40'h00_8000_0000, 0, 40'h7e_8000_0000, 0);
    binary_case("recip", 40'h7e_8000_0000, 0, 40'h00_8000_0000, 0);
    binary_case("recip", 40'h7f_ffff_ffff, 0, 40'h00_0000_0000, 0);
    binary_case("sqrt", 40'h40_0000_0000, 0, 40'h3f_b504_f334, 0);
    binary_case("sqrt", 40'h40_8000_0000, 0, 40'h40_0000_0000, 0);
    binary_case("sqrt", 40'h7f_ffff_ffff, 0, 40'h5f_b504_f334, 0);
    binary_case("sqrt", 40'h00_8000_0000, 0, 40'h20_0000_0000, 0);

    // integers of 33 bits
    expect_op("cvt(2^32 + 1)", apc_fp::cvt(64'd4294967297), 0, 40'h4f_8000_0000, 0);
    expect_op("cvt(2^32 + 3)", apc_fp::cvt(64'd4294967299), 0, 40'h4f_8000_0002, 0);
    expect_op("cvt(2^32 - 1)", apc_fp::cvt(64'd4294967295), 0, 40'h4f_7fff_ffff, 0);
    expect_op("cvt(-2^63)", apc_fp::cvt(64'h8000_0000_0000_0000), 0, 40'hdf_0000_0000, 0);

    // output words next to the clamp, where 2^23 - 2^-9 rounds up to 2^31
    expect_fixed(40'h4a_ffff_fffe, 32'sh7fff_ffff, 0);
    expect_fixed(40'h4a_ffff_ffff, 32'sh7fff_ffff, 1);
    expect_fixed(40'hcb_0000_0000, 32'sh8000_0000, 0);
    expect_fixed(40'hcb_0000_0001, 32'sh8000_0000, 1);
    expect_fixed(40'hca_ffff_ffff, 32'sh8000_0001, 0);
    expect_fixed(40'h3c_2000_0000, 3, 0);
    expect_fixed(40'hbc_2000_0000, -2, 0);

    // 2^60 and 2^55 (2 - 2^-31) are shifted by 37 and 32 bits
    expect_fixed(40'h5d_8000_0000, 32'sh7fff_ffff, 1);
    expect_fixed(40'hdd_8000_0000, 32'sh8000_0000, 1);
    expect_fixed(40'h5b_7fff_ffff, 32'sh7fff_ffff, 1);
    expect_fixed(40'hdb_7fff_ffff, 32'sh8000_0000, 1);
  endtask

  // Identities that hold bit for bit

  task automatic identities();
    fp_t a, b, r1, r2;
    cfp_t x, y, z, u, v;
    bit s1, s2, clamped;
    longint n;
    int bad;
    bad = failed;
    for (int i = 0; i < IDENTITY_ROUNDS; i++) begin
      a = any_word();
      b = any_word();
      x = any_complex();
      y = any_complex();
      z = any_complex();

      // commutative and fsub = fadd(a, neg(b)), saturation included
      void'(apc_fp::take_sat());
      r1 = apc_fp::add(a, b);
      s1 = apc_fp::take_sat();
      r2 = apc_fp::add(b, a);
      s2 = apc_fp::take_sat();
      check(r1 === r2 && s1 == s2, $sformatf("add(%h, %h) not commutative", a, b));
      r1 = apc_fp::mul(a, b);
      s1 = apc_fp::take_sat();
      r2 = apc_fp::mul(b, a);
      s2 = apc_fp::take_sat();
      check(r1 === r2 && s1 == s2, $sformatf("mul(%h, %h) not commutative", a, b));
      check(apc_fp::sub(a, b) === apc_fp::add(a, apc_fp::neg(b)), $sformatf("sub(%h, %h)", a, b));
      check(apc_fp::add(a, apc_fp::neg(a)) === FP_ZERO, $sformatf("a - a for %h", a));
      check(apc_fp::mul(a, FP_ONE) === a && apc_fp::add(a, FP_ZERO) === a && apc_fp::neg(apc_fp::neg(a)) === a,
            $sformatf("neutral elements for %h", a));

      // cmac with b = (r, 0) and c = 0 is scale, and with c it is one lag-sum step
      u.re = b;
      u.im = FP_ZERO;
      check(apc_fp::cmac('0, x, u, 1'b0, 1'b0) === apc_fp::scale(x, b), $sformatf("cmac scale %h by %h", x, b));
      v.re = apc_fp::add(z.re, apc_fp::mul(b, x.re));
      v.im = apc_fp::add(z.im, apc_fp::mul(b, x.im));
      check(apc_fp::cmac(z, x, u, 1'b0, 1'b0) === v, $sformatf("cmac lag step %h %h %h", z, x, b));

      // cmac against cmulc, both signs, and with the imaginary part dropped
      u = apc_fp::cmulc(x, y);
      v.re = apc_fp::sub(z.re, u.re);
      v.im = apc_fp::sub(z.im, u.im);
      check(apc_fp::cmac(z, x, y, 1'b1, 1'b0) === v, $sformatf("cmac sub %h %h %h", z, x, y));
      v.re = apc_fp::add(z.re, u.re);
      v.im = apc_fp::add(z.im, u.im);
      check(apc_fp::cmac(z, x, y, 1'b0, 1'b0) === v, $sformatf("cmac add %h %h %h", z, x, y));
      v.im = FP_ZERO;
      check(apc_fp::cmac(z, x, y, 1'b0, 1'b1) === v, $sformatf("cmac real %h %h %h", z, x, y));

      // a conj(a) is real and its real part is the norm
      u = apc_fp::cmulc(x, x);
      check(u.im === FP_ZERO && u.re === apc_fp::norm(x), $sformatf("cmulc(%h, %h)", x, x));

      // reals hold every word exactly
      check(apc_fp::from_real(apc_fp::to_real(a)) === a, $sformatf("from_real(to_real(%h))", a));
      check(apc_fp::less(a, b) == (apc_fp::to_real(a) < apc_fp::to_real(b)), $sformatf("less(%h, %h)", a, b));

      // squares of short significands are exact
      a = rand_word(64, 190);
      a.frac[10:0] = '0;
      a.sign = 1'b0;
      check(apc_fp::sqrt(apc_fp::mul(a, a)) === a, $sformatf("sqrt(%h^2)", a));
      check(apc_fp::recip(apc_fp::recip({1'b0, a.exp, FP_FRAC_W'(0)})) === {1'b0, a.exp, FP_FRAC_W'(0)},
            $sformatf("recip(recip(2^e)) for %h", a));

      // short integers convert exactly and come back through the output word
      n = longint'($signed($urandom)) >>> (32 - EXACT_INT_W);
      check(apc_fp::to_real(apc_fp::cvt(n)) == real'(n), $sformatf("cvt(%0d)", n));
      check(apc_fp::to_fixed(apc_fp::mul(apc_fp::cvt(n), OUT_LSB), clamped) == n && !clamped,
            $sformatf("to_fixed(%0d / 256)", n));
    end
    $display("identities: %0d rounds, %0d failures", IDENTITY_ROUNDS, failed - bad);
  endtask

  // Exact references. A word's value is mant * 2^expo in wide integers, and each reference
  // rounds the exact result once, at the compiled F.

  localparam int BIG_W = 384;
  typedef logic [BIG_W-1:0] big_t;
  typedef logic signed [BIG_W:0] signed_big_t;

  longint exact_ties, exact_flushes, exact_sats;

  function automatic big_t word_mant(fp_t a);
    return (a.exp == 0) ? big_t'(0) : big_t'({1'b1, a.frac});
  endfunction

  function automatic int word_expo(fp_t a);
    return int'(a.exp) - FP_BIAS - FP_FRAC_W;
  endfunction

  // sign * n * 2^e to nearest, ties to even, then flushed or saturated
  function automatic fp_t exact_round(bit sign, big_t n, int e, output bit saturated);
    fp_t r;
    big_t keep, rest, half;
    int top, shift, biased;
    saturated = 1'b0;
    if (n == 0) return FP_ZERO;
    top = BIG_W - 1;
    while (!n[top]) top--;

    shift = top - FP_FRAC_W;
    if (shift > 0) begin
      keep = n >> shift;
      rest = n - (keep << shift);
      half = big_t'(1) << (shift - 1);
      if (rest == half) exact_ties++;
      if (rest > half || (rest == half && keep[0])) keep = keep + 1;
    end else begin
      keep = n << -shift;
    end
    e += shift;
    if (keep[FP_MANT_W]) begin
      keep >>= 1;
      e++;
    end

    biased = e + FP_FRAC_W + FP_BIAS;
    if (biased < 1) begin
      exact_flushes++;
      return FP_ZERO;
    end
    if (biased > 255) begin
      exact_sats++;
      saturated = 1'b1;
      r = FP_MAX;
      r.sign = sign;
      return r;
    end
    r.sign = sign;
    r.exp = FP_EXP_W'(biased);
    r.frac = keep[FP_FRAC_W-1:0];
    return r;
  endfunction

  function automatic fp_t exact_add(fp_t a, fp_t b, output bit saturated);
    big_t x, y;
    int e;
    e = (word_expo(a) < word_expo(b)) ? word_expo(a) : word_expo(b);
    x = word_mant(a) << (word_expo(a) - e);
    y = word_mant(b) << (word_expo(b) - e);
    if (a.sign == b.sign) return exact_round(a.sign, x + y, e, saturated);
    if (x >= y) return exact_round(a.sign, x - y, e, saturated);
    return exact_round(b.sign, y - x, e, saturated);
  endfunction

  function automatic fp_t exact_mul(fp_t a, fp_t b, output bit saturated);
    return exact_round(a.sign ^ b.sign, word_mant(a) * word_mant(b), word_expo(a) + word_expo(b), saturated);
  endfunction

  // 2^DIV_BITS / mant by restoring division, one quotient bit a step
  localparam int DIV_BITS = 3 * FP_MANT_W;

  function automatic fp_t exact_recip(fp_t a, output bit saturated);
    big_t m, rem, quo;
    if (a.exp == 0) begin
      saturated = 1'b1;
      return FP_MAX;
    end
    m = word_mant(a);
    rem = 0;
    quo = 0;
    for (int i = DIV_BITS; i >= 0; i--) begin
      rem = (rem << 1) | big_t'(i == DIV_BITS);
      quo <<= 1;
      if (rem >= m) begin
        rem -= m;
        quo |= 1;
      end
    end
    return exact_round(a.sign, (quo << 1) | big_t'(rem != 0), -DIV_BITS - 1 - word_expo(a), saturated);
  endfunction

  // The root is found bit by bit from the top, keeping each bit whose square still fits
  localparam int ROOT_SHIFT = FP_MANT_W + 4;

  function automatic fp_t exact_sqrt(fp_t a, output bit saturated);
    big_t x, root, trial;
    int e;
    saturated = 1'b0;
    if (a.exp == 0 || a.sign) return FP_ZERO;
    x = word_mant(a);
    e = word_expo(a);
    if ((e & 1) != 0) begin
      x <<= 1;
      e--;
    end
    x <<= 2 * ROOT_SHIFT;
    root = 0;
    for (int i = FP_MANT_W + ROOT_SHIFT + 1; i >= 0; i--) begin
      trial = root | (big_t'(1) << i);
      if (trial * trial <= x) root = trial;
    end
    return exact_round(1'b0, (root << 1) | big_t'(root * root != x), (e - 2 * ROOT_SHIFT) / 2 - 1, saturated);
  endfunction

  function automatic fp_t exact_cvt(longint n, output bit saturated);
    big_t magnitude;
    magnitude = (n < 0) ? big_t'(~n) + 1 : big_t'(n);
    return exact_round(n < 0, magnitude, 0, saturated);
  endfunction

  // floor(a * 2^8 + 1/2) taken apart into the whole and the dropped part of the magnitude
  function automatic logic signed [31:0] exact_fixed(fp_t a, output bit clamped);
    big_t m, whole, part, half, top;
    int shift;
    clamped = 1'b0;
    m = word_mant(a);
    shift = word_expo(a) + OUT_FRAC;
    if (shift >= 0) begin
      whole = m << shift;
    end else begin
      whole = m >> -shift;
      part = m - (whole << -shift);
      half = big_t'(1) << (-shift - 1);
      if (a.sign ? part > half : part >= half) whole = whole + 1;
    end

    top = big_t'(1) << (OUT_W - 1);
    if (!a.sign && whole >= top) begin
      clamped = 1'b1;
      return 32'sh7fff_ffff;
    end
    if (a.sign && whole > top) begin
      clamped = 1'b1;
      return 32'sh8000_0000;
    end
    return a.sign ? -32'(whole) : 32'(whole);
  endfunction

  function automatic signed_big_t exact_value(fp_t a, int e);
    signed_big_t v;
    v = signed_big_t'(word_mant(a) << (word_expo(a) - e));
    return a.sign ? -v : v;
  endfunction

  // Operands that reach ties, the sticky bit and both ends of the range
  function automatic logic [FP_FRAC_W-1:0] tail_frac();
    logic [FP_FRAC_W-1:0] f;
    f = {$urandom, $urandom};
    case ($urandom_range(0, 5))
      0: f &= ~((FP_FRAC_W'(1) << $urandom_range(0, FP_FRAC_W)) - 1);
      1: f = '1;
      2: f = '0;
      3: f = FP_FRAC_W'(1) << $urandom_range(0, FP_FRAC_W - 1);
      default: ;
    endcase
    return f;
  endfunction

  function automatic fp_t near_word(fp_t a, int spread);
    fp_t w;
    int e;
    e = int'(a.exp) + int'($urandom_range(0, 2 * spread)) - spread;
    if (a.exp == 0 || e < 1 || e > 255) return any_word();
    w.sign = pick_bit();
    w.exp = FP_EXP_W'(e);
    w.frac = tail_frac();
    return w;
  endfunction

  function automatic fp_t exact_operand();
    fp_t w;
    w = any_word();
    if (w.exp != 0 && pick_bit()) w.frac = tail_frac();
    return w;
  endfunction

  task automatic compare_op(string op, fp_t a, fp_t b, fp_t seen, bit seen_sat, fp_t want, bit want_sat);
    check(seen === want && seen_sat == want_sat,
          $sformatf("%s(%h, %h): exact %s sat %b, model %s sat %b", op, a, b, show(want), want_sat, show(seen),
                    seen_sat));
  endtask

  task automatic exact_ops();
    fp_t a, b, r, want;
    bit s, want_sat, clamped, want_clamped;
    logic signed [31:0] word, want_word;
    longint n;
    int e, bad;
    bad = failed;
    exact_ties = 0;
    exact_flushes = 0;
    exact_sats = 0;
    for (int i = 0; i < EXACT_ROUNDS; i++) begin
      a = exact_operand();
      b = pick_bit() ? near_word(a, FP_MANT_W + 3) : exact_operand();

      void'(apc_fp::take_sat());
      r = apc_fp::add(a, b);
      s = apc_fp::take_sat();
      want = exact_add(a, b, want_sat);
      compare_op("add", a, b, r, s, want, want_sat);

      b = pick_bit() ? near_word(FP_ONE, 2) : exact_operand();
      if (b.exp != 0 && a.exp != 0 && pick_bit()) begin
        // move the product next to 2^-126 or MAX
        e = (pick_bit() ? 1 : 255) + FP_BIAS - int'(a.exp) + int'($urandom_range(0, 2)) - 1;
        if (e >= 1 && e <= 255) b.exp = FP_EXP_W'(e);
      end
      r = apc_fp::mul(a, b);
      s = apc_fp::take_sat();
      want = exact_mul(a, b, want_sat);
      compare_op("mul", a, b, r, s, want, want_sat);

      r = apc_fp::recip(a);
      s = apc_fp::take_sat();
      want = exact_recip(a, want_sat);
      compare_op("recip", a, FP_ZERO, r, s, want, want_sat);

      r = apc_fp::sqrt(a);
      s = apc_fp::take_sat();
      want = exact_sqrt(a, want_sat);
      compare_op("sqrt", a, FP_ZERO, r, s, want, want_sat);

      n = longint'({$urandom, $urandom}) >>> $urandom_range(0, 63);
      r = apc_fp::cvt(n);
      s = apc_fp::take_sat();
      want = exact_cvt(n, want_sat);
      check(r === want && !s && !want_sat, $sformatf("cvt(%0d): exact %s, model %s", n, show(want), show(r)));

      // output words around the last bit and the clamp
      b = a;
      if (b.exp != 0 && pick_bit())
        b.exp = FP_EXP_W'(FP_BIAS - OUT_FRAC - 2 + int'($urandom_range(0, OUT_W + 2)));
      word = apc_fp::to_fixed(b, clamped);
      want_word = exact_fixed(b, want_clamped);
      check(word == want_word && clamped == want_clamped,
            $sformatf("to_fixed(%h): exact %0d clamped %b, model %0d clamped %b", b, want_word, want_clamped, word,
                      clamped));

      e = (word_expo(a) < word_expo(b)) ? word_expo(a) - 1 : word_expo(b) - 1;
      check(apc_fp::less(a, b) == (exact_value(a, e) < exact_value(b, e)), $sformatf("less(%h, %h)", a, b));
      check(apc_fp::less_half(a, b) == (2 * exact_value(a, e) < exact_value(b, e)),
            $sformatf("less_half(%h, %h)", a, b));
    end
    $display("exact references at F = %0d: %0d rounds, %0d failures; ties %0d, flushed %0d, saturated %0d",
             FP_MANT_W, EXACT_ROUNDS, failed - bad, exact_ties, exact_flushes, exact_sats);
  endtask

  // Real-number references, for tolerance checks only

  typedef real rmat_t[N_MAX][N_MAX];
  typedef real rvec_t[N_MAX];

  // x = A^-1 b by elimination with partial pivoting
  function automatic void real_solve(int n, rmat_t are, rmat_t aim, rvec_t bre, rvec_t bim, output rvec_t xre,
                                     output rvec_t xim);
    real fr, fi, d, t;
    int p;
    for (int j = 0; j < n; j++) begin
      p = j;
      for (int i = j + 1; i < n; i++)
        if (are[i][j] ** 2 + aim[i][j] ** 2 > are[p][j] ** 2 + aim[p][j] ** 2) p = i;
      for (int c = 0; c < n; c++) begin
        t = are[j][c];
        are[j][c] = are[p][c];
        are[p][c] = t;
        t = aim[j][c];
        aim[j][c] = aim[p][c];
        aim[p][c] = t;
      end
      t = bre[j];
      bre[j] = bre[p];
      bre[p] = t;
      t = bim[j];
      bim[j] = bim[p];
      bim[p] = t;
      for (int i = j + 1; i < n; i++) begin
        d = are[j][j] ** 2 + aim[j][j] ** 2;
        fr = (are[i][j] * are[j][j] + aim[i][j] * aim[j][j]) / d;
        fi = (aim[i][j] * are[j][j] - are[i][j] * aim[j][j]) / d;
        for (int c = j; c < n; c++) begin
          are[i][c] -= fr * are[j][c] - fi * aim[j][c];
          aim[i][c] -= fr * aim[j][c] + fi * are[j][c];
        end
        bre[i] -= fr * bre[j] - fi * bim[j];
        bim[i] -= fr * bim[j] + fi * bre[j];
      end
    end
    for (int j = n - 1; j >= 0; j--) begin
      fr = bre[j];
      fi = bim[j];
      for (int c = j + 1; c < n; c++) begin
        fr -= are[j][c] * xre[c] - aim[j][c] * xim[c];
        fi -= are[j][c] * xim[c] + aim[j][c] * xre[c];
      end
      d = are[j][j] ** 2 + aim[j][j] ** 2;
      xre[j] = (fr * are[j][j] + fi * aim[j][j]) / d;
      xim[j] = (fi * are[j][j] - fr * aim[j][j]) / d;
    end
  endfunction

  // q = s^H A^-1 s and g = s^H A^-1 y(l) with A from its definition, rho given by position
  function automatic void real_cell(apc_calc c, const ref real rho[], input int index, output real q,
                                    output real g_re, output real g_im);
    rmat_t are, aim;
    rvec_t sre, sim, yre, yim, ure, uim, vre, vim;
    int yr, yi, ext, pos;
    real r;
    ext = c.l + 2 * (c.n - 1);
    for (int i = 0; i < c.n; i++) begin
      sre[i] = c.tap_re[i];
      sim[i] = c.tap_im[i];
      c.sample(c.r0 + index + i, yr, yi);
      yre[i] = yr;
      yim[i] = yi;
      for (int j = 0; j < c.n; j++) begin
        are[i][j] = (i == j) ? apc_fp::to_real(c.sigma2) : 0.0;
        aim[i][j] = 0.0;
      end
    end
    for (int shift = -(c.n - 1); shift <= c.n - 1; shift++) begin
      pos = index + shift + c.n - 1;
      r = (pos < ext) ? rho[pos] : 0.0;
      for (int i = 0; i < c.n; i++) begin
        for (int j = 0; j < c.n; j++) begin
          if (i - shift < 0 || i - shift >= c.n || j - shift < 0 || j - shift >= c.n) continue;
          are[i][j] += r * (sre[i-shift] * sre[j-shift] + sim[i-shift] * sim[j-shift]);
          aim[i][j] += r * (sim[i-shift] * sre[j-shift] - sre[i-shift] * sim[j-shift]);
        end
      end
    end
    real_solve(c.n, are, aim, sre, sim, ure, uim);
    real_solve(c.n, are, aim, yre, yim, vre, vim);
    q = 0.0;
    g_re = 0.0;
    g_im = 0.0;
    for (int i = 0; i < c.n; i++) begin
      q += sre[i] * ure[i] + sim[i] * uim[i];
      g_re += sre[i] * vre[i] + sim[i] * vim[i];
      g_im += sre[i] * vim[i] - sim[i] * vre[i];
    end
  endfunction

  function automatic real distance(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real magnitude(real re, real im);
    return $sqrt(re * re + im * im);
  endfunction

  // The whole record in reals, from the equations of the estimator
  function automatic void real_record(apc_calc c, output real out_re[], output real out_im[]);
    real rho[], rho_next[], x_re, x_im, q, g_re, g_im, e_s, zr, zi;
    int yr, yi, ext, p;
    ext = c.l + 2 * (c.n - 1);
    rho = new[ext];
    out_re = new[c.l];
    out_im = new[c.l];
    e_s = 0.0;
    for (int i = 0; i < c.n; i++) e_s += real'(c.tap_re[i]) ** 2 + real'(c.tap_im[i]) ** 2;

    for (int pos = 0; pos < ext; pos++) begin
      p = c.r0 - (c.n - 1) + pos;
      zr = 0.0;
      zi = 0.0;
      for (int i = 0; i < c.n; i++) begin
        c.sample(p + i, yr, yi);
        zr += real'(c.tap_re[i]) * yr + real'(c.tap_im[i]) * yi;
        zi += real'(c.tap_re[i]) * yi - real'(c.tap_im[i]) * yr;
      end
      x_re = zr / e_s;
      x_im = zi / e_s;
      rho[pos] = c.alpha_half ? magnitude(x_re, x_im) : x_re * x_re + x_im * x_im;
      if (pos >= c.n - 1 && pos < c.n - 1 + c.l) begin
        out_re[pos-c.n+1] = x_re;
        out_im[pos-c.n+1] = x_im;
      end
    end

    for (int stage = 1; stage <= c.k; stage++) begin
      rho_next = rho;
      for (int index = 0; index < c.l; index++) begin
        real_cell(c, rho, index, q, g_re, g_im);
        if (c.gc) begin
          x_re = g_re / q;
          x_im = g_im / q;
        end else begin
          x_re = g_re * rho[index+c.n-1];
          x_im = g_im * rho[index+c.n-1];
        end
        rho_next[index+c.n-1] = c.alpha_half ? magnitude(x_re, x_im) : x_re * x_re + x_im * x_im;
        out_re[index] = x_re;
        out_im[index] = x_im;
      end
      rho = rho_next;
    end
    foreach (out_re[i]) begin
      out_re[i] *= $sqrt(e_s) * 256.0;
      out_im[i] *= $sqrt(e_s) * 256.0;
    end
  endfunction

  // Channel set-ups

  function automatic apc_calc make_calc(int n, int k, int r0, int l, int m, int n_rec, bit alpha_half, bit gc,
                                        real sigma2, int tap_peak, int sample_peak);
    apc_calc c;
    c = new;
    c.n = n;
    c.k = k;
    c.r0 = r0;
    c.l = l;
    c.m = m;
    c.n_rec = n_rec;
    c.alpha_half = alpha_half;
    c.gc = gc;
    c.sigma2 = apc_fp::from_real(sigma2);
    foreach (c.tap_re[i]) begin
      c.tap_re[i] = (i < n) ? int'($urandom_range(0, 2 * tap_peak)) - tap_peak : 0;
      c.tap_im[i] = (i < n) ? int'($urandom_range(0, 2 * tap_peak)) - tap_peak : 0;
    end
    c.tap_re[0] = tap_peak;
    for (int t = 0; t < n_rec; t++) begin
      c.raw_re.push_back(int'($urandom_range(0, 2 * sample_peak)) - sample_peak);
      c.raw_im.push_back(int'($urandom_range(0, 2 * sample_peak)) - sample_peak);
    end
    c.derive();
    return c;
  endfunction

  // D window layout and the cells of one batch against the real solve
  task automatic window_cells(int n, int l, int b, real sigma2, real rho_scale);
    apc_calc c;
    fp_t rho_prev[];
    real rho_real[];
    apc_calc::dwin_t w;
    bit col_sat[DWIN_COLS];
    fp_t q, rho;
    cfp_t g;
    bit clamp, sat, zero;
    real q_ref, g_re, g_im, error;
    int ext, base, index, yr, yi, lanes;
    c = make_calc(n, 1, 7, l, 2, 7 + l + 3 * n, 1'b0, 1'b0, sigma2, 60, 300);
    ext = l + 2 * (n - 1);
    rho_prev = new[ext];
    rho_real = new[ext];
    foreach (rho_prev[i]) begin
      rho_prev[i] = apc_fp::from_real(rho_scale * (0.25 + real'($urandom_range(0, 1000)) / 1000.0));
      rho_real[i] = apc_fp::to_real(rho_prev[i]);
    end
    c.lag_window(rho_prev, b, w, col_sat);

    // layout
    base = c.r0 + LANES * b;
    zero = 1'b1;
    for (int row = 0; row < DWIN_ROWS; row++) begin
      for (int col = 0; col < DWIN_COLS; col++) begin
        if (row < n && col < LANES + n - 1 - row) continue;
        if (row == DWIN_ROW_Y && col < LANES + n - 1) begin
          yr = 0;
          yi = 0;
          if (base + col < c.r0 + l + 2 * (n - 1)) c.sample(base + col, yr, yi);
          check(w[row][col] === apc_fp::cvtc(yr, yi), $sformatf("y row at column %0d", col));
          continue;
        end
        if (row == DWIN_ROW_RHO && col < LANES) begin
          index = LANES * b + col + n - 1;
          check(w[row][col] === {(index < ext) ? rho_prev[index] : FP_ZERO, FP_ZERO},
                $sformatf("rho row at column %0d", col));
          continue;
        end
        if (w[row][col] !== '0) zero = 1'b0;
      end
    end
    check(zero, $sformatf("N %0d batch %0d: an unused entry of the window is not zero", n, b));
    foreach (col_sat[i]) check(!col_sat[i], $sformatf("column %0d of a plain window saturated", i));
    for (int col = 0; col < LANES + n - 1; col++) check(w[0][col].im === FP_ZERO, "D'_0 has an imaginary part");

    // cells
    lanes = 0;
    for (int lane = 0; lane < LANES && LANES * b + lane < l; lane++) begin
      c.solve_cell(w, lane, q, g, rho, clamp, sat);
      real_cell(c, rho_real, LANES * b + lane, q_ref, g_re, g_im);
      error = magnitude(apc_fp::to_real(g.re) - g_re, apc_fp::to_real(g.im) - g_im) / magnitude(g_re, g_im);
      check(!clamp && !sat, $sformatf("N %0d cell %0d: clamp %b sat %b", n, LANES * b + lane, clamp, sat));
      check(distance(apc_fp::to_real(q) - q_ref) <= 1e-4 * q_ref,
            $sformatf("N %0d cell %0d: q %g, real solve %g", n, LANES * b + lane, apc_fp::to_real(q), q_ref));
      check(error <= 1e-4, $sformatf("N %0d cell %0d: g (%g, %g), real solve (%g, %g)", n, LANES * b + lane,
                                     apc_fp::to_real(g.re), apc_fp::to_real(g.im), g_re, g_im));
      check(rho === w[DWIN_ROW_RHO][lane].re, "rho of the cell");
      lanes++;
    end
    $display("window N %0d batch %0d: %0d cells against the real solve", n, b, lanes);
  endtask

  // A window with only a diagonal: pivots replaced by sigma^2 and the clamp mark
  task automatic clamp_rule();
    apc_calc c;
    apc_calc::dwin_t w;
    fp_t q, rho, want;
    cfp_t g;
    bit clamp, sat;
    real factor[4];
    c = make_calc(4, 1, 0, 4, 0, 8, 1'b0, 1'b0, 8.0, 5, 5);
    for (int t = 0; t < 4; t++) begin
      c.tap_re[t] = 1 << t;
      c.tap_im[t] = 0;
    end
    factor = '{4.0, 0.75, 0.5, 0.25};
    foreach (w[i, j]) w[i][j] = '0;
    for (int col = 0; col < 4; col++) w[0][col].re = apc_fp::from_real(8.0 * factor[col]);

    // pivot 32, then 6 and 4 (raised to 8, not clamped) and 2 (raised and clamped)
    c.solve_cell(w, 0, q, g, rho, clamp, sat);
    want = apc_fp::from_real(1.0 / 32.0 + 4.0 / 8.0 + 16.0 / 8.0 + 64.0 / 8.0);
    check(q === want && clamp && !sat, $sformatf("clamp rule: q %s clamp %b, expected %s clamp 1", show(q), clamp,
                                                 show(want)));
    w[0][3].re = apc_fp::from_real(4.0);
    c.solve_cell(w, 0, q, g, rho, clamp, sat);
    check(q === want && !clamp, $sformatf("pivot sigma^2 / 2: q %s clamp %b", show(q), clamp));
    w[0][3].re = apc_fp::from_real(4.0 - 1.0 / 1024.0);
    c.solve_cell(w, 0, q, g, rho, clamp, sat);
    check(q === want && clamp, $sformatf("pivot just under sigma^2 / 2: clamp %b", clamp));
    w[0][3].re = apc_fp::from_real(-1.0);
    c.solve_cell(w, 0, q, g, rho, clamp, sat);
    check(q === want && clamp, $sformatf("negative pivot: clamp %b", clamp));
  endtask

  // Lag sums that only masked lanes use saturate but are not counted. Only tap 3 is large, and the
  // one large rho sits just past the last cell's reach of it.
  task automatic masked_lag_sums();
    apc_calc c;
    fp_t rho_prev[];
    apc_calc::dwin_t w;
    bit col_sat[DWIN_COLS];
    int marked;
    c = make_calc(4, 1, 5, 40, 0, 60, 1'b0, 1'b0, 1.0, 1, 10);
    for (int t = 0; t < 4; t++) begin
      c.tap_re[t] = (t == 3) ? 30000 : 1;
      c.tap_im[t] = 0;
    end
    c.derive();
    rho_prev = new[c.l + 2 * (c.n - 1)];
    foreach (rho_prev[i]) rho_prev[i] = FP_ZERO;

    rho_prev[c.l + c.n - 1] = apc_fp::from_real(2.0 ** 120);
    void'(apc_fp::take_sat());
    c.lag_window(rho_prev, 1, w, col_sat);
    check(apc_fp::take_sat() && w[3][8].re === FP_MAX, "the unused lag sum D_3 at column 8 did not saturate");
    marked = 0;
    foreach (col_sat[i]) marked += col_sat[i];
    check(marked == 0, $sformatf("%0d columns counted for lag sums of masked lanes only", marked));

    // the large rho at the last cell reaches D_3 .. D_0 at columns 7 .. 10, all used
    rho_prev[c.l + c.n - 2] = apc_fp::from_real(2.0 ** 120);
    c.lag_window(rho_prev, 1, w, col_sat);
    check(col_sat[7] && col_sat[8] && col_sat[9] && col_sat[10] && !col_sat[6] && !col_sat[11],
          $sformatf("columns 6 .. 11 counted %b %b %b %b %b %b, expected 0 1 1 1 1 0", col_sat[6], col_sat[7],
                    col_sat[8], col_sat[9], col_sat[10], col_sat[11]));
  endtask

  // With rho zero, A = sigma^2 I, so q = E_s / sigma^2 and g = s^H y / sigma^2, exact for small values
  task automatic diagonal_solve();
    apc_calc c;
    fp_t rho_prev[];
    apc_calc::dwin_t w;
    bit col_sat[DWIN_COLS];
    fp_t q, rho, quarter;
    cfp_t g, want;
    bit clamp, sat;
    int yr, yi;
    longint zr, zi;
    c = make_calc(6, 1, 3, 40, 0, 60, 1'b0, 1'b0, 4.0, 20, 30);
    rho_prev = new[c.l + 2 * (c.n - 1)];
    foreach (rho_prev[i]) rho_prev[i] = FP_ZERO;
    quarter = apc_fp::from_real(0.25);
    for (int b = 0; b < 2; b++) begin
      c.lag_window(rho_prev, b, w, col_sat);
      for (int lane = 0; lane < LANES && LANES * b + lane < c.l; lane++) begin
        c.solve_cell(w, lane, q, g, rho, clamp, sat);
        zr = 0;
        zi = 0;
        for (int i = 0; i < c.n; i++) begin
          c.sample(c.r0 + LANES * b + lane + i, yr, yi);
          zr += longint'(c.tap_re[i]) * yr + longint'(c.tap_im[i]) * yi;
          zi += longint'(c.tap_re[i]) * yi - longint'(c.tap_im[i]) * yr;
        end
        want = apc_fp::scale(apc_fp::cvtc(zr, zi), quarter);
        check(q === apc_fp::mul(apc_fp::cvt(c.e_s), quarter) && g === want && !clamp && !sat,
              $sformatf("rho 0, cell %0d: q %s g %h, expected %s %h", LANES * b + lane, show(q), g,
                        show(apc_fp::mul(apc_fp::cvt(c.e_s), quarter)), want));
      end
    end
  endtask

  // Records against the real-number estimator, and the counts of a record that saturates
  task automatic records();
    apc_calc c;
    int out_re[], out_im[], clamps, sats;
    bit out_sat[];
    real ref_re[], ref_im[], peak, worst;
    int settings[6][5];
    // n, k, alpha_half, gc, l
    settings = '{'{4, 0, 0, 0, 40}, '{4, 1, 0, 0, 40}, '{4, 2, 1, 0, 37}, '{5, 2, 0, 1, 33},
                 '{8, 3, 1, 1, 70}, '{4, 1, 0, 1, 1}};
    foreach (settings[i]) begin
      c = make_calc(settings[i][0], settings[i][1], 9, settings[i][4], 4, 9 + settings[i][4] + settings[i][0],
                    settings[i][2], settings[i][3], 2000.0, 8, 60);
      c.record(out_re, out_im, out_sat, clamps, sats);
      real_record(c, ref_re, ref_im);
      peak = 0.0;
      foreach (ref_re[j]) if (magnitude(ref_re[j], ref_im[j]) > peak) peak = magnitude(ref_re[j], ref_im[j]);
      worst = 0.0;
      foreach (ref_re[j]) begin
        if (distance(out_re[j] - ref_re[j]) > worst) worst = distance(out_re[j] - ref_re[j]);
        if (distance(out_im[j] - ref_im[j]) > worst) worst = distance(out_im[j] - ref_im[j]);
        check(!out_sat[j], "output clamped");
      end
      check(clamps == 0 && sats == 0, $sformatf("record %0d: %0d clamps, %0d sats", i, clamps, sats));
      check(out_re.size() == settings[i][4] && worst <= 2.0 + 1e-5 * peak,
            $sformatf("record N %0d K %0d: largest difference from reals %g LSB at peak %g", settings[i][0],
                      settings[i][1], worst, peak));
      $display("record N %0d K %0d alpha_half %0d GC %0d L %0d: largest difference from reals %.3f LSB, peak %.0f",
               settings[i][0], settings[i][1], settings[i][2], settings[i][3], settings[i][4], worst, peak);
    end

    // sigma^2 = 0 and a silent record: every pivot is 0, every cell's recip saturates once
    for (int k = 1; k <= 2; k++) begin
      c = make_calc(4, k, 3, 35, 0, 60, 1'b0, 1'b0, 0.0, 100, 0);
      c.record(out_re, out_im, out_sat, clamps, sats);
      check(clamps == 0 && sats == k * 35, $sformatf("silent record, K %0d: %0d clamps, %0d sats", k, clamps, sats));
      foreach (out_re[j]) check(out_re[j] == 0 && out_im[j] == 0 && !out_sat[j], "silent record output");
    end
  endtask

  // Cases written by the independent rendering of the arithmetic

  function automatic bit read_case(string folder, apc_calc c, output int want_re[$], output int want_im[$],
                                   output bit want_sat[$], output int want_clamps, output int want_sats);
    int fd, re, im, flag, count;
    string key, value;
    c.raw_re = {};
    c.raw_im = {};
    want_re = {};
    want_im = {};
    want_sat = {};
    want_clamps = -1;
    want_sats = -1;
    foreach (c.tap_re[i]) begin
      c.tap_re[i] = 0;
      c.tap_im[i] = 0;
    end

    fd = $fopen({folder, "/config.txt"}, "r");
    if (fd == 0) return 0;
    count = 0;
    while ($fscanf(fd, "%s %s", key, value) == 2) begin
      count++;
      case (key)
        "n": c.n = value.atoi();
        "k": c.k = value.atoi();
        "alpha_half": c.alpha_half = value.atoi() != 0;
        "gc": c.gc = value.atoi() != 0;
        "sigma2": begin
          // a case written at another F has a word of another length
          if (value.len() != (FP_W + 3) / 4 || $sscanf(value, "%h", c.sigma2) != 1) return 0;
        end
        "r0": c.r0 = value.atoi();
        "l": c.l = value.atoi();
        "m": c.m = value.atoi();
        "n_rec": c.n_rec = value.atoi();
        default: count = -100;
      endcase
    end
    $fclose(fd);
    if (count != 9) return 0;

    fd = $fopen({folder, "/taps.txt"}, "r");
    if (fd == 0) return 0;
    count = 0;
    while ($fscanf(fd, "%d %d", re, im) == 2) begin
      if (count < N_MAX) begin
        c.tap_re[count] = re;
        c.tap_im[count] = im;
      end
      count++;
    end
    $fclose(fd);
    if (count != c.n) return 0;

    fd = $fopen({folder, "/input.txt"}, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%d %d", re, im) == 2) begin
      c.raw_re.push_back(re);
      c.raw_im.push_back(im);
    end
    $fclose(fd);
    if (c.raw_re.size() != c.n_rec) return 0;

    fd = $fopen({folder, "/expect.txt"}, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%d %d %d", re, im, flag) == 3) begin
      want_re.push_back(re);
      want_im.push_back(im);
      want_sat.push_back(flag != 0);
    end
    $fclose(fd);
    if (want_re.size() != c.l) return 0;

    fd = $fopen({folder, "/counts.txt"}, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%s %d", key, re) == 2) begin
      if (key == "clamps") want_clamps = re;
      else if (key == "sats") want_sats = re;
      else return 0;
    end
    $fclose(fd);
    return want_clamps >= 0 && want_sats >= 0;
  endfunction

  task automatic cross_check(string folder);
    apc_calc c;
    int want_re[$], want_im[$], want_clamps, want_sats;
    bit want_sat[$];
    int out_re[], out_im[], clamps, sats, wrong;
    bit out_sat[];
    c = new;
    if (!read_case(folder, c, want_re, want_im, want_sat, want_clamps, want_sats)) begin
      check(0, $sformatf("%s: a file is missing, does not parse or is of another F", folder));
      return;
    end
    c.record(out_re, out_im, out_sat, clamps, sats);
    wrong = 0;
    foreach (want_re[i]) begin
      if (out_re[i] == want_re[i] && out_im[i] == want_im[i] && out_sat[i] == want_sat[i]) continue;
      wrong++;
      if (wrong <= XCHECK_PRINT)
        $display("%s cell %0d: expected %0d %0d sat %0d, model %0d %0d sat %0d", folder, i, want_re[i], want_im[i],
                 want_sat[i], out_re[i], out_im[i], out_sat[i]);
    end
    check(wrong == 0, $sformatf("%s: %0d of %0d words differ", folder, wrong, want_re.size()));
    check(clamps == want_clamps && sats == want_sats,
          $sformatf("%s: clamps %0d sats %0d expected, model %0d %0d", folder, want_clamps, want_sats, clamps, sats));
    $display("cross-check %s: N %0d K %0d L %0d, %0d words differ, clamps %0d/%0d, sats %0d/%0d", folder, c.n, c.k,
             c.l, wrong, clamps, want_clamps, sats, want_sats);
  endtask

  // The folders are listed by the shell, because the language cannot read a directory
  task automatic cross_checks();
    string dir, list, folder;
    int fd, found;
    if (!$value$plusargs("CASES=%s", dir)) dir = "dv/apc/tests/cases";
    if ($value$plusargs("DUMP=%s", list)) list = {list, ".cases"};
    else list = "tb_model.cases";
    void'($system($sformatf("ls -d %s/xcheck_* > %s 2> /dev/null", dir, list)));
    fd = $fopen(list, "r");
    check(fd != 0, $sformatf("cannot read the case list %s", list));
    if (fd == 0) return;
    found = 0;
    while ($fscanf(fd, "%s", folder) == 1) begin
      cross_check(folder);
      found++;
    end
    $fclose(fd);
    void'($system($sformatf("rm -f %s", list)));
    check(found > 0, $sformatf("cross-check: no case folder %s/xcheck_*", dir));
  endtask

  initial begin
    string test;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "model";
    case (test)
      "model": begin
        if (FP_MANT_W == 24) hand_cases();
        else if (FP_MANT_W == 32) hand_cases_32();
        else $display("hand cases: none at F = %0d", FP_MANT_W);
        identities();
        exact_ops();
        clamp_rule();
        masked_lag_sums();
        diagonal_solve();
        window_cells(4, 45, 0, 1000.0, 30.0);
        window_cells(4, 45, 1, 1000.0, 30.0);
        window_cells(8, 64, 1, 4000.0, 10.0);
        records();
        cross_checks();
      end
      "xcheck": cross_checks();
      default: check(0, $sformatf("unknown test %s", test));
    endcase
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #1000000;
    $error("watchdog: the self-test did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end
endmodule
