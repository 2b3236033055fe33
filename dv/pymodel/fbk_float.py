"""Float64 model of the normalized matched filter and of the engine's formulation."""
import math

import numpy as np
import scipy.fft
import scipy.linalg

OUT_FRAC = 8
OUT_MIN = -(1 << 31)
OUT_MAX = (1 << 31) - 1
LIGHT_SPEED = 299_792_458.0


def energy(x):
    return float(np.vdot(x, x).real)


def pad(x, length):
    out = np.zeros(length, dtype=complex)
    out[:len(x)] = x
    return out


def wrap(x, length):
    """Zero-pad to length, or fold a longer sequence onto it as a circulant does."""
    out = np.zeros(length, dtype=complex)
    np.add.at(out, np.arange(len(x)) % length, x)
    return out


# Equation 19 by an explicit circulant matrix
def circulant_mf(y, alpha):
    y = np.asarray(y, dtype=complex)
    c = scipy.linalg.circulant(wrap(alpha, len(y)))
    return c.conj().T @ y / math.sqrt(energy(alpha))


# Equation 20: DFT, conjugate product, IDFT
def fast_mf(y, alpha):
    y = np.asarray(y, dtype=complex)
    s_alpha = scipy.fft.fft(wrap(alpha, len(y))).conj() / math.sqrt(energy(alpha))
    return scipy.fft.ifft(scipy.fft.fft(y) * s_alpha)


# Equation 21: M zeros in front, optionally more zeros behind
def zmf(y, alpha, m, length=None):
    y_z = np.concatenate([np.zeros(m, dtype=complex), np.asarray(y, dtype=complex)])
    if length is not None:
        y_z = pad(y_z, length)
    return circulant_mf(y_z, alpha)


def zero_insert(y, u):
    y_u = np.zeros(len(y) * u, dtype=complex)
    y_u[::u] = y
    return y_u


# Equation 22, read with C_u^H as in equation 19
def umf(y, alpha_u, u):
    y_u = zero_insert(np.asarray(y, dtype=complex), u)
    c = scipy.linalg.circulant(wrap(alpha_u, len(y_u)))
    return math.sqrt(u / energy(alpha_u)) * (c.conj().T @ y_u)


# Appendix B: real record of 2N samples to N complex samples and back
def real_to_complex(y_real):
    y_real = np.asarray(y_real, dtype=float)
    n = len(y_real) // 2
    s_real = scipy.fft.fft(y_real)
    s = s_real[:n].copy()
    s[0] = (s_real[0] + s_real[n]) / 2 + 1j * (s_real[0] - s_real[n]) / 2
    return scipy.fft.ifft(s)


def complex_to_real(y):
    y = np.asarray(y, dtype=complex)
    n = len(y)
    s = scipy.fft.fft(y)
    s_real = np.zeros(2 * n, dtype=complex)
    s_real[0] = s[0].real + s[0].imag
    s_real[1:n] = s[1:n]
    s_real[n] = s[0].real - s[0].imag
    s_real[n + 1:] = s[1:n][::-1].conj()
    return scipy.fft.ifft(s_real).real


def interleave(words):
    """Complex words x[2p] + j x[2p+1] back to the real samples x."""
    words = np.asarray(words, dtype=complex)
    out = np.zeros(2 * len(words))
    out[0::2] = words.real
    out[1::2] = words.imag
    return out


def convert_record(record):
    """Real-mode record of N_fft words to the N_fft converted complex samples."""
    return real_to_complex(interleave(record))


def hilbert_response(n, textbook=False):
    """Equation 48 for a record of 2n real samples."""
    h = np.zeros(2 * n, dtype=complex)
    h[1:n] = -1j
    h[n + 1:] = 1j
    if not textbook:
        h[0] = 1
        h[n] = -1
    return h


def analytic_decimated(y_real, textbook=False):
    y_real = np.asarray(y_real, dtype=float)
    n = len(y_real) // 2
    s_real = scipy.fft.fft(y_real)
    return scipy.fft.ifft(s_real * (1 + 1j * hilbert_response(n, textbook)))[::2]


# Received-signal model of equation 23 and Appendix C
def received_matrix(a, n, m):
    """Rows are sample times m..n-1, columns ranges i0..n-1 with i0 = m - len(a) + 1."""
    length = len(a)
    first = m - length + 1
    rows = np.arange(m, n)[:, None]
    cols = np.arange(first, n)[None, :]
    lag = rows - cols
    inside = (lag >= 0) & (lag < length)
    out = np.zeros(lag.shape, dtype=complex)
    out[inside] = np.asarray(a, dtype=complex)[lag[inside]]
    return out, first


def upsampled_rows(matrix, u):
    out = np.zeros((matrix.shape[0] * u, matrix.shape[1]), dtype=complex)
    out[::u] = matrix
    return out


# Equation 26: one row of W^H per output bin
EXPLICIT_MAX = 2048


def circulant_h_apply(alpha, columns):
    """C^H times every column, explicit up to EXPLICIT_MAX rows and by the DFT above."""
    size = columns.shape[0]
    if size <= EXPLICIT_MAX:
        return scipy.linalg.circulant(wrap(alpha, size)).conj().T @ columns
    spectrum = scipy.fft.fft(wrap(alpha, size)).conj()
    return scipy.fft.ifft(scipy.fft.fft(columns, axis=0) * spectrum[:, None], axis=0)


def response_rows(alpha, a, n, m, u=1):
    matrix, _ = received_matrix(a, n, m)
    if u == 1:
        return circulant_h_apply(alpha, matrix) / math.sqrt(energy(alpha))
    return math.sqrt(u / energy(alpha)) * circulant_h_apply(alpha, upsampled_rows(matrix, u))


# Equation 26 for the ZMF window: M blanked rows ahead of A, rows 0 .. count-1 only
def zmf_response_rows(alpha_u, a, n, m, u=1, count=None):
    matrix, first = received_matrix(a, n, m)
    blanked = np.vstack([np.zeros((m, matrix.shape[1]), dtype=complex), matrix])
    size = u * n
    count = size if count is None else count
    kernel = wrap(np.asarray(alpha_u, dtype=complex), size).conj()
    lags = (np.arange(size)[None, :] - np.arange(count)[:, None]) % size
    rows = kernel[lags] @ upsampled_rows(blanked, u)
    return math.sqrt(u / energy(alpha_u)) * rows, first


# Blind-range gain table: sqrt(g_central / g_i) per bin i < U*M, unsigned with 12 fractional bits
GAIN_FRAC = 12
GAIN_MAX = (1 << 16) - 1


def zmf_gains(alpha_u, a, n, m, u=1):
    """Equation 29 over bins 0 .. U*(M+1)-1, and the central gain of each sub-bin phase."""
    rows, _ = zmf_response_rows(alpha_u, a, n, m, u, u * (m + 1))
    gain = np.max(np.abs(rows) ** 2, axis=1)
    return gain[:u * m], gain[u * m:u * (m + 1)], rows


def gain_table(alpha_u, a, n, m, u=1):
    blind, central, _ = zmf_gains(alpha_u, a, n, m, u)
    reference = np.tile(central, m)
    table = np.full(u * m, GAIN_MAX, dtype=np.int64)
    live = blind > 0
    ideal = np.sqrt(reference[live] / blind[live]) * (1 << GAIN_FRAC)
    table[live] = np.minimum(np.floor(ideal + 0.5), GAIN_MAX).astype(np.int64)
    return table


# Equations 29 and 30, per row
def gain_resolution(rows):
    power = np.abs(rows) ** 2
    gain = power.max(axis=1)
    return gain, power.sum(axis=1) / gain


# Appendix D figures of a whole waveform
def waveform_figures(alpha, dt, length=None):
    alpha = np.asarray(alpha, dtype=complex)
    length = length or 2 * len(alpha)
    padded = pad(alpha, length)
    rho = circulant_mf(padded, padded)
    gain = abs(rho[0]) ** 2
    resolution = energy(rho) / gain
    spectrum = np.abs(scipy.fft.fft(padded)) ** 2
    resolution_spec = length * float(spectrum @ spectrum) / float(spectrum.sum()) ** 2
    peak = float(np.max(np.abs(alpha) ** 2))
    return {
        "rho": rho,
        "gain": gain,
        "resolution": resolution,
        "resolution_spectrum": resolution_spec,
        "t_e": energy(alpha) / peak * dt,
        "b_e": 1.0 / (dt * resolution_spec),
        "range_resolution": LIGHT_SPEED * dt / 2 * resolution,
    }


def mainlobe_edges(power, peak):
    left = peak
    while left > 0 and power[left - 1] < power[left]:
        left -= 1
    right = peak
    while right < len(power) - 1 and power[right + 1] < power[right]:
        right += 1
    return left, right


def peak_sidelobe_db(response, peak=None):
    """Highest sidelobe outside the mainlobe (out to its first minima), dB below the peak."""
    power = np.abs(np.asarray(response)) ** 2
    peak = int(np.argmax(power)) if peak is None else peak
    left, right = mainlobe_edges(power, peak)
    side = np.concatenate([power[:left], power[right + 1:]])
    return 10 * math.log10(power[peak] / side.max())


# Raised-cosine linear up-chirp, peak magnitude 1
def raised_cosine_chirp(samples, dt, sweep, roll, u=1):
    duration = samples * dt
    t = np.arange(samples * u) * (dt / u) + dt / 2
    envelope = np.ones_like(t)
    rise = t < roll
    fall = (t > duration - roll) & (t <= duration)
    envelope[rise] = 0.5 * (1 - np.cos(np.pi * t[rise] / roll))
    envelope[fall] = 0.5 * (1 - np.cos(np.pi * (duration - t[fall]) / roll))

    # Above U = 1 the last samples fall past the pulse end, because sample 0 sits at dt / 2
    envelope[t > duration] = 0
    phase = np.pi * sweep / duration * (t - duration / 2) ** 2
    return envelope * np.exp(1j * phase)


def sweep_for_bandwidth(samples, dt, roll, target, low=1e3, high=None):
    """Bisect the sweep so that the effective bandwidth of equation 57 meets target."""
    high = high or 1 / dt

    def b_e(sweep):
        return waveform_figures(raised_cosine_chirp(samples, dt, sweep, roll), dt)["b_e"]

    for _ in range(80):
        mid = (low + high) / 2
        if b_e(mid) < target:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def quantize(x, peak):
    """Complex samples scaled to a peak magnitude and rounded to 16-bit I and Q."""
    x = np.asarray(x, dtype=complex) * peak
    re = np.clip(np.round(x.real), -32768, 32767)
    im = np.clip(np.round(x.imag), -32768, 32767)
    return (re + 1j * im).astype(complex)


# Engine formulation
def fill_count(l_u, u):
    return -(-(l_u - 1) // u)


def fill_applies(m, n_rec, nfft, zmf_window):
    return not zmf_window and not (m == 0 and n_rec == nfft)


def limits_hold(nfft, u, l_u, m, n_rec, zmf_window):
    f = fill_count(l_u, u)
    if not 1 <= n_rec <= nfft or not 0 <= m < n_rec:
        return False
    if not 1 <= l_u <= u * nfft or u * m > 8192:
        return False
    if zmf_window:
        return n_rec + f <= nfft + m
    if m == 0 and n_rec == nfft:
        return True
    return n_rec + f <= nfft + m and f <= n_rec - m


def build_record(kept, m, n_rec, nfft, u, l_u, zmf_window):
    """Record r of one channel from the R <= n_rec samples kept from a PRI."""
    kept = np.asarray(kept, dtype=complex)
    r = np.zeros(nfft, dtype=complex)
    count = min(len(kept), n_rec)
    if count > m:
        r[m:count] = kept[m:count]
    if fill_applies(m, n_rec, nfft, zmf_window):
        period = n_rec - m
        for q in range(n_rec, n_rec + fill_count(l_u, u)):
            r[q % nfft] = r[q - period]
    return r


def window_bins(m, n_rec, u, zmf_window):
    return (0 if zmf_window else u * m), u * n_rec


def engine_spectrum(alpha_u, nfft, u):
    size = u * nfft
    return scipy.fft.fft(pad(alpha_u, size)).conj() * math.sqrt(u / energy(alpha_u))


def engine_filter(record, alpha_u, nfft, u, m, n_rec, zmf_window, spectrum=None):
    """z = IDFT(DFT(r) replicated U times * conj(DFT(alpha_u)) * sqrt(U/E_u)), then the window."""
    if spectrum is None:
        spectrum = engine_spectrum(alpha_u, nfft, u)
    y = scipy.fft.fft(np.asarray(record, dtype=complex))
    z = scipy.fft.ifft(np.tile(y, u) * spectrum)
    first, last = window_bins(m, n_rec, u, zmf_window)
    return z[first:last]


def engine_rows(alpha_u, nfft, u, m, n_rec, zmf_window):
    """Linear map from the kept samples m..n_rec-1 to the emitted bins."""
    l_u = len(alpha_u)
    spectrum = engine_spectrum(alpha_u, nfft, u)
    width = n_rec - m
    first, last = window_bins(m, n_rec, u, zmf_window)
    out = np.zeros((last - first, width), dtype=complex)
    for column in range(width):
        kept = np.zeros(n_rec, dtype=complex)
        kept[m + column] = 1
        record = build_record(kept, m, n_rec, nfft, u, l_u, zmf_window)
        out[:, column] = engine_filter(record, alpha_u, nfft, u, m, n_rec, zmf_window, spectrum)
    return out


def to_output(z):
    """z in input LSBs to the output words: times 2^8, rounded half up, clamped to 32 bits."""
    scaled = np.asarray(z, dtype=complex) * (1 << OUT_FRAC)
    re = np.floor(scaled.real + 0.5)
    im = np.floor(scaled.imag + 0.5)
    sat = (re < OUT_MIN) | (re > OUT_MAX) | (im < OUT_MIN) | (im > OUT_MAX)
    re = np.clip(re, OUT_MIN, OUT_MAX).astype(np.int64)
    im = np.clip(im, OUT_MIN, OUT_MAX).astype(np.int64)
    return re, im, sat


# Record framing of the input stream
def frame_pris(tuser, tlast, samples, n_rec):
    """Kept samples of every closed PRI, each an array of shape (R, channels).

    A PRI still open at the end of the stream is left out, because the engine only
    closes a PRI at its TLAST or at the next TUSER.
    """
    pris = []
    current = None
    for beat in range(len(tuser)):
        if tuser[beat]:
            if current is not None:
                pris.append(current)
            current = []
        if current is None:
            continue
        if len(current) < n_rec:
            current.append(samples[beat])
        if tlast[beat]:
            pris.append(current)
            current = None
    width = samples.shape[1] if len(samples) else 0
    return [np.array(p, dtype=complex).reshape(-1, width) for p in pris]
