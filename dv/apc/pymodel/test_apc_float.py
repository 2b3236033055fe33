"""Self-tests of the float64 model of the adaptive engine."""
import math
import os
import sys

import numpy as np
import pytest

import apc_float as af

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "pymodel"))
import fbk_float as ff  # noqa: E402


# Boxcar of four taps, a single sample of 4 at t0, sigma2 = 1. Then x_0 = 1 on
# t0-3 .. t0, so rho(t0 + n) = 1 for n = -3 .. 0 and A(t0)[i][j] = 4 - max(i, j) + [i = j].
HAND_A = np.array([[5, 3, 2, 1],
                   [3, 4, 2, 1],
                   [2, 2, 3, 1],
                   [1, 1, 1, 2]], dtype=float)
HAND_INVERSE = np.array([[13, -8, -3, -1],
                         [-8, 18, -6, -2],
                         [-3, -6, 19, -5],
                         [-1, -2, -5, 21]], dtype=float) / 34
HAND_MMSE = 2 / 17
HAND_GC = 4 / 21


def test_hand_matrix():
    taps = np.ones(4)
    rho_span = np.array([1, 1, 1, 1, 0, 0, 0], dtype=float)
    a = af.explicit_matrix(taps, rho_span, 1.0)
    assert np.array_equal(a.real, HAND_A) and not a.imag.any()
    assert np.allclose(HAND_A @ HAND_INVERSE, np.eye(4), atol=1e-15)
    y = np.array([4, 0, 0, 0])
    assert math.isclose(taps @ HAND_INVERSE @ y, 2 / 17)
    assert math.isclose(taps @ HAND_INVERSE @ taps, 21 / 34)


@pytest.mark.parametrize("alpha_half", [0, 1])
@pytest.mark.parametrize("gc, expect", [(0, HAND_MMSE), (1, HAND_GC)])
def test_hand_estimate(alpha_half, gc, expect):
    t0, r0, cells = 20, 18, 5
    samples = np.zeros(40, dtype=complex)
    samples[t0] = 4
    records = af.apc(np.ones(4), samples, 0, 40, r0, cells, 1, alpha_half, gc, 1.0)
    assert np.allclose(records[0][:4], [2, 2, 2, 0])
    assert math.isclose(records[1][t0 - r0].real, expect * 2, rel_tol=1e-12)
    assert abs(records[1][t0 - r0].imag) < 1e-15


def test_matrix_is_lag_sums():
    rng = np.random.default_rng(2)
    n = 8
    taps = af.phase_code(n, rng)
    rho_span = rng.random(2 * n - 1)
    a = af.explicit_matrix(taps, rho_span, 3.0)
    for i in range(n):
        for d in range(n - i):
            # D_d(l + i) with rho(l + i - m) at index i - m + n - 1
            lag = sum(rho_span[i - m + n - 1] * taps[m] * np.conj(taps[m + d]) for m in range(n - d))
            assert np.isclose(a[i, i + d], lag + (3.0 if d == 0 else 0), rtol=1e-12)


@pytest.mark.parametrize("n", [16, 32])
@pytest.mark.parametrize("alpha_half, gc", [(0, 0), (0, 1), (1, 0), (1, 1)])
def test_noise_free_target_recovered(n, alpha_half, gc):
    taps = af.lfm(n)
    r0, cells, cell = 30, 60, 55
    amplitude = 0.3 * np.exp(0.7j)
    samples = np.zeros(r0 + cells + n, dtype=complex)
    samples[cell:cell + n] = amplitude * taps
    records = af.apc(taps, samples, 0, len(samples), r0, cells, 2, alpha_half, gc, 1e-2)
    scale = math.sqrt(af.energy(taps))
    final = records[2] / scale
    assert abs(final[cell - r0] - amplitude) < 1e-3 * abs(amplitude)
    others = np.delete(final, cell - r0)
    assert np.max(np.abs(others)) < 1e-3 * abs(amplitude)
    mf_sidelobes = np.delete(records[0] / scale, cell - r0)
    assert np.max(np.abs(mf_sidelobes)) > 0.05 * abs(amplitude)


@pytest.mark.parametrize("n, m, r0, cells, n_rec", [(4, 6, 2, 50, 49), (16, 20, 10, 70, 90), (32, 0, 0, 64, 80)])
def test_stage0_equals_dpc_mf(n, m, r0, cells, n_rec):
    rng = np.random.default_rng(n + m)
    taps = af.phase_code(n, rng)
    samples = af.quantize(af.noise(rng, n_rec, 300.0))
    record = af.apc(taps, samples, m, n_rec, r0, cells, 0, 0, 0, 1.0)[0]
    dpc = ff.circulant_mf(samples[m:n_rec], taps)
    cell = np.arange(r0, r0 + cells)
    kept = (cell >= m) & (cell + n <= n_rec)
    assert kept.sum() >= 10
    assert np.max(np.abs(record[kept] - dpc[cell[kept] - m])) < 1e-9 * np.max(np.abs(dpc))
    # zero fill past n_rec against the DPC's repeated samples
    tail = (cell >= m) & (cell < n_rec) & ~kept
    assert np.all(np.abs(record[tail] - dpc[cell[tail] - m]) > 1e-6)


def test_stage0_keeps_noise_power():
    rng = np.random.default_rng(9)
    n, cells = 32, 1024
    taps = af.lfm(n)
    samples = af.noise(rng, cells + n, 4.0)
    record = af.apc(taps, samples, 0, len(samples), 0, cells, 0, 0, 0, 16.0)[0]
    ratio = np.mean(np.abs(record) ** 2) / np.mean(np.abs(samples) ** 2)
    assert abs(10 * math.log10(ratio)) < 0.5


def test_scene_levels():
    rng = np.random.default_rng(4)
    taps = af.lfm(16)
    noisy = af.noise(rng, 20000, 4.0)
    assert abs(np.mean(np.abs(noisy) ** 2) - 16) < 0.5
    samples = af.scene(taps, 200, [(50, 40)], 4.0, rng)
    echo = np.mean(np.abs(samples[50:66]) ** 2)
    assert abs(10 * math.log10(echo / 16) - 40) < 0.5
    assert np.all(samples.real == np.round(samples.real))
    full = af.scene(taps, 200, [(50, 90)], 4.0, rng)
    assert np.max(full.real) == af.SAMPLE_MAX or np.min(full.real) == af.SAMPLE_MIN
    assert np.max(full.real) <= af.SAMPLE_MAX and np.min(full.real) >= af.SAMPLE_MIN
