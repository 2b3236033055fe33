"""Bit-exact model of the adaptive engine's arithmetic at significand width F."""
import math

import numpy as np

BATCH = 32
EXP_BIAS = 127
MIN_NORMAL = 2.0 ** -126
OUT_FRAC = 8
OUT_MIN = -(1 << 31)
OUT_MAX = (1 << 31) - 1
SPLIT = 134217729.0


# Error-free transformations. Every word of the format is exactly a float64, and
# no intermediate here leaves the float64 normal range.
def two_sum(a, b):
    s = a + b
    b_virtual = s - a
    return s, (a - (s - b_virtual)) + (b - b_virtual)


def split(a):
    c = SPLIT * a
    high = c - (c - a)
    return high, a - high


def two_product(a, b):
    p = a * b
    a_high, a_low = split(a)
    b_high, b_low = split(b)
    return p, ((a_high * b_high - p) + a_high * b_low + a_low * b_high) + a_low * b_low


class Format:
    """Words held as float64 values. Each operation returns (value, saturated)."""

    def __init__(self, f):
        self.f = f
        self.max = 2.0 ** 128 * (2 - 2.0 ** -(f - 1))
        self.exact_product = 2 * f <= 53

    # Rounding of v = p + e, where p is v rounded to float64 and e only lends its sign.
    # Midpoints of the F-bit grid are float64 values, so p differs in its F-bit
    # rounding from v only when p is such a midpoint, and then e decides.
    def round(self, p, e=None):
        p = np.asarray(p, dtype=float)
        mantissa, exponent = np.frexp(p)
        scaled = np.ldexp(mantissa, self.f)
        rounded = np.rint(scaled)
        if e is not None:
            whole = np.trunc(scaled)
            tie = (np.abs(scaled - whole) == 0.5) & (e != 0)
            if np.any(tie):
                up = np.sign(e) == np.sign(p)
                rounded = np.where(tie, np.where(up, whole + np.sign(scaled), whole), rounded)
        v = np.ldexp(rounded, exponent - self.f)
        magnitude = np.abs(v)
        saturated = magnitude > self.max
        v = np.where(magnitude < MIN_NORMAL, 0.0, v)
        v = np.where(saturated, np.copysign(self.max, p), v)
        return v + 0.0, saturated

    def add(self, a, b):
        return self.round(*two_sum(np.asarray(a, dtype=float), np.asarray(b, dtype=float)))

    def sub(self, a, b):
        return self.add(a, -np.asarray(b, dtype=float))

    def mul(self, a, b):
        a = np.asarray(a, dtype=float)
        b = np.asarray(b, dtype=float)
        if self.exact_product:
            return self.round(a * b)
        return self.round(*two_product(a, b))

    def recip(self, a):
        a = np.asarray(a, dtype=float)
        zero = a == 0
        p = 1.0 / np.where(zero, 1.0, a)
        high, low = two_product(a, p)
        residual = ((1.0 - high) - low) * np.sign(a)
        v, saturated = self.round(p, residual)
        return np.where(zero, self.max, v), saturated | zero

    def sqrt(self, a):
        a = np.asarray(a, dtype=float)
        p = np.sqrt(np.maximum(a, 0.0))
        high, low = two_product(p, p)
        residual = (np.maximum(a, 0.0) - high) - low
        v, saturated = self.round(p, residual)
        return np.where(a < 0, 0.0, v), saturated & (a >= 0)

    def cvt(self, n):
        n = np.asarray(n, dtype=np.int64)
        assert np.all(np.abs(n) < (1 << 53))
        return self.round(n.astype(float))

    def representable(self, v):
        return bool(np.all(self.round(v)[0] == v))

    # Bit patterns: sign, 8-bit biased exponent, F - 1 fraction bits
    def word(self, v):
        v = float(v)
        if v == 0:
            return 0
        mantissa, exponent = math.frexp(abs(v))
        fraction = int(mantissa * 2 ** self.f) - (1 << (self.f - 1))
        sign = 1 if v < 0 else 0
        return (sign << (self.f + 7)) | ((exponent - 1 + EXP_BIAS) << (self.f - 1)) | fraction

    def value(self, word):
        sign = -1.0 if (word >> (self.f + 7)) & 1 else 1.0
        exponent = (word >> (self.f - 1)) & 0xFF
        if exponent == 0:
            return 0.0
        fraction = word & ((1 << (self.f - 1)) - 1)
        return sign * math.ldexp(1 + fraction / 2 ** (self.f - 1), exponent - EXP_BIAS)

    # Complex forms on (re, im) pairs
    def scale(self, z, r):
        re, s_re = self.mul(z[0], r)
        im, s_im = self.mul(z[1], r)
        return (re, im), s_re | s_im

    def cmulc(self, a, b):
        rr, s1 = self.mul(a[0], b[0])
        ii, s2 = self.mul(a[1], b[1])
        ir, s3 = self.mul(a[1], b[0])
        ri, s4 = self.mul(a[0], b[1])
        re, s5 = self.add(rr, ii)
        im, s6 = self.sub(ir, ri)
        return (re, im), s1 | s2 | s3 | s4 | s5 | s6

    def norm(self, z):
        rr, s1 = self.mul(z[0], z[0])
        ii, s2 = self.mul(z[1], z[1])
        v, s3 = self.add(rr, ii)
        return v, s1 | s2 | s3


def to_fixed(o):
    """Output words: floor(o * 2^8 + 1/2), clamped to 32 bits, with the clamp flag."""
    x = np.asarray(o, dtype=float) * (1 << OUT_FRAC)
    large = np.abs(x) >= 2.0 ** 40
    w = np.floor(np.where(large, 0.0, x) + 0.5)
    w = np.where(large, np.sign(x) * 2.0 ** 41, w)
    saturated = (w < OUT_MIN) | (w > OUT_MAX)
    return np.clip(w, OUT_MIN, OUT_MAX).astype(np.int64), saturated


def complex_ints(values):
    values = np.asarray(values, dtype=complex)
    re, im = np.round(values.real), np.round(values.imag)
    assert np.all(re == values.real) and np.all(im == values.imag)
    return re.astype(np.int64), im.astype(np.int64)


def zero_filled(samples, m, n_rec, first, count):
    re, im = complex_ints(samples)
    t = np.arange(first, first + count)
    kept = (t >= m) & (t < n_rec) & (t < len(re))
    y_re = np.zeros(count, dtype=np.int64)
    y_im = np.zeros(count, dtype=np.int64)
    y_re[kept], y_im[kept] = re[t[kept]], im[t[kept]]
    return y_re, y_im


def lower_pairs(width):
    """Index pairs (i, k), k <= i < width, without the last diagonal entry."""
    i, k = np.tril_indices(width)
    keep = ~((i == width - 1) & (k == width - 1))
    return i[keep], k[keep]


def saturated_columns(saturated, cells):
    """Saturated lag-sum columns per batch, from flags per (d, q - R0).

    Only the lag sums that a cell of the window uses count.
    """
    n = saturated.shape[0]
    counts = []
    for first in range(0, cells, BATCH):
        last_cell = min(first + BATCH, cells) - 1
        column = np.zeros(saturated.shape[1], dtype=bool)
        for d in range(n):
            end = last_cell + n - d
            column[first:end] |= saturated[d, first:end]
        counts.append(int(np.count_nonzero(column)))
    return counts


class Engine:
    """One channel's processing of one PRI with one register set."""

    def __init__(self, f, taps, sigma2, alpha_half, gc):
        self.fmt = Format(f)
        self.taps = complex_ints(taps)
        self.n = len(self.taps[0])
        self.alpha_half = bool(alpha_half)
        self.gc = bool(gc)
        self.sigma2 = float(sigma2)
        assert self.sigma2 > 0 and self.fmt.representable(self.sigma2)
        self._derive()

    # Values derived at COMMIT
    def _derive(self):
        fmt, n = self.fmt, self.n
        s_re, s_im = self.taps
        e_s = int(np.sum(s_re * s_re + s_im * s_im))
        assert 0 < e_s < (1 << 37)
        self.e_s = e_s
        self.inv_es = fmt.recip(fmt.cvt(e_s)[0])[0]
        self.sqrt_es = fmt.sqrt(fmt.cvt(e_s)[0])[0]
        lag_re = np.zeros((n, n), dtype=np.int64)
        lag_im = np.zeros((n, n), dtype=np.int64)
        for d in range(n):
            m = np.arange(n - d)
            lag_re[d, m] = s_re[m] * s_re[m + d] + s_im[m] * s_im[m + d]
            lag_im[d, m] = s_im[m] * s_re[m + d] - s_re[m] * s_im[m + d]
        self.lag = (fmt.cvt(lag_re)[0], fmt.cvt(lag_im)[0])
        self.border = (fmt.cvt(s_re)[0], fmt.cvt(-s_im)[0])

    def power(self, x):
        rho, saturated = self.fmt.norm(x)
        if self.alpha_half:
            rho, s_sqrt = self.fmt.sqrt(rho)
            saturated = saturated | s_sqrt
        return rho, saturated

    def matched_filter(self, y_re, y_im, count):
        n = self.n
        s_re, s_im = self.taps
        z_re = np.zeros(count, dtype=np.int64)
        z_im = np.zeros(count, dtype=np.int64)
        for i in range(n):
            z_re += s_re[i] * y_re[i:i + count] + s_im[i] * y_im[i:i + count]
            z_im += s_re[i] * y_im[i:i + count] - s_im[i] * y_re[i:i + count]
        re, s1 = self.fmt.cvt(z_re)
        im, s2 = self.fmt.cvt(z_im)
        x, s3 = self.fmt.scale((re, im), self.inv_es)
        return x, s1 | s2 | s3

    def lag_sums(self, rho):
        """D_d(q) at columns c = 0 .. count-1 (q = R0 + c), from rho at positions q - m.

        rho[j] is at position R0 - (N-1) + j. Returns re, im of shape (N, count)
        with sigma2 added on lag 0, and the saturation flags per (d, c).
        """
        fmt, n = self.fmt, self.n
        count = len(rho) - (n - 1)
        acc_re = np.zeros((n, count))
        acc_im = np.zeros((n, count))
        saturated = np.zeros((n, count), dtype=bool)
        for m in range(n):
            lags = np.arange(n - m)
            r = rho[n - 1 - m:n - 1 - m + count][None, :]
            p_re, s1 = fmt.mul(r, self.lag[0][lags, m][:, None])
            p_im, s2 = fmt.mul(r, self.lag[1][lags, m][:, None])
            acc_re[lags], s3 = fmt.add(acc_re[lags], p_re)
            acc_im[lags], s4 = fmt.add(acc_im[lags], p_im)
            saturated[lags] |= s1 | s2 | s3 | s4
        acc_re[0], s5 = fmt.add(acc_re[0], self.sigma2)
        saturated[0] |= s5
        return acc_re, acc_im, saturated

    def load(self, lag_re, lag_im, y_re, y_im, cells):
        """Lower triangles of the bordered matrices of cells 0 .. cells-1 (columns of D)."""
        n = self.n
        size = n + 2
        b_re = np.zeros((cells, size, size))
        b_im = np.zeros((cells, size, size))
        c = np.arange(cells)
        for i in range(n):
            for k in range(i + 1):
                b_re[:, i, k] = lag_re[i - k, c + k]
                b_im[:, i, k] = -lag_im[i - k, c + k]
        b_re[:, n, :n] = self.border[0]
        b_im[:, n, :n] = self.border[1]
        window = np.arange(n)[None, :] + c[:, None]
        b_re[:, n + 1, :n] = self.fmt.cvt(y_re[window])[0]
        b_im[:, n + 1, :n] = self.fmt.cvt(-y_im[window])[0]
        return b_re, b_im

    def eliminate(self, b_re, b_im):
        """Bordered LDL^H elimination of N pivots. Returns q, g, clamped and saturated per cell."""
        fmt, n = self.fmt, self.n
        size = n + 2
        cells = b_re.shape[0]
        clamped = np.zeros(cells, dtype=bool)
        saturated = np.zeros(cells, dtype=bool)
        for j in range(n):
            pivot = b_re[:, j, j]
            clamped |= pivot < self.sigma2 / 2
            pivot = np.where(pivot < self.sigma2, self.sigma2, pivot)
            r, s_r = fmt.recip(pivot)

            col_re = b_re[:, j + 1:, j]
            col_im = b_im[:, j + 1:, j]
            (l_re, l_im), s_l = fmt.scale((col_re, col_im), r[:, None])

            i, k = lower_pairs(size - j - 1)
            (t_re, t_im), s_t = fmt.cmulc((l_re[:, i], l_im[:, i]), (col_re[:, k], col_im[:, k]))
            rows, cols = i + j + 1, k + j + 1
            new_re, s_re = fmt.sub(b_re[:, rows, cols], t_re)
            new_im, s_im = fmt.sub(b_im[:, rows, cols], t_im)
            diagonal = i == k
            new_im[:, diagonal] = 0.0
            s_im[:, diagonal] = False
            b_re[:, rows, cols] = new_re
            b_im[:, rows, cols] = new_im
            saturated |= s_r | s_l.any(axis=1) | (s_t | s_re | s_im).any(axis=1)
        q = -b_re[:, n, n] + 0.0
        g = (-b_re[:, n + 1, n] + 0.0, b_im[:, n + 1, n])
        return q, g, clamped, saturated

    def run(self, samples, m, n_rec, r0, cells, stages, every_stage=False):
        """Process one record. Returns the output words, their flags and the counts.

        With every_stage, records[k] holds the output that K = k would give; the
        counts are those of K = stages.
        """
        fmt, n = self.fmt, self.n
        ext = cells + 2 * (n - 1)
        batches = -(-cells // BATCH)
        span = BATCH * batches + n - 1
        y_re, y_im = zero_filled(samples, m, n_rec, r0 - (n - 1), max(ext, span + n - 1) + n - 1)
        window = slice(n - 1, n - 1 + cells)
        sats = 0
        clamps = 0

        # Stage 0
        x, s_mf = self.matched_filter(y_re, y_im, ext)
        sats += int(np.count_nonzero(s_mf))
        rho, s_rho = self.power(x)
        x = (x[0][window], x[1][window])

        records = []
        for stage in range(0, stages + 1):
            if stage > 0:
                # Lag sums over every batch's columns, rho zero past the extended window
                rho_read = np.zeros(span + n - 1)
                rho_read[:ext] = rho
                lag_re, lag_im, s_lag = self.lag_sums(rho_read)
                sats += sum(saturated_columns(s_lag, cells))

                b_re, b_im = self.load(lag_re, lag_im, y_re[n - 1:], y_im[n - 1:], cells)
                q, g, clamped, s_solve = self.eliminate(b_re, b_im)
                clamps += int(np.count_nonzero(clamped))
                sats += int(np.count_nonzero(s_solve))
                if self.gc:
                    r, s_q = fmt.recip(q)
                    x, s_x = fmt.scale(g, r)
                    s_est = s_q | s_x
                else:
                    x, s_est = fmt.scale(g, rho[window])
            else:
                s_est = s_rho[window] if stages > 0 else np.zeros(cells, dtype=bool)

            o, s_o = fmt.scale(x, self.sqrt_es)
            if stage == stages or every_stage:
                out_re, c_re = to_fixed(o[0])
                out_im, c_im = to_fixed(o[1])
                records.append((out_re, out_im, c_re | c_im))

            if stage == 0 and stages > 0:
                # rho_0 outside the window belongs to no cell estimate
                outside = s_rho.copy()
                outside[window] = False
                sats += int(np.count_nonzero(outside))
            if stage < stages:
                if stage > 0:
                    rho_cells, s_rho_cells = self.power(x)
                    rho = rho.copy()
                    rho[window] = rho_cells
                    s_est = s_est | s_rho_cells
            else:
                s_est = s_est | s_o
            sats += int(np.count_nonzero(s_est))

        out_re, out_im, flags = records[-1]
        return {
            "re": out_re,
            "im": out_im,
            "sat": flags,
            "clamps": clamps,
            "sats": sats,
            "records": records,
        }
