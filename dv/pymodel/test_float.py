"""Self-tests of the float64 model at small sizes."""
import math

import numpy as np
import pytest

import fbk_float as ff

DT = 0.5e-6


def noise(rng, size):
    return rng.standard_normal(size) + 1j * rng.standard_normal(size)


def chirp(samples, u=1):
    return ff.raised_cosine_chirp(samples, DT, 0.4 / DT, samples * DT / 4, u)


def mf_reference(kept, alpha, m, n_rec):
    y = np.zeros(n_rec - m, dtype=complex)
    count = min(len(kept), n_rec)
    y[:max(count - m, 0)] = kept[m:count]
    return y


# Equations 19 and 20
@pytest.mark.parametrize("n, length", [(32, 8), (48, 13), (64, 64)])
def test_fast_equals_circulant(n, length):
    rng = np.random.default_rng(n)
    y, alpha = noise(rng, n), noise(rng, length)
    assert np.allclose(ff.fast_mf(y, alpha), ff.circulant_mf(y, alpha), atol=1e-10)


def test_circulant_is_correlation():
    rng = np.random.default_rng(1)
    y, alpha = noise(rng, 40), noise(rng, 9)
    z = ff.circulant_mf(y, alpha)
    for i in (0, 17, 39):
        expect = sum(np.conj(alpha[k]) * y[(i + k) % 40] for k in range(9)) / math.sqrt(ff.energy(alpha))
        assert abs(z[i] - expect) < 1e-12


# Engine formulation against the explicit circulant MF
MF_CONFIGS = [
    # nfft, n_rec, m, l_u, kept
    (32, 30, 8, 8, 30),
    (32, 32, 0, 9, 32),
    (64, 60, 12, 12, 60),
    (64, 64, 16, 16, 64),
    (64, 50, 10, 10, 37),
    (64, 56, 20, 29, 56),
    (32, 20, 4, 17, 20),
]


@pytest.mark.parametrize("nfft, n_rec, m, l_u, kept", MF_CONFIGS)
def test_engine_mf_equals_circulant(nfft, n_rec, m, l_u, kept):
    assert ff.limits_hold(nfft, 1, l_u, m, n_rec, False)
    rng = np.random.default_rng(nfft + n_rec + m + l_u)
    samples, alpha = noise(rng, kept), noise(rng, l_u)
    record = ff.build_record(samples, m, n_rec, nfft, 1, l_u, False)
    z = ff.engine_filter(record, alpha, nfft, 1, m, n_rec, False)
    expect = ff.circulant_mf(mf_reference(samples, alpha, m, n_rec), alpha)
    assert len(z) == n_rec - m
    assert np.max(np.abs(z - expect)) < 1e-10


def test_mf_without_fill_differs():
    rng = np.random.default_rng(5)
    nfft, n_rec, m, l_u = 64, 60, 12, 12
    samples, alpha = noise(rng, n_rec), noise(rng, l_u)
    record = np.zeros(nfft, dtype=complex)
    record[m:n_rec] = samples[m:n_rec]
    z = ff.engine_filter(record, alpha, nfft, 1, m, n_rec, False)
    expect = ff.circulant_mf(mf_reference(samples, alpha, m, n_rec), alpha)
    assert np.allclose(z[:n_rec - m - l_u + 1], expect[:n_rec - m - l_u + 1])
    assert np.max(np.abs(z - expect)) > 0.1


def test_fill_past_its_limit_breaks_the_circulant():
    nfft, n_rec, m, l_u = 64, 60, 4, 12
    assert not ff.limits_hold(nfft, 1, l_u, m, n_rec, False)
    rng = np.random.default_rng(6)
    samples, alpha = noise(rng, n_rec), noise(rng, l_u)
    record = ff.build_record(samples, m, n_rec, nfft, 1, l_u, False)
    z = ff.engine_filter(record, alpha, nfft, 1, m, n_rec, False)
    expect = ff.circulant_mf(mf_reference(samples, alpha, m, n_rec), alpha)
    assert np.max(np.abs(z - expect)) > 0.1


@pytest.mark.parametrize("nfft, u, l_u, m, n_rec, zmf, holds", [
    (256, 1, 80, 80, 500, False, False),
    (512, 1, 80, 80, 500, False, True),
    (256, 1, 80, 177, 256, False, True),
    (256, 1, 80, 178, 256, False, False),
    (256, 1, 80, 0, 256, False, True),
    (256, 1, 80, 0, 255, False, False),
    (256, 8, 640, 80, 240, False, True),
    (256, 8, 640, 80, 240, True, True),
    (256, 1, 80, 10, 250, True, False),
    (4096, 8, 640, 1025, 2000, False, False),
])
def test_commit_limits(nfft, u, l_u, m, n_rec, zmf, holds):
    assert ff.limits_hold(nfft, u, l_u, m, n_rec, zmf) == holds


@pytest.mark.parametrize("nfft, n_rec, m, u, l_u", [
    (32, 30, 8, 2, 16),
    (32, 32, 0, 4, 29),
    (32, 28, 6, 8, 48),
    (64, 60, 10, 2, 21),
    (32, 24, 4, 8, 8),
])
def test_engine_umf_equals_circulant(nfft, n_rec, m, u, l_u):
    assert ff.limits_hold(nfft, u, l_u, m, n_rec, False)
    rng = np.random.default_rng(nfft * u + l_u)
    samples, alpha_u = noise(rng, n_rec), noise(rng, l_u)
    record = ff.build_record(samples, m, n_rec, nfft, u, l_u, False)
    z = ff.engine_filter(record, alpha_u, nfft, u, m, n_rec, False)
    expect = ff.umf(mf_reference(samples, alpha_u, m, n_rec), alpha_u, u)
    assert len(z) == u * (n_rec - m)
    assert np.max(np.abs(z - expect)) < 1e-10


def test_umf_of_decimated_replica_is_mf():
    rng = np.random.default_rng(8)
    u, samples = 4, 12
    alpha_u = chirp(samples, u)
    y = noise(rng, 40)
    z_u = ff.umf(y, alpha_u, u)
    z = ff.circulant_mf(y, alpha_u[::u])
    scale = math.sqrt(u * ff.energy(alpha_u[::u]) / ff.energy(alpha_u))
    assert np.allclose(z_u[::u], z * scale, atol=1e-10)


# ZMF against equation 21
@pytest.mark.parametrize("nfft, n_rec, m, l_u", [(32, 30, 8, 9), (64, 64, 16, 12), (64, 50, 6, 20)])
def test_engine_zmf_equals_padded_21(nfft, n_rec, m, l_u):
    assert ff.limits_hold(nfft, 1, l_u, m, n_rec, True)
    rng = np.random.default_rng(nfft + l_u)
    samples, alpha = noise(rng, n_rec), noise(rng, l_u)
    record = ff.build_record(samples, m, n_rec, nfft, 1, l_u, True)
    z = ff.engine_filter(record, alpha, nfft, 1, m, n_rec, True)
    y = samples[m:n_rec]
    assert len(z) == n_rec
    assert np.max(np.abs(z - ff.zmf(y, alpha, m, nfft)[:n_rec])) < 1e-10
    if l_u - 1 <= m:
        assert np.max(np.abs(z - ff.zmf(y, alpha, m))) < 1e-10


# Noise power, equation 58: every row of the normalized filter has unit norm
@pytest.mark.parametrize("nfft, n_rec, m, l_u", [(32, 30, 8, 8), (64, 64, 0, 20), (64, 50, 10, 10)])
def test_mf_rows_unit_norm(nfft, n_rec, m, l_u):
    alpha = noise(np.random.default_rng(l_u), l_u)
    rows = ff.engine_rows(alpha, nfft, 1, m, n_rec, False)
    assert np.allclose(np.sum(np.abs(rows) ** 2, axis=1), 1.0, atol=1e-12)


def test_umf_rows_unit_norm_per_range_bin():
    nfft, n_rec, m, u, l_u = 32, 30, 6, 4, 25
    alpha_u = noise(np.random.default_rng(3), l_u)
    norms = np.sum(np.abs(ff.engine_rows(alpha_u, nfft, u, m, n_rec, False)) ** 2, axis=1)
    assert np.allclose(norms.reshape(-1, u).mean(axis=1), 1.0, atol=1e-12)
    expect = [u / ff.energy(alpha_u) * ff.energy(alpha_u[(-i) % u::u]) for i in range(u)]
    assert np.allclose(norms.reshape(-1, u), np.array(expect)[None, :], atol=1e-12)


def test_zmf_central_rows_unit_norm():
    nfft, n_rec, m, l_u = 64, 56, 12, 10
    alpha = noise(np.random.default_rng(4), l_u)
    norms = np.sum(np.abs(ff.engine_rows(alpha, nfft, 1, m, n_rec, True)) ** 2, axis=1)
    assert np.allclose(norms[m:n_rec - l_u + 1], 1.0, atol=1e-12)
    assert np.all(norms[:m] < 1 - 1e-3)


def test_mf_noise_power_monte_carlo():
    nfft, n_rec, m, l_u, records = 64, 60, 12, 12, 4000
    rng = np.random.default_rng(9)
    alpha = chirp(l_u)
    rows = ff.engine_rows(alpha, nfft, 1, m, n_rec, False)
    y = noise(rng, (n_rec - m, records)) / math.sqrt(2)
    power = np.mean(np.abs(rows @ y) ** 2)
    assert abs(power - 1) < 5 * math.sqrt(2 / (records * (n_rec - m)))


# Appendix B, properties 1 to 3
@pytest.mark.parametrize("n", [32, 64])
def test_real_to_complex_properties(n):
    rng = np.random.default_rng(n)
    y_real = rng.standard_normal(2 * n)
    y = ff.real_to_complex(y_real)
    assert np.allclose(y.real, y_real[::2], atol=1e-12)
    assert np.allclose(ff.complex_to_real(y), y_real, atol=1e-12)
    assert abs(ff.energy(y) - float(y_real @ y_real)) < 1e-9
    other = rng.standard_normal(2 * n)
    assert np.allclose(ff.real_to_complex(2 * y_real - 3 * other), 2 * y - 3 * ff.real_to_complex(other))
    assert np.allclose(ff.analytic_decimated(y_real), y, atol=1e-12)


def test_complex_to_real_is_onto():
    rng = np.random.default_rng(2)
    y = noise(rng, 32)
    assert np.allclose(ff.real_to_complex(ff.complex_to_real(y)), y, atol=1e-12)


def test_textbook_hilbert_loses_dc_and_nyquist():
    n = 32
    dc = np.ones(2 * n)
    nyquist = (-1.0) ** np.arange(2 * n)
    for tone in (dc, nyquist):
        assert abs(ff.energy(ff.analytic_decimated(tone)) - 2 * n) < 1e-9
        assert abs(ff.energy(ff.analytic_decimated(tone, textbook=True)) - n) < 1e-9
    assert np.allclose(ff.analytic_decimated(dc, True), ff.analytic_decimated(nyquist, True))
    assert not np.allclose(ff.analytic_decimated(dc), ff.analytic_decimated(nyquist))


# Gain and resolution, equations 26, 29, 30 and Appendix D
def test_gain_resolution_central_bins():
    n, m = 64, 12
    a = chirp(m)
    rows = ff.response_rows(a * 1000, a, n, m)
    gain, resolution = ff.gain_resolution(rows)
    figures = ff.waveform_figures(a, DT, n - m)
    central = slice(0, n - 2 * m + 1)
    assert np.allclose(gain[central], ff.energy(a))
    assert np.allclose(gain[central], figures["gain"])
    assert np.allclose(resolution[central], figures["resolution"])
    assert abs(figures["resolution"] - figures["resolution_spectrum"]) < 1e-9
    assert np.all(gain[n - 2 * m + 2:] < figures["gain"])


@pytest.mark.parametrize("u", [1, 4])
def test_engine_rows_match_response_rows(u):
    nfft, n, m = 64, 60, 12
    a = chirp(m)
    alpha_u = chirp(m, u) * 1000
    matrix, _ = ff.received_matrix(a, n, m)
    engine = ff.engine_rows(alpha_u, nfft, u, m, n, False)
    w_engine = engine @ matrix
    w_model = ff.response_rows(alpha_u, a, n, m, u)
    assert np.allclose(w_engine, w_model, atol=1e-10)


def test_tutorial_waveform():
    a = ff.raised_cosine_chirp(80, DT, 1.0e6, 10e-6)
    figures = ff.waveform_figures(a, DT, 420)
    assert abs(figures["t_e"] - 27.5e-6) < 1e-12
    assert abs(10 * math.log10(figures["gain"]) - 17.4) < 0.05
    assert abs(figures["b_e"] - 0.746e6) < 0.002e6
    assert abs(figures["range_resolution"] - 201) < 1
    assert abs(ff.peak_sidelobe_db(np.fft.fftshift(figures["rho"])) - 15.2) < 0.1
    assert abs(ff.sweep_for_bandwidth(80, DT, 10e-6, 0.746e6) - 1.0e6) < 1e3


# Output format and framing
def test_output_rounding_and_saturation():
    re, im, sat = ff.to_output(np.array([1.5 / 256 - 2.5j / 256, 2.0 ** 24 + 0j, -(2.0 ** 23) - 1j]))
    assert list(re) == [2, ff.OUT_MAX, -(2 ** 31)]
    assert list(im) == [-2, 0, -256]
    assert list(sat) == [False, True, False]


def test_frame_pris():
    tuser = [1, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0, 1, 1]
    tlast = [0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1, 0, 1]
    samples = np.arange(13, dtype=complex).reshape(-1, 1)
    pris = ff.frame_pris(tuser, tlast, samples, 3)
    assert [p[:, 0].real.tolist() for p in pris] == [[0, 1, 2], [4, 5, 6], [9, 10], [11], [12]]


# Real-mode record and the blind-range gain
def test_convert_record_is_appendix_b():
    rng = np.random.default_rng(12)
    words = noise(rng, 32)
    y = ff.convert_record(words)
    assert np.allclose(y.real, words.real, atol=1e-12)
    assert np.allclose(ff.complex_to_real(y), ff.interleave(words), atol=1e-12)


@pytest.mark.parametrize("u", [1, 2])
def test_zmf_rows_match_engine(u):
    nfft, n, m = 64, 60, 12
    a = chirp(m)
    alpha_u = chirp(m, u)
    matrix, _ = ff.received_matrix(a, n, m)
    engine = ff.engine_rows(alpha_u, nfft, u, m, n, True) @ matrix
    rows, _ = ff.zmf_response_rows(alpha_u, a, n, m, u, u * (m + 1))
    assert np.allclose(rows, engine[:u * (m + 1)], atol=1e-10)


def test_gain_table_restores_central_gain():
    n, m, u = 64, 12, 2
    a, alpha_u = chirp(m), chirp(m, u)
    table = ff.gain_table(alpha_u, a, n, m, u)
    blind, central, _ = ff.zmf_gains(alpha_u, a, n, m, u)
    fits = table < ff.GAIN_MAX
    corrected = blind[fits] * (table[fits] / 4096.0) ** 2 / np.tile(central, m)[fits]
    assert fits.sum() > m
    assert np.allclose(corrected, 1, atol=1e-3)
    assert np.all(blind[~fits] < np.tile(central, m)[~fits] / 255)
