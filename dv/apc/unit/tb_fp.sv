// Unit testbench of the floating-point library against the class model
package tb_fp_pkg;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;

  localparam longint PRINT_LIMIT = 12;

  // Holds a complex word at F = 32
  typedef logic [127:0] data_t;

  bit driving = 1'b0;
  int duty = 100;

  // Expected results of one pipeline, one entry per cycle, compared LAT cycles later
  class pipe_check;
    typedef struct {
      bit          valid;
      data_t data;
      bit    flag;
      data_t a, b, c;
      int    mode;
    } entry_t;

    static pipe_check all[$];

    string name;
    int lat;
    entry_t line[$];
    longint passed, failed;
    longint ties, flushes, saturations, zeros;
    int mode_count[int];

    function new(string name, int lat);
      this.name = name;
      this.lat = lat;
      passed = 0;
      failed = 0;
      ties = 0;
      flushes = 0;
      saturations = 0;
      zeros = 0;
      flush();
      all.push_back(this);
    endfunction

    // Operations in flight are lost in a reset
    function void flush();
      entry_t idle;
      idle.valid = 1'b0;
      line = {};
      repeat (lat) line.push_back(idle);
    endfunction

    // Events in the operations issued, for the report
    function void note(longint tie_delta, longint flush_delta, bit flag, bit zero);
      ties += tie_delta;
      flushes += flush_delta;
      saturations += flag;
      zeros += zero;
    endfunction

    function void step(bit valid, data_t data, bit flag, data_t a, data_t b, data_t c, int mode,
                       logic out_valid, data_t out_data, logic out_flag, longint cycle);
      entry_t e, due;
      e.valid = valid;
      e.data = data;
      e.flag = flag;
      e.a = a;
      e.b = b;
      e.c = c;
      e.mode = mode;
      line.push_back(e);
      due = line.pop_front();

      if (out_valid !== due.valid) begin
        failed++;
        if (failed <= PRINT_LIMIT)
          $error("%s cycle %0d: valid_o %b, expected %b (latency %0d)", name, cycle, out_valid, due.valid, lat);
        return;
      end
      if (!due.valid) return;

      if (mode_count.exists(due.mode)) mode_count[due.mode]++;
      else mode_count[due.mode] = 1;
      if (out_data !== due.data || out_flag !== due.flag) begin
        failed++;
        if (failed <= PRINT_LIMIT)
          $error("%s cycle %0d class %0d: a=%0h b=%0h c=%0h expected %0h flag %b, seen %0h flag %b", name, cycle,
                 due.mode, due.a, due.b, due.c, due.data, due.flag, out_data, out_flag);
        return;
      end
      passed++;
    endfunction
  endclass

  function automatic bit fire();
    return driving && ($urandom_range(0, 99) < duty);
  endfunction

  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  function automatic fp_t word(bit sign, int e, logic [FP_FRAC_W-1:0] frac);
    fp_t w;
    if (e < 1 || e > 255) return FP_ZERO;
    w.sign = sign;
    w.exp = FP_EXP_W'(e);
    w.frac = frac;
    return w;
  endfunction

  function automatic logic [FP_FRAC_W-1:0] rand_frac();
    return FP_FRAC_W'($urandom);
  endfunction

  // Fraction with only its top bits random, so that sums and products of it have short tails
  function automatic logic [FP_FRAC_W-1:0] short_frac();
    logic [FP_FRAC_W-1:0] f;
    f = rand_frac();
    return f & ~((FP_FRAC_W'(1) << pick(0, FP_FRAC_W)) - 1);
  endfunction

  function automatic logic [FP_FRAC_W-1:0] special_frac();
    case ($urandom_range(0, 5))
      0: return '0;
      1: return '1;
      2: return FP_FRAC_W'(1);
      3: return FP_FRAC_W'(1) << pick(0, FP_FRAC_W - 1);
      4: return ~(FP_FRAC_W'(1) << pick(0, FP_FRAC_W - 1));
      default: return short_frac();
    endcase
  endfunction

  function automatic int extreme_exp();
    return (coin()) ? pick(1, 4) : pick(251, 255);
  endfunction

  // One operand of any class
  function automatic fp_t any_word();
    bit sign;
    sign = coin();
    case ($urandom_range(0, 9))
      0: return FP_ZERO;
      1: return word(sign, pick(1, 255), '0);
      2: return word(sign, extreme_exp(), rand_frac());
      3: return word(sign, pick(1, 255), special_frac());
      4: return word(sign, pick(100, 154), rand_frac());
      default: return word(sign, pick(1, 255), rand_frac());
    endcase
  endfunction

  function automatic int clip_exp(int e);
    if (e < 1) return 1;
    if (e > 255) return 255;
    return e;
  endfunction

  // Operands of fadd; mode says which class they come from
  function automatic void add_operands(output fp_t a, output fp_t b, output int mode);
    int d;
    mode = $urandom_range(0, 6);
    a = any_word();
    case (mode)
      0: b = any_word();
      1: begin
        // near-equal magnitudes of opposite sign
        if (a.exp == 0) a = word(a.sign, pick(1, 255), rand_frac());
        b = a;
        b.sign = ~a.sign;
        case ($urandom_range(0, 3))
          0: b.frac = a.frac ^ FP_FRAC_W'($urandom_range(0, 7));
          1: b.frac = a.frac + (FP_FRAC_W'($urandom) >> pick(0, FP_FRAC_W - 1));
          2: begin
            b.exp = FP_EXP_W'(clip_exp(int'(a.exp) + ((coin()) ? -1 : 1)));
            b.frac = (coin()) ? '1 : '0;
            b.frac ^= FP_FRAC_W'($urandom_range(0, 3));
          end
          default: ;
        endcase
      end
      2: begin
        // ties and near-ties: b a few bits or just one word below a
        if (a.exp == 0) a = word(a.sign, pick(1, 255), rand_frac());
        d = (coin()) ? pick(1, 3) : pick(FP_MANT_W - 2, FP_MANT_W + 3);
        b = word(coin(), int'(a.exp) - d, (coin()) ? '0 : short_frac());
      end
      3: begin
        // b only sticky
        if (a.exp == 0) a = word(a.sign, pick(30, 255), rand_frac());
        b = word(coin(), int'(a.exp) - pick(FP_MANT_W + 2, 70), rand_frac());
      end
      4: begin
        // near the flush and the saturation bounds
        a = word(coin(), extreme_exp(), special_frac());
        b = word(coin(), clip_exp(int'(a.exp) + pick(-2, 2)), special_frac());
        if ($urandom_range(0, 3) == 0) b.frac = a.frac;
      end
      5: begin
        // zeros, a + a and a - a
        case ($urandom_range(0, 3))
          0: b = FP_ZERO;
          1: begin
            b = a;
            a = FP_ZERO;
          end
          2: b = a;
          default: b = apc_fp::neg(a);
        endcase
      end
      default: begin
        a = word(coin(), pick(1, 255), rand_frac());
        b = word(coin(), clip_exp(int'(a.exp) + pick(-30, 30)), rand_frac());
      end
    endcase
  endfunction

  // Word near 2^t / a, or a random word when that is out of range
  function automatic fp_t partner(fp_t a, int t);
    fp_t r;
    int e;
    r = apc_fp::recip(a);
    if (r.exp == 0) return any_word();
    e = int'(r.exp) + t;
    if (e < 1 || e > 255) return any_word();
    r.exp = FP_EXP_W'(e);
    r.frac = r.frac + FP_FRAC_W'(pick(-3, 3));
    if (coin()) r.sign = ~r.sign;
    return r;
  endfunction

  function automatic void mul_operands(output fp_t a, output fp_t b, output int mode);
    int t;
    mode = $urandom_range(0, 5);
    a = any_word();
    case (mode)
      0: b = any_word();
      1: begin
        // short tails give ties
        a = word(coin(), pick(1, 255), short_frac());
        b = word(coin(), clip_exp(int'(a.exp) + pick(-127, 127)), short_frac());
      end
      2: begin
        // products next to 2^-126, 2^129 and 1
        if (a.exp == 0) a = word(a.sign, pick(1, 255), rand_frac());
        case ($urandom_range(0, 3))
          0: t = -127;
          1: t = -126;
          2: t = 128;
          default: t = pick(128, 129);
        endcase
        if ($urandom_range(0, 4) == 0) t = 0;
        // a * recip(a) is close to 1, so shift the pair's exponents by t
        b = partner(a, t);
      end
      3: begin
        a = word(coin(), extreme_exp(), rand_frac());
        b = word(coin(), extreme_exp(), special_frac());
      end
      4: begin
        a = word(coin(), pick(1, 255), special_frac());
        b = ($urandom_range(0, 2) == 0) ? FP_ZERO : word(coin(), pick(1, 255), special_frac());
        if (coin()) begin
          fp_t t2;
          t2 = a;
          a = b;
          b = t2;
        end
      end
      default: b = word(coin(), clip_exp(int'(a.exp) + pick(-140, 140) + 127 - int'(a.exp)),
                        rand_frac());
    endcase
  endfunction

  function automatic void recip_operand(output fp_t a, output int mode);
    mode = $urandom_range(0, 4);
    case (mode)
      0: a = word(coin(), pick(1, 255), rand_frac());
      1: a = word(coin(), pick(1, 255), special_frac());
      2: a = word(coin(), extreme_exp(), special_frac());
      3: a = ($urandom_range(0, 3) == 0) ? FP_ZERO : word(coin(), pick(1, 255), '0);
      default: a = word(coin(), pick(120, 134), rand_frac());
    endcase
  endfunction

  function automatic void sqrt_operand(output fp_t a, output int mode);
    longint k;
    logic [127:0] square;
    int shift, top;
    mode = $urandom_range(0, 5);
    case (mode)
      0: a = word($urandom_range(0, 4) == 0, pick(1, 255), rand_frac());
      1: a = word(1'b0, pick(1, 255), special_frac());
      2: a = word(1'b0, extreme_exp(), special_frac());
      3: begin
        // exact squares
        k = longint'(pick(1, 4095));
        a = apc_fp::cvt(k * k);
        shift = 2 * pick(-60, 60);
        a = word(1'b0, clip_exp(int'(a.exp) + shift), a.frac);
      end
      4: begin
        // roots next to a midpoint of two words, from a square of up to 2F + 2 bits
        k = longint'({1'b1, FP_FRAC_W'($urandom)});
        square = 128'(2 * k + 1) * 128'(2 * k + 1);
        top = square[2*FP_MANT_W+1] ? 2 * FP_MANT_W + 1 : 2 * FP_MANT_W;
        a = word(1'b0, FP_BIAS + top, FP_FRAC_W'(square >> (top - FP_FRAC_W)));
        shift = 2 * pick(-80, 40);
        a = word(1'b0, clip_exp(int'(a.exp) + shift), a.frac + FP_FRAC_W'(pick(-1, 1)));
      end
      default: a = (coin()) ? FP_ZERO : apc_fp::neg(word(1'b0, pick(1, 255), rand_frac()));
    endcase
  endfunction

  function automatic void fixed_operand(output fp_t a, output int mode);
    mode = $urandom_range(0, 4);
    case (mode)
      0: a = word(coin(), pick(FP_BIAS - 12, FP_BIAS + 33), rand_frac());
      1: begin
        // halves of the last output bit
        a = word(coin(), pick(FP_BIAS - 9, FP_BIAS + 14), '0);
        a.frac = rand_frac() & ~((FP_FRAC_W'(1) << pick(0, FP_FRAC_W)) - 1);
      end
      2: a = word(coin(), pick(FP_BIAS + 21, FP_BIAS + 24), special_frac());
      3: a = any_word();
      default: a = word(coin(), pick(FP_BIAS - 10, FP_BIAS - 7), special_frac());
    endcase
  endfunction

  function automatic longint rand_long();
    return {$urandom, $urandom};
  endfunction

  // Signed integer of at most width bits
  function automatic longint cvt_operand(int width, output int mode);
    longint v, top;
    int bits;
    mode = $urandom_range(0, 4);
    top = (width >= 64) ? 64'h7fff_ffff_ffff_ffff : (longint'(1) <<< (width - 1)) - 1;
    case (mode)
      0: begin
        bits = pick(1, width);
        v = rand_long();
        if (bits < 64) v = v >>> (64 - bits);
      end
      1: begin
        case ($urandom_range(0, 3))
          0: v = top;
          1: v = -top - 1;
          2: v = 0;
          default: v = (coin()) ? 1 : -1;
        endcase
      end
      2: begin
        bits = pick(0, width - 2);
        v = (longint'(1) <<< bits) + pick(-1, 1);
        if (coin()) v = -v;
      end
      3: begin
        // F + 1 to F + 3 significant bits: ties and near-ties
        v = rand_long() >>> (61 - FP_MANT_W) | (longint'(1) <<< (FP_MANT_W + 2));
        v |= 1;
        bits = pick(0, (width > FP_MANT_W + 4) ? width - FP_MANT_W - 4 : 0);
        v = v <<< bits;
        if (coin()) v = -v;
      end
      default: begin
        v = rand_long();
        bits = pick(1, width);
        if (bits < 64) v = v >>> (64 - bits);
      end
    endcase
    if (v > top) v = top;
    if (v < -top - 1) v = -top - 1;
    return v;
  endfunction
endpackage

// Converter bench for one input width
module cvt_bench #(
    parameter int IN_W = 16
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle
);
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import tb_fp_pkg::*;

  logic                   valid;
  logic signed [IN_W-1:0] value;
  logic                   valid_o;
  fp_t                    r;

  fbk_fp_cvt #(
      .IN_W(IN_W)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .int_i  (value),
      .valid_o(valid_o),
      .r_o    (r)
  );

  pipe_check check;
  int value_mode;
  bit started = 1'b0;

  initial check = new($sformatf("cvt #(%0d)", IN_W), FP_CVT_LAT);

  initial begin
    valid = 1'b0;
    value = '0;
    value_mode = 0;
  end

  // Every instance starts from the same seed, so each one skips ahead by its own width
  always @(posedge clk) begin
    int mode;
    longint v, ties;
    fp_t expected;
    bit go;
    if (!started) begin
      repeat (IN_W) void'($urandom);
      started = 1'b1;
    end
    if (!rst_n) check.flush();
    v = longint'(value);
    expected = FP_ZERO;
    if (valid && rst_n) begin
      ties = apc_fp::tie_count();
      expected = apc_fp::cvt(v);
      check.note(apc_fp::tie_count() - ties, 0, 1'b0, expected == 0);
    end
    check.step(valid && rst_n, expected, 1'b0, v, 0, 0, value_mode, valid_o, r, 1'b0, cycle);

    go = rst_n && fire();
    valid <= go;
    if (go) begin
      v = cvt_operand(IN_W, mode);
      value_mode <= mode;
    end else begin
      v = rand_long();
    end
    value <= IN_W'(v);
  end
endmodule

module tb;
  import fbk_apc_pkg::*;
  import fbk_apc_model_pkg::*;
  import tb_fp_pkg::*;

  localparam int DRAIN = 32;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;

  // adder
  logic add_valid, add_sub, add_valid_o, add_ovf;
  fp_t  add_a, add_b, add_sum;
  int   add_mode;

  fbk_fp_add u_add (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(add_valid),
      .sub_i  (add_sub),
      .a_i    (add_a),
      .b_i    (add_b),
      .valid_o(add_valid_o),
      .sum_o  (add_sum),
      .ovf_o  (add_ovf)
  );

  // multiplier
  logic mul_valid, mul_valid_o, mul_ovf;
  fp_t  mul_a, mul_b, mul_prod;
  int   mul_mode;

  fbk_fp_mul u_mul (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(mul_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_valid_o),
      .prod_o (mul_prod),
      .ovf_o  (mul_ovf)
  );

  // complex multiply-accumulate
  localparam int CMAC_C_DELAY = FP_MUL_LAT + FP_ADD_LAT;
  localparam int PLAN_DEPTH = 32;

  logic cmac_valid, cmac_sub, cmac_real, cmac_valid_o, cmac_ovf;
  cfp_t cmac_a, cmac_b, cmac_c, cmac_r;
  int   cmac_mode;
  cfp_t c_plan[PLAN_DEPTH];

  fbk_fp_cmac u_cmac (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cmac_valid),
      .sub_i  (cmac_sub),
      .real_i (cmac_real),
      .a_i    (cmac_a),
      .b_i    (cmac_b),
      .c_i    (cmac_c),
      .valid_o(cmac_valid_o),
      .r_o    (cmac_r),
      .ovf_o  (cmac_ovf)
  );

  // reciprocal
  logic recip_valid, recip_valid_o, recip_ovf;
  fp_t  recip_a, recip_r;
  int   recip_mode;

  fbk_fp_recip u_recip (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(recip_valid),
      .a_i    (recip_a),
      .valid_o(recip_valid_o),
      .r_o    (recip_r),
      .ovf_o  (recip_ovf)
  );

  // square root
  logic sqrt_valid, sqrt_valid_o;
  fp_t  sqrt_a, sqrt_r;
  int   sqrt_mode;

  fbk_fp_sqrt u_sqrt (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(sqrt_valid),
      .a_i    (sqrt_a),
      .valid_o(sqrt_valid_o),
      .r_o    (sqrt_r)
  );

  // output word
  logic               fix_valid, fix_valid_o, fix_sat;
  fp_t                fix_a;
  logic signed [31:0] fix_word;
  int                 fix_mode;

  fbk_fp_to_fixed u_to_fixed (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(fix_valid),
      .a_i    (fix_a),
      .valid_o(fix_valid_o),
      .fixed_o(fix_word),
      .sat_o  (fix_sat)
  );

  // converters at the input widths of the engine, the default width and the full 64 bits
  cvt_bench #(.IN_W(16)) u_cvt16 (.clk, .rst_n, .cycle);
  cvt_bench #(.IN_W(33)) u_cvt33 (.clk, .rst_n, .cycle);
  cvt_bench #(.IN_W(38)) u_cvt38 (.clk, .rst_n, .cycle);
  cvt_bench #(.IN_W(48)) u_cvt48 (.clk, .rst_n, .cycle);
  cvt_bench #(.IN_W(64)) u_cvt64 (.clk, .rst_n, .cycle);

  pipe_check add_check, mul_check, cmac_check, recip_check, sqrt_check, fix_check;
  longint imag_only_ovf = 0;

  // The sweep takes the top 23 fraction bits through every value, and any bits below them are random
  localparam int SWEEP_BITS = (FP_FRAC_W < 23) ? FP_FRAC_W : 23;
  localparam int SWEEP_CYCLES = 1 << (SWEEP_BITS + 1);
  logic                sweeping = 1'b0;
  logic [SWEEP_BITS:0] sweep_index = '0;

  function automatic logic [FP_FRAC_W-1:0] sweep_frac(logic [SWEEP_BITS-1:0] top);
    logic [FP_FRAC_W-1:0] f;
    f = FP_FRAC_W'(top) << (FP_FRAC_W - SWEEP_BITS);
    if (FP_FRAC_W > SWEEP_BITS)
      f |= FP_FRAC_W'($urandom) & ((FP_FRAC_W'(1) << (FP_FRAC_W - SWEEP_BITS)) - 1);
    return f;
  endfunction

  // The output word is exactly halfway between two integers of its last bit
  function automatic int fixed_tie(fp_t a);
    int shift;
    logic [FP_MANT_W-1:0] m;
    if (a.exp == 0) return 0;
    shift = int'(a.exp) - FP_BIAS - FP_FRAC_W + OUT_FRAC;
    if (shift >= 0 || -shift > FP_MANT_W) return 0;
    m = {1'b1, a.frac};
    return ((m & ((FP_MANT_W'(1) << -shift) - 1)) == (FP_MANT_W'(1) << (-shift - 1))) ? 1 : 0;
  endfunction

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic cfp_t any_complex();
    cfp_t z;
    z.re = any_word();
    z.im = any_word();
    return z;
  endfunction

  // Operands of the multiply-accumulate, with the accumulator it will get
  function automatic void cmac_operands(output cfp_t a, output cfp_t b, output cfp_t c, output int mode);
    int m;
    mode = $urandom_range(0, 4);
    case (mode)
      0: begin
        a = any_complex();
        b = any_complex();
        c = any_complex();
      end
      1: begin
        // scale: b = (r, 0) and c = 0
        a = any_complex();
        b.re = any_word();
        b.im = FP_ZERO;
        c = '0;
      end
      2: begin
        // an accumulator that cancels the real part of the product, or doubles it with sub_i
        mul_operands(a.re, b.re, m);
        mul_operands(a.im, b.im, m);
        c.re = apc_fp::neg(apc_fp::cmulc(a, b).re);
        c.im = any_word();
      end
      3: begin
        // pivot-row update: b = a, as on the diagonal
        a = any_complex();
        b = a;
        c = any_complex();
      end
      default: begin
        a.re = word(coin(), pick(100, 154), rand_frac());
        a.im = word(coin(), pick(100, 154), rand_frac());
        b.re = word(coin(), pick(100, 154), short_frac());
        b.im = word(coin(), pick(100, 154), short_frac());
        c.re = word(coin(), pick(110, 160), rand_frac());
        c.im = word(coin(), pick(110, 160), rand_frac());
      end
    endcase
  endfunction

  // Check the cycle that ends here, then drive the next one. Expected results are formed only for
  // valid cycles, and operands only for issued ones.
  always @(posedge clk) begin
    fp_t a, b, r;
    cfp_t ca, cb, cc, cr;
    int mode;
    bit flag, go, hidden, add_in, mul_in, cmac_in, recip_in, sqrt_in, fix_in;
    logic signed [31:0] fixed;
    longint ties, flushes;

    if (!rst_n) begin
      add_check.flush();
      mul_check.flush();
      cmac_check.flush();
      recip_check.flush();
      sqrt_check.flush();
      fix_check.flush();
    end
    add_in = add_valid && rst_n;
    mul_in = mul_valid && rst_n;
    cmac_in = cmac_valid && rst_n;
    recip_in = recip_valid && rst_n;
    sqrt_in = sqrt_valid && rst_n;
    fix_in = fix_valid && rst_n;

    // adder
    r = FP_ZERO;
    flag = 1'b0;
    if (add_in) begin
      ties = apc_fp::tie_count();
      flushes = apc_fp::flush_count();
      void'(apc_fp::take_sat());
      r = add_sub ? apc_fp::sub(add_a, add_b) : apc_fp::add(add_a, add_b);
      flag = apc_fp::take_sat();
      add_check.note(apc_fp::tie_count() - ties, apc_fp::flush_count() - flushes, flag, r == 0);
    end
    add_check.step(add_in, r, flag, add_a, add_b, add_sub, add_mode, add_valid_o, add_sum, add_ovf, cycle);
    go = rst_n && fire();
    add_valid <= go;
    if (go) begin
      add_operands(a, b, mode);
      flag = coin();
      if (flag) b = apc_fp::neg(b);
      add_sub <= flag;
      add_a <= a;
      add_b <= b;
      add_mode <= mode;
    end else begin
      add_sub <= coin();
      add_a <= fp_t'($urandom);
      add_b <= fp_t'($urandom);
    end

    // multiplier
    r = FP_ZERO;
    flag = 1'b0;
    if (mul_in) begin
      ties = apc_fp::tie_count();
      flushes = apc_fp::flush_count();
      void'(apc_fp::take_sat());
      r = apc_fp::mul(mul_a, mul_b);
      flag = apc_fp::take_sat();
      mul_check.note(apc_fp::tie_count() - ties, apc_fp::flush_count() - flushes, flag, r == 0);
    end
    mul_check.step(mul_in, r, flag, mul_a, mul_b, 0, mul_mode, mul_valid_o, mul_prod, mul_ovf, cycle);
    go = rst_n && fire();
    mul_valid <= go;
    if (go) begin
      mul_operands(a, b, mode);
      mul_a <= a;
      mul_b <= b;
      mul_mode <= mode;
    end else begin
      mul_a <= fp_t'($urandom);
      mul_b <= fp_t'($urandom);
    end

    // multiply-accumulate: the accumulator of this cycle's operation is planned now and driven later
    cr = '0;
    flag = 1'b0;
    cc = c_plan[(cycle + CMAC_C_DELAY) % PLAN_DEPTH];
    if (cmac_in) begin
      hidden = 1'b0;
      if (cmac_real) begin
        void'(apc_fp::take_sat());
        void'(apc_fp::cmac(cc, cmac_a, cmac_b, cmac_sub, 1'b0));
        hidden = apc_fp::take_sat();
      end
      ties = apc_fp::tie_count();
      flushes = apc_fp::flush_count();
      void'(apc_fp::take_sat());
      cr = apc_fp::cmac(cc, cmac_a, cmac_b, cmac_sub, cmac_real);
      flag = apc_fp::take_sat();
      cmac_check.note(apc_fp::tie_count() - ties, apc_fp::flush_count() - flushes, flag, cr == 0);
      if (hidden && !flag) imag_only_ovf++;
    end
    cmac_check.step(cmac_in, cr, flag, cmac_a, cmac_b, cc, cmac_mode, cmac_valid_o, cmac_r, cmac_ovf, cycle);
    go = rst_n && fire();
    cmac_valid <= go;
    cmac_sub <= coin();
    cmac_real <= ($urandom_range(0, 3) == 0);
    if (go) begin
      cmac_operands(ca, cb, cc, mode);
      cmac_a <= ca;
      cmac_b <= cb;
      cmac_mode <= mode;
    end else begin
      cmac_a <= cfp_t'({$urandom, $urandom});
      cmac_b <= cfp_t'({$urandom, $urandom});
      cc = cfp_t'({$urandom, $urandom});
    end
    c_plan[(cycle + 1 + CMAC_C_DELAY) % PLAN_DEPTH] = cc;
    cmac_c <= c_plan[(cycle + 1) % PLAN_DEPTH];

    // reciprocal
    r = FP_ZERO;
    flag = 1'b0;
    if (recip_in) begin
      ties = apc_fp::tie_count();
      flushes = apc_fp::flush_count();
      void'(apc_fp::take_sat());
      r = apc_fp::recip(recip_a);
      flag = apc_fp::take_sat();
      recip_check.note(apc_fp::tie_count() - ties, apc_fp::flush_count() - flushes, flag, r == 0);
    end
    recip_check.step(recip_in, r, flag, recip_a, 0, 0, recip_mode, recip_valid_o, recip_r, recip_ovf, cycle);
    go = rst_n && (sweeping || fire());
    recip_valid <= go;
    if (sweeping) begin
      recip_a <= word(coin(), sweep_index[SWEEP_BITS] ? pick(1, 255) : pick(2, 252),
                      sweep_frac(sweep_index[SWEEP_BITS-1:0]));
      recip_mode <= 5;
    end else if (go) begin
      recip_operand(a, mode);
      recip_a <= a;
      recip_mode <= mode;
    end else begin
      recip_a <= fp_t'($urandom);
    end

    // square root
    r = FP_ZERO;
    if (sqrt_in) begin
      ties = apc_fp::tie_count();
      r = apc_fp::sqrt(sqrt_a);
      sqrt_check.note(apc_fp::tie_count() - ties, 0, 1'b0, r == 0);
    end
    sqrt_check.step(sqrt_in, r, 1'b0, sqrt_a, 0, 0, sqrt_mode, sqrt_valid_o, sqrt_r, 1'b0, cycle);
    go = rst_n && (sweeping || fire());
    sqrt_valid <= go;
    if (sweeping) begin
      sqrt_a <= word(1'b0, 2 * pick(1, 126) + int'(sweep_index[0]), sweep_frac(sweep_index[SWEEP_BITS:1]));
      sqrt_mode <= 6;
    end else if (go) begin
      sqrt_operand(a, mode);
      sqrt_a <= a;
      sqrt_mode <= mode;
    end else begin
      sqrt_a <= fp_t'($urandom);
    end

    // output word
    fixed = '0;
    flag = 1'b0;
    if (fix_in) begin
      fixed = apc_fp::to_fixed(fix_a, flag);
      fix_check.note(fixed_tie(fix_a), 0, flag, fixed == 0);
    end
    fix_check.step(fix_in, fixed, flag, fix_a, 0, 0, fix_mode, fix_valid_o, fix_word, fix_sat, cycle);
    go = rst_n && fire();
    fix_valid <= go;
    if (go) begin
      fixed_operand(a, mode);
      fix_a <= a;
      fix_mode <= mode;
    end else begin
      fix_a <= fp_t'($urandom);
    end

    if (sweeping) sweep_index <= sweep_index + 1;
  end

  initial begin
    int cycles, passed, failed;
    string test;
    cycle = 0;
    cycle_limit = 64'd2_000_000;
    add_check = new("add", FP_ADD_LAT);
    mul_check = new("mul", FP_MUL_LAT);
    cmac_check = new("cmac", FP_CMAC_LAT);
    recip_check = new("recip", FP_RECIP_LAT);
    sqrt_check = new("sqrt", FP_SQRT_LAT);
    fix_check = new("to_fixed", FP_CVT_LAT);
    foreach (c_plan[i]) c_plan[i] = cfp_t'({$urandom, $urandom});
    {add_valid, mul_valid, cmac_valid, recip_valid, sqrt_valid, fix_valid} = '0;
    {add_sub, cmac_sub, cmac_real} = '0;
    {add_a, add_b, mul_a, mul_b, recip_a, sqrt_a, fix_a} = '0;
    {cmac_a, cmac_b, cmac_c} = '0;
    {add_mode, mul_mode, cmac_mode, recip_mode, sqrt_mode, fix_mode} = '0;

    if (!$value$plusargs("TEST=%s", test)) test = "fp";
    if (test != "fp" && test != "fp_sweep") begin
      $error("unknown test %s", test);
      $display("0 passed, 1 failed");
      $finish;
    end
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 150000;
    if (test == "fp_sweep") cycles = SWEEP_CYCLES;
    cycle_limit = longint'(cycles) + 10000;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test == "fp_sweep") begin
      // every swept significand into the reciprocal twice, and into the square root at both exponent parities
      sweeping <= 1'b1;
      repeat (SWEEP_CYCLES) @(posedge clk);
      sweeping <= 1'b0;
    end else begin
      // runs of changing density, one reset half way with operations in flight
      driving = 1'b1;
      for (int done = 0; done < cycles; done += 500) begin
        case ($urandom_range(0, 4))
          0: duty = 100;
          1: duty = 10;
          2: duty = 50;
          default: duty = 90;
        endcase
        repeat (500) @(posedge clk);
        if (done == (cycles / 1000) * 500) begin
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
        end
      end
      driving = 1'b0;
    end
    repeat (DRAIN) @(posedge clk);

    passed = 0;
    failed = 0;
    foreach (pipe_check::all[i]) begin
      pipe_check unit;
      string classes;
      unit = pipe_check::all[i];
      classes = "";
      foreach (unit.mode_count[m]) classes = {classes, $sformatf(" %0d", unit.mode_count[m])};
      $display("%s: %0d operations checked, %0d failed; ties %0d, flushed %0d, saturated %0d, zero %0d; by operand class:%s",
               unit.name, unit.passed + unit.failed, unit.failed, unit.ties, unit.flushes, unit.saturations,
               unit.zeros, classes);
      passed += unit.passed;
      failed += unit.failed;
    end
    $display("cmac: %0d real-part operations with an overflow only in the dropped imaginary part", imag_only_ovf);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $error("watchdog: simulation did not finish");
      $display("0 passed, 1 failed");
      $finish;
    end
  end
endmodule
