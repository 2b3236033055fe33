"""Self-tests of the bit-exact model against rational arithmetic and the float64 model."""
import math
import os
import struct
from fractions import Fraction

import numpy as np
import pytest

import apc_exact as ax
import apc_float as af
import gen_xcheck

WIDTHS = (24, 28, 32)


# Reference rounding on rationals
def ref_round(v, f):
    v = Fraction(v)
    if v == 0:
        return Fraction(0), False
    magnitude = abs(v)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    unit = Fraction(2) ** (exponent - f + 1)
    whole = math.floor(magnitude / unit)
    rest = magnitude / unit - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    rounded = whole * unit
    largest = Fraction(2) ** 128 * (2 - Fraction(2) ** -(f - 1))
    if rounded < Fraction(2) ** -126:
        return Fraction(0), False
    if rounded > largest:
        return (largest if v > 0 else -largest), True
    return (rounded if v > 0 else -rounded), False


def ref_sqrt(a, f):
    """Square root of a rational, rounded to f bits, from an integer square root."""
    a = Fraction(a)
    if a <= 0:
        return Fraction(0), False
    shift = 2 * (f + 4) - (a.numerator.bit_length() - a.denominator.bit_length())
    shift += shift % 2
    scaled = a * Fraction(2) ** shift
    root = math.isqrt(scaled.numerator // scaled.denominator)
    exact = root * root * scaled.denominator == scaled.numerator
    # a sticky quarter unit stands in for the discarded bits
    value = (Fraction(root) + (0 if exact else Fraction(1, 4))) / Fraction(2) ** (shift // 2)
    return ref_round(value, f)


def random_words(rng, count, f, low=-126, high=128):
    bits = rng.integers(1, f + 1, count)
    significand = np.array([int(rng.integers(1 << (b - 1), 1 << b)) for b in bits], dtype=float)
    significand = np.ldexp(significand, f - bits)
    exponent = rng.integers(low, high + 1, count)
    sign = np.where(rng.random(count) < 0.5, -1.0, 1.0)
    return sign * np.ldexp(significand, exponent - (f - 1))


def edge_words(f):
    largest = 2.0 ** 128 * (2 - 2.0 ** -(f - 1))
    ulp_one = 2.0 ** -(f - 1)
    values = [2.0 ** -126, 2.0 ** -126 * (1 + ulp_one), 1.0, 1 + ulp_one, 2 - ulp_one,
              1.5, 2.0 ** -f, 2.0 ** -f * (1 + ulp_one), 3 * 2.0 ** -f, largest, largest / 2,
              2.0 ** 127, 2.0 ** -63, 2.0 ** 64]
    return np.array(values + [-v for v in values] + [0.0])


def operand_pairs(f):
    rng = np.random.default_rng(f)
    a = random_words(rng, 1500, f)
    b = random_words(rng, 1500, f)
    # close exponents, so cancellation and carries are frequent
    near = a[:500] * random_words(rng, 500, f, -3, 3)
    b[:500] = ax.Format(f).round(near)[0]
    b[500:800] = -ax.Format(f).round(a[500:800] * (1 + rng.uniform(-1, 1, 300) * 2.0 ** (3 - f)))[0]
    edge = edge_words(f)
    ea, eb = np.meshgrid(edge, edge)
    return np.concatenate([a, ea.ravel()]), np.concatenate([b, eb.ravel()])


def assert_matches(values, flags, expected):
    for v, flag, (want, want_flag) in zip(values, flags, expected):
        assert Fraction(float(v)) == want and bool(flag) == want_flag, (float(v), float(want))


@pytest.mark.parametrize("f", WIDTHS)
def test_add_sub_mul_exact(f):
    fmt = ax.Format(f)
    a, b = operand_pairs(f)
    fa, fb = [Fraction(float(x)) for x in a], [Fraction(float(x)) for x in b]
    assert_matches(*fmt.add(a, b), [ref_round(x + y, f) for x, y in zip(fa, fb)])
    assert_matches(*fmt.sub(a, b), [ref_round(x - y, f) for x, y in zip(fa, fb)])
    assert_matches(*fmt.mul(a, b), [ref_round(x * y, f) for x, y in zip(fa, fb)])


@pytest.mark.parametrize("f", WIDTHS)
def test_recip_sqrt_exact(f):
    fmt = ax.Format(f)
    rng = np.random.default_rng(f + 1)
    a = np.concatenate([random_words(rng, 3000, f), edge_words(f)])
    expect = [ref_round(1 / Fraction(float(x)), f) if x != 0 else (Fraction(fmt.max), True) for x in a]
    assert_matches(*fmt.recip(a), expect)
    assert_matches(*fmt.sqrt(a), [ref_sqrt(Fraction(float(x)), f) for x in a])


@pytest.mark.parametrize("f", WIDTHS)
def test_ties_go_to_even(f):
    fmt = ax.Format(f)
    half_ulp = 2.0 ** -f
    assert fmt.add(1.0, half_ulp)[0] == 1.0
    assert fmt.add(1 + 2 * half_ulp, half_ulp)[0] == 1 + 4 * half_ulp
    assert fmt.add(1.0, half_ulp * (1 + 2.0 ** -(f - 1)))[0] == 1 + 2 * half_ulp
    assert fmt.sub(1.0, half_ulp * (1 + 2.0 ** -(f - 1)) / 2)[0] == 1 - half_ulp
    # the largest word plus half a unit is a tie to the even 2^129, so it saturates
    top, saturated = fmt.add(fmt.max, 2.0 ** (128 - f))
    assert top == fmt.max and saturated
    assert fmt.add(fmt.max, 2.0 ** (128 - f - 1))[0] == fmt.max


def test_zero_flush_and_saturation():
    fmt = ax.Format(24)
    assert fmt.mul(2.0 ** -100, 2.0 ** -30) == (0.0, False)
    assert fmt.mul(2.0 ** -63, 2.0 ** -63)[0] == 2.0 ** -126
    assert fmt.mul(2.0 ** -63 * (1 - 2.0 ** -12), 2.0 ** -63 * (1 + 2.0 ** -12)) == (0.0, False)
    assert fmt.mul(2.0 ** -63 * (1 - 2.0 ** -13), 2.0 ** -63 * (1 + 2.0 ** -13))[0] == 2.0 ** -126
    v, saturated = fmt.mul(2.0 ** 100, 2.0 ** 40)
    assert v == fmt.max and saturated
    v, saturated = fmt.mul(-(2.0 ** 100), 2.0 ** 40)
    assert v == -fmt.max and saturated
    assert fmt.recip(0.0) == (fmt.max, True)
    assert fmt.recip(fmt.max) == (0.0, False)
    assert fmt.sqrt(-4.0) == (0.0, False)
    assert fmt.sqrt(0.0) == (0.0, False)
    difference = fmt.sub(1.5, 1.5)[0]
    assert difference == 0 and math.copysign(1, difference) == 1
    assert fmt.word(fmt.add(-3.0, 3.0)[0]) == 0


@pytest.mark.parametrize("f", WIDTHS)
def test_cvt_exact(f):
    fmt = ax.Format(f)
    rng = np.random.default_rng(f + 2)
    n = np.concatenate([rng.integers(-(1 << 37), 1 << 37, 2000), rng.integers(-70000, 70000, 500),
                        [0, 1, -1, (1 << f) + 1, (1 << (f + 1)) + 3, (1 << 36) - 1]])
    assert_matches(*fmt.cvt(n), [ref_round(int(x), f) for x in n])


def test_words_of_binary32():
    fmt = ax.Format(24)
    rng = np.random.default_rng(3)
    for v in np.concatenate([random_words(rng, 500, 24, -126, 127), [1.0, -2.5, 2.0 ** -126]]):
        assert fmt.word(v) == struct.unpack("<I", struct.pack("<f", v))[0]
        assert fmt.value(fmt.word(v)) == v
    assert fmt.word(0.0) == 0
    assert fmt.word(fmt.max) == 0x7FFFFFFF
    assert ax.Format(28).value(ax.Format(28).word(16.0)) == 16.0


def test_output_conversion():
    words, flags = ax.to_fixed(np.array([0.5 / 256, -0.5 / 256, 1.5 / 256, -1.5 / 256, 2.0 ** 23 - 1 / 256,
                                         2.0 ** 23, -(2.0 ** 23), -(2.0 ** 23) - 1 / 256, 2.0 ** 100]))
    assert list(words) == [1, 0, 2, -1, (1 << 31) - 1, (1 << 31) - 1, -(1 << 31), -(1 << 31), (1 << 31) - 1]
    assert list(flags) == [False] * 4 + [False, True, False, True, True]


# Scalar rendering of the specification on rationals
class Scalar:
    def __init__(self, f):
        self.f = f
        self.saturated = False

    def rnd(self, v):
        v, saturated = ref_round(v, self.f)
        self.saturated |= saturated
        return v

    def add(self, a, b):
        return self.rnd(a + b)

    def mul(self, a, b):
        return self.rnd(a * b)

    def recip(self, a):
        if a == 0:
            self.saturated = True
            return ref_round(Fraction(2) ** 200, self.f)[0]
        return self.rnd(1 / a)

    def sqrt(self, a):
        v, saturated = ref_sqrt(a, self.f)
        self.saturated |= saturated
        return v

    def scale(self, z, r):
        return (self.mul(z[0], r), self.mul(z[1], r))

    def cmulc(self, a, b):
        return (self.add(self.mul(a[0], b[0]), self.mul(a[1], b[1])),
                self.add(self.mul(a[1], b[0]), -self.mul(a[0], b[1])))

    def norm(self, z):
        return self.add(self.mul(z[0], z[0]), self.mul(z[1], z[1]))

    def fresh(self):
        saturated, self.saturated = self.saturated, False
        return saturated


def scalar_run(f, taps, samples, m, n_rec, r0, cells, stages, alpha_half, gc, sigma2):
    ops = Scalar(f)
    n = len(taps)
    s = [(int(c.real), int(c.imag)) for c in taps]

    def y(t):
        if m <= t < n_rec:
            return int(samples[t].real), int(samples[t].imag)
        return 0, 0

    e_s = sum(a * a + b * b for a, b in s)
    inv_es = ops.recip(ops.rnd(e_s))
    sqrt_es = ops.sqrt(ops.rnd(e_s))
    lag = {}
    for d in range(n):
        for k in range(n - d):
            (ar, ai), (br, bi) = s[k], s[k + d]
            lag[d, k] = (ops.rnd(ar * br + ai * bi), ops.rnd(ai * br - ar * bi))
    ops.fresh()

    def power(x):
        value = ops.norm(x)
        return ops.sqrt(value) if alpha_half else value

    sats = clamps = 0
    rho, x = {}, {}
    for p in range(r0 - (n - 1), r0 + cells + n - 1):
        z_re = sum(s[i][0] * y(p + i)[0] + s[i][1] * y(p + i)[1] for i in range(n))
        z_im = sum(s[i][0] * y(p + i)[1] - s[i][1] * y(p + i)[0] for i in range(n))
        x[p] = ops.scale((ops.rnd(z_re), ops.rnd(z_im)), inv_es)
        sats += ops.fresh()
        if stages > 0:
            rho[p] = power(x[p])
            sats += ops.fresh()

    for stage in range(1, stages + 1):
        new_x = {}
        for b in range(-(-cells // ax.BATCH)):
            base = r0 + ax.BATCH * b
            lags = {}
            last_cell = min(base + ax.BATCH, r0 + cells) - 1
            for q in range(base, base + ax.BATCH + n - 1):
                column = False
                for d in range(n):
                    if q >= base + ax.BATCH + n - 1 - d:
                        continue
                    acc = (Fraction(0), Fraction(0))
                    for k in range(n - d):
                        weight = rho.get(q - k, Fraction(0))
                        acc = (ops.add(acc[0], ops.mul(weight, lag[d, k][0])),
                               ops.add(acc[1], ops.mul(weight, lag[d, k][1])))
                    if d == 0:
                        acc = (ops.add(acc[0], sigma2), acc[1])
                    lags[d, q] = acc
                    column |= ops.fresh() and q <= last_cell + n - 1 - d
                sats += column

            for l in range(base, min(base + ax.BATCH, r0 + cells)):
                size = n + 2
                mat = {}
                for i in range(n):
                    mat[i, i] = (lags[0, l + i][0], Fraction(0))
                    for k in range(i):
                        value = lags[i - k, l + k]
                        mat[i, k] = (value[0], -value[1])
                for k in range(n):
                    mat[n, k] = (ops.rnd(s[k][0]), ops.rnd(-s[k][1]))
                    mat[n + 1, k] = (ops.rnd(y(l + k)[0]), ops.rnd(-y(l + k)[1]))
                for key in ((n, n), (n + 1, n), (n + 1, n + 1)):
                    mat[key] = (Fraction(0), Fraction(0))
                clamped = False
                for j in range(n):
                    pivot = mat[j, j][0]
                    clamped |= pivot < sigma2 / 2
                    r = ops.recip(max(pivot, sigma2))
                    column = {i: mat[i, j] for i in range(j + 1, size)}
                    for i in range(j + 1, size):
                        lij = ops.scale(column[i], r)
                        for k in range(j + 1, i + 1):
                            if i == k == n + 1:
                                continue
                            t = ops.cmulc(lij, column[k])
                            re = ops.add(mat[i, k][0], -t[0])
                            im = Fraction(0) if i == k else ops.add(mat[i, k][1], -t[1])
                            mat[i, k] = (re, im)
                clamps += clamped
                sats += ops.fresh()
                q_value = -mat[n, n][0]
                g = (-mat[n + 1, n][0], mat[n + 1, n][1])
                if gc:
                    estimate = ops.scale(g, ops.recip(q_value))
                else:
                    estimate = ops.scale(g, rho[l])
                if stage < stages:
                    new_x[l] = (estimate, power(estimate))
                else:
                    new_x[l] = (ops.scale(estimate, sqrt_es), None)
                sats += ops.fresh()
        for l, (value, rho_value) in new_x.items():
            x[l] = value
            if rho_value is not None:
                rho[l] = rho_value

    out = []
    for l in range(r0, r0 + cells):
        o = x[l]
        if stages == 0:
            o = ops.scale(o, sqrt_es)
            sats += ops.fresh()
        re, flag_re = ax.to_fixed(np.array([float(o[0])]))
        im, flag_im = ax.to_fixed(np.array([float(o[1])]))
        out.append((int(re[0]), int(im[0]), bool(flag_re[0] or flag_im[0])))
    return out, clamps, sats


SCALAR_CASES = [
    # f, n, cells, stages, alpha_half, gc, sigma2, targets (offset, dB), rms, seed
    (24, 4, 37, 2, 0, 0, 16.0, ((1, 30), (3, 20)), 4.0, 1),
    (24, 4, 9, 3, 1, 1, 4.0, ((1, 40), (3, 30)), 4.0, 3),
    (28, 5, 6, 2, 0, 1, 16.0, ((1, 60), (3, 50)), 4.0, 5),
    (32, 4, 5, 0, 0, 0, 16.0, ((1, 30),), 4.0, 7),
    (24, 4, 5, 3, 0, 0, 2.0 ** -16, ((1, 70),), 1.0, 0),
]


@pytest.mark.parametrize("f, n, cells, stages, alpha_half, gc, sigma2, targets, rms, seed", SCALAR_CASES)
def test_engine_equals_scalar_rendering(f, n, cells, stages, alpha_half, gc, sigma2, targets, rms, seed):
    rng = np.random.default_rng(seed)
    taps = af.phase_code(n, rng) if seed % 2 else af.lfm(n)
    r0, m = 6, 3
    n_rec = r0 + cells + n // 2
    samples = af.scene(taps, n_rec, [(r0 + offset, level) for offset, level in targets], rms, rng)
    samples[:m] = af.quantize(af.noise(rng, m, 1000.0))
    engine = ax.Engine(f, taps, sigma2, alpha_half, gc)
    result = engine.run(samples, m, n_rec, r0, cells, stages)
    out, clamps, sats = scalar_run(f, taps, samples, m, n_rec, r0, cells, stages, alpha_half, gc,
                                   Fraction(sigma2))
    assert [(int(a), int(b), bool(c)) for a, b, c in zip(result["re"], result["im"], result["sat"])] == out
    assert (result["clamps"], result["sats"]) == (clamps, sats)
    if sigma2 < 1:
        assert clamps > 0 and sats > 0


@pytest.mark.parametrize("n, cells", [(4, 1), (4, 40), (8, 64), (32, 33)])
def test_saturated_columns_follow_the_rule(n, cells):
    rng = np.random.default_rng(n + cells)
    batches = -(-cells // ax.BATCH)
    flags = rng.random((n, ax.BATCH * batches + n - 1)) < 0.05
    flags[:, -1] = True
    expect = []
    for b in range(batches):
        last = min(ax.BATCH * b + 31, cells - 1)
        columns = {c for d in range(n) for c in range(ax.BATCH * b, last + n - d) if flags[d, c]}
        expect.append(len(columns))
    assert ax.saturated_columns(flags, cells) == expect


# Against the float64 model
def test_elimination_matches_library_solve():
    rng = np.random.default_rng(11)
    n, cells, sigma2 = 8, 24, 2.0 ** 30
    taps = af.lfm(n)
    engine = ax.Engine(32, taps, sigma2, 0, 0)
    rho = np.abs(rng.standard_normal(cells + 2 * (n - 1))) * 4
    rho = engine.fmt.round(rho)[0]
    lag_re, lag_im, _ = engine.lag_sums(rho)
    y = af.quantize(af.noise(rng, cells + n - 1, 3000.0))
    b_re, b_im = engine.load(lag_re, lag_im, y.real.astype(np.int64), y.imag.astype(np.int64), cells)
    q, g, clamped, saturated = engine.eliminate(b_re, b_im)
    assert not clamped.any() and not saturated.any()
    s = np.asarray(taps)
    for c in range(cells):
        a = af.explicit_matrix(taps, rho[c:c + 2 * n - 1], sigma2)
        assert np.allclose(a, a.conj().T)
        inverse_s = np.linalg.solve(a, s)
        inverse_y = np.linalg.solve(a, y[c:c + n])
        assert abs(q[c] - np.vdot(s, inverse_s).real) < 1e-7 * abs(q[c])
        g_ref = np.vdot(s, inverse_y)
        assert abs(g[0][c] + 1j * g[1][c] - g_ref) < 1e-7 * abs(g_ref)


@pytest.mark.parametrize("alpha_half, gc", [(0, 0), (0, 1), (1, 0), (1, 1)])
def test_engine_follows_float_model(alpha_half, gc):
    rng = np.random.default_rng(20 + 2 * alpha_half + gc)
    n, r0, m, cells = 16, 20, 4, 45
    taps = af.lfm(n)
    n_rec = r0 + cells + 5
    samples = af.scene(taps, n_rec, [(r0 + 7, 30), (r0 + 12, 10), (r0 + 40, 20)], 4.0, rng)
    reference = af.apc(taps, samples, m, n_rec, r0, cells, 2, alpha_half, gc, 16.0)
    result = ax.Engine(32, taps, 16.0, alpha_half, gc).run(samples, m, n_rec, r0, cells, 2, every_stage=True)
    for k in range(3):
        re, im, flags = result["records"][k]
        error = np.abs((re + 1j * im) / 256 - reference[k])
        assert np.max(error) < 0.01 and not flags.any()
    assert result["clamps"] == 0 and result["sats"] == 0


# The committed cross-check cases are the generator's current output
@pytest.mark.parametrize("name", sorted(gen_xcheck.CASES))
def test_xcheck_cases_current(tmp_path, name):
    gen_xcheck.write_case(str(tmp_path), name, gen_xcheck.CASES[name])
    for file in ("config.txt", "taps.txt", "input.txt", "expect.txt", "counts.txt", "README"):
        with open(os.path.join(gen_xcheck.DEFAULT_OUT, name, file)) as committed:
            with open(os.path.join(tmp_path, file)) as fresh:
                assert committed.read() == fresh.read(), file
