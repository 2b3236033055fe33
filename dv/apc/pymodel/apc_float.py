"""Float64 model of the adaptive pulse-compression engine."""
import math

import numpy as np

SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1
TAP_PEAK = 32000
BATCH = 32


def energy(taps):
    return float(np.vdot(taps, taps).real)


def quantize(x):
    """Round complex samples to 16-bit I and Q, clipping at full scale."""
    x = np.asarray(x, dtype=complex)
    re = np.clip(np.round(x.real), SAMPLE_MIN, SAMPLE_MAX)
    im = np.clip(np.round(x.imag), SAMPLE_MIN, SAMPLE_MAX)
    return re + 1j * im


# Waveforms
def lfm(n, peak=TAP_PEAK, sweep=1.0):
    """Quadratic phase over N samples, sweeping the given fraction of the sample rate."""
    i = np.arange(n)
    return quantize(peak * np.exp(1j * math.pi * sweep * i * i / n))


def phase_code(n, rng, peak=TAP_PEAK):
    return quantize(peak * np.exp(2j * math.pi * rng.random(n)))


# Scenes
def noise(rng, count, rms):
    """Complex white noise with E|n|^2 = rms^2, in LSB."""
    return (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * (rms / math.sqrt(2))


def echo_amplitude(taps, level_db, rms):
    """Reflectivity whose echo lies level_db above noise of the given rms, per sample."""
    per_sample = math.sqrt(energy(taps) / len(taps))
    return rms * 10 ** (level_db / 20) / per_sample


def scene(taps, n_rec, targets, rms, rng):
    """Quantized record of point targets (cell, level in dB above the noise per sample) in noise.

    Each target gets a random phase. The echo of a target at cell c starts at sample c.
    """
    n = len(taps)
    y = noise(rng, n_rec, rms)
    for cell, level_db in targets:
        a = echo_amplitude(taps, level_db, rms) * np.exp(2j * math.pi * rng.random())
        lo, hi = max(cell, 0), min(cell + n, n_rec)
        if lo < hi:
            y[lo:hi] += a * taps[lo - cell:hi - cell]
    return quantize(y)


# Record model
def zero_filled(samples, m, n_rec, first, count):
    """y[t] for t = first .. first + count - 1, zero outside M <= t < n_rec."""
    t = np.arange(first, first + count)
    kept = (t >= m) & (t < n_rec) & (t < len(samples))
    y = np.zeros(count, dtype=complex)
    y[kept] = np.asarray(samples, dtype=complex)[t[kept]]
    return y


def shifted_waveforms(taps):
    """Rows s_n for n = -(N-1) .. N-1, with s_n[i] = s[i - n]."""
    n = len(taps)
    rows = np.zeros((2 * n - 1, n), dtype=complex)
    for shift in range(-(n - 1), n):
        for i in range(n):
            if 0 <= i - shift < n:
                rows[shift + n - 1, i] = taps[i - shift]
    return rows


def power(x, alpha_half):
    return np.abs(x) if alpha_half else np.abs(x) ** 2


def apc(taps, samples, m, n_rec, r0, cells, stages, alpha_half, gc, sigma2):
    """Records x_k(l) sqrt(E_s) of the window's cells for k = 0 .. stages."""
    taps = np.asarray(taps, dtype=complex)
    n = len(taps)
    e_s = energy(taps)
    ext = cells + 2 * (n - 1)
    y = zero_filled(samples, m, n_rec, r0 - (n - 1), ext + n - 1)
    received = np.lib.stride_tricks.sliding_window_view(y, n)
    window = slice(n - 1, n - 1 + cells)

    x = received @ taps.conj() / e_s
    rho = power(x, alpha_half)
    x = x[window]
    records = [x * math.sqrt(e_s)]

    rows = shifted_waveforms(taps)
    outer = np.einsum("ni,nj->nij", rows, rows.conj())
    loading = sigma2 * np.eye(n)
    border = np.broadcast_to(taps, (cells, n))
    y_cells = received[window]
    for stage in range(1, stages + 1):
        weights = np.lib.stride_tricks.sliding_window_view(rho, 2 * n - 1)
        a = np.einsum("cn,nij->cij", weights, outer) + loading
        solved = np.linalg.solve(a, np.stack([border, y_cells], axis=-1))
        g = solved[..., 1] @ taps.conj()
        if gc:
            q = (solved[..., 0] @ taps.conj()).real
            x = g / q
        else:
            x = rho[window] * g
        records.append(x * math.sqrt(e_s))
        rho = rho.copy()
        rho[window] = power(x, alpha_half)
    return records


def explicit_matrix(taps, rho_span, sigma2):
    """A(l) from outer products, rho_span = rho(l + n) for n = -(N-1) .. N-1."""
    rows = shifted_waveforms(np.asarray(taps, dtype=complex))
    a = sigma2 * np.eye(len(taps), dtype=complex)
    for weight, row in zip(rho_span, rows):
        a += weight * np.outer(row, row.conj())
    return a
