#!/usr/bin/env python3
"""Write the test cases that check_case.py scores against the float model."""
import argparse
import os
import sys

import numpy as np

import fbk_float as ff

REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
DEFAULT_OUT = os.path.join(REPO, "dv", "tests", "cases")

CHANNELS = 8
DT = 0.5e-6
REPLICA_PEAK = 32000
TARGET_PEAK = 30000
NOISE_RMS = 4.0
PRI_CYCLES = 159_900

# Waveforms: samples, sweep in Hz, roll-in and roll-off in s
WAVEFORMS = {
    "tutorial": (80, 1.0e6, 10e-6),
    "flat": (80, 2.0e6, 0.0),
    "wideband": (81, 2.0e6, 0.0),
}


def waveform(name, u=1):
    samples, sweep, roll = WAVEFORMS[name]
    return ff.raised_cosine_chirp(samples, DT, sweep, roll, u)


def to16(x):
    x = np.asarray(x, dtype=complex)
    re = np.clip(np.round(x.real), -32768, 32767)
    im = np.clip(np.round(x.imag), -32768, 32767)
    return re + 1j * im


class Case:
    def __init__(self, name, seed, nfft, n_rec, m, wave, u=1, zmf=False, ch_mask=0xFF,
                 backpressure=0, real_mode=False):
        self.name = name
        self.real_mode = real_mode
        self.gain = None
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.nfft, self.n_rec, self.m, self.u, self.zmf = nfft, n_rec, m, u, zmf
        self.wave = wave
        self.pulse = waveform(wave)
        self.replica = ff.quantize(self.carrier(waveform(wave, u), u), REPLICA_PEAK)
        self.ch_mask = ch_mask
        self.backpressure = backpressure
        self.beats = []
        self.checks = [f"waveform {wave} {WAVEFORMS[wave][0]} {WAVEFORMS[wave][1]!r} "
                       f"{WAVEFORMS[wave][2]!r}"]
        assert ff.limits_hold(nfft, u, len(self.replica), m, n_rec, zmf), name

    def carrier(self, x, u=1):
        """In real mode the pulse sits at a quarter of the ADC rate, which is -1 per converted sample."""
        if not self.real_mode:
            return x
        return x * np.exp(1j * np.pi * np.arange(len(x)) / u)

    # Input pieces
    def noise(self, beats, rms=NOISE_RMS):
        return rms * (self.rng.standard_normal((beats, CHANNELS))
                      + 1j * self.rng.standard_normal((beats, CHANNELS)))

    def echo(self, beats, targets):
        """targets: one list of (range, amplitude) per channel."""
        out = np.zeros((beats, CHANNELS), dtype=complex)
        length = len(self.pulse)
        for channel, channel_targets in enumerate(targets):
            for start, amplitude in channel_targets:
                times = np.arange(max(start, 0), min(start + length, beats))
                out[times, channel] += amplitude * self.pulse[times - start]
        return out

    def real_echo(self, beats, targets):
        """Real ADC samples, two per beat, of the same targets on the carrier."""
        out = np.zeros((2 * beats, CHANNELS))
        samples = len(self.pulse)
        pulse = self.carrier(waveform(self.wave, 2), 2)
        for channel, channel_targets in enumerate(targets):
            for start, amplitude in channel_targets:
                times = np.arange(max(2 * start, 0), min(2 * (start + samples), 2 * beats))
                out[times, channel] += (amplitude * pulse[times - 2 * start]).real
        return out

    def real_noise(self, beats, rms=NOISE_RMS):
        return rms * self.rng.standard_normal((2 * beats, CHANNELS))

    @staticmethod
    def pack(real):
        return real[0::2] + 1j * real[1::2]

    def random_amplitude(self, magnitude):
        return magnitude * np.exp(2j * np.pi * self.rng.random())

    def pri(self, samples, end="tlast"):
        samples = to16(samples)
        for beat, row in enumerate(samples):
            last = end == "tlast" and beat == len(samples) - 1
            self.beats.append((int(beat == 0), int(last), row))

    def stray(self, row):
        self.beats.append((0, 0, to16(row)))

    # Output files
    def write(self, out, arguments):
        folder = os.path.join(out, self.name)
        os.makedirs(folder, exist_ok=True)
        num_pri = sum(b[0] for b in self.beats)
        config = [
            ("nfft_log2", self.nfft.bit_length() - 1),
            ("u_log2", self.u.bit_length() - 1),
            ("l_u", len(self.replica)),
            ("m", self.m),
            ("n_rec", self.n_rec),
            ("zmf", int(self.zmf)),
            ("ch_mask", self.ch_mask),
            ("pri_cycles", PRI_CYCLES),
            ("num_pri", num_pri),
            ("backpressure_pct", self.backpressure),
        ]
        if self.real_mode:
            config.append(("real_mode", 1))
        if self.gain is not None:
            config.append(("gain_table", 1))
            with open(os.path.join(folder, "gain.txt"), "w") as handle:
                handle.writelines(f"{int(g)}\n" for g in self.gain)
        with open(os.path.join(folder, "config.txt"), "w") as handle:
            handle.writelines(f"{key} {value}\n" for key, value in config)
        with open(os.path.join(folder, "replica.txt"), "w") as handle:
            handle.writelines(f"{int(x.real)} {int(x.imag)}\n" for x in self.replica)
        with open(os.path.join(folder, "input.txt"), "w") as handle:
            for tuser, tlast, row in self.beats:
                words = [str(tuser), str(tlast)]
                for x in row:
                    words += [str(int(x.real)), str(int(x.imag))]
                handle.write(" ".join(words) + "\n")
        with open(os.path.join(folder, "checks.txt"), "w") as handle:
            handle.writelines(line + "\n" for line in self.checks)
        with open(os.path.join(folder, "README"), "w") as handle:
            handle.write(f"Generated by dv/pymodel/gen_cases.py {arguments}, seed {self.seed}, "
                         f"do not edit.\n")


# Point targets that respond clear of the window edges and of each other
def clean_ranges(case):
    length = len(case.pulse)
    low = case.m + length - 1
    high = case.n_rec - length
    return low, high


def add_clean_pri(case, pri_index):
    low, high = clean_ranges(case)
    targets = []
    for channel in range(CHANNELS):
        start = int(case.rng.integers(low, high + 1))
        amplitude = case.random_amplitude(TARGET_PEAK)
        targets.append([(start, amplitude)])
        if case.ch_mask >> channel & 1:
            case.checks.append(f"target {pri_index} {channel} {start} "
                               f"{float(amplitude.real)!r} {float(amplitude.imag)!r}")
    case.pri(case.echo(case.n_rec, targets))


def scattered_targets(case, count, magnitudes):
    length = len(case.pulse)
    targets = []
    for _ in range(CHANNELS):
        starts = case.rng.integers(-length // 2, case.n_rec, count)
        targets.append([(int(s), case.random_amplitude(magnitudes[k % len(magnitudes)]))
                        for k, s in enumerate(starts)])
    return targets


# Cases
def tutorial_n500_m80_u1():
    case = Case("tutorial_n500_m80_u1", 101, 512, 500, 80, "tutorial")
    case.checks += ["accuracy case", "filter_rows"]
    beats = case.n_rec
    for _ in range(2):
        case.pri(case.noise(beats) + case.echo(beats, scattered_targets(case, 3, [TARGET_PEAK, 3000, 100])))
    add_clean_pri(case, 2)
    case.pri(case.noise(beats))
    return case


def noise_mf_u1():
    case = Case("noise_mf_u1", 202, 2048, 2048, 80, "flat")
    case.checks += ["noise", "accuracy info"]
    for _ in range(2):
        case.pri(case.noise(case.n_rec))
    return case


def accuracy_n256_u1():
    # Framing variants: short PRI, PRI past N_rec, PRI closed by the next TUSER, stray beat
    case = Case("accuracy_n256_u1", 303, 256, 240, 80, "tutorial", ch_mask=0xB5)
    case.checks += ["accuracy case"]
    magnitudes = [TARGET_PEAK, 1000, 30]
    for beats, end in [(240, "tlast"), (200, "tlast"), (260, "tlast"), (240, "open"), (240, "tlast")]:
        case.pri(case.noise(beats) + case.echo(beats, scattered_targets(case, 3, magnitudes)), end)
        if end == "tlast" and beats == 260:
            case.stray(case.noise(1)[0])
    add_clean_pri(case, 5)
    return case


def accuracy_n1024_u1():
    case = Case("accuracy_n1024_u1", 404, 1024, 1000, 80, "tutorial", backpressure=5)
    case.checks += ["accuracy case"]
    for _ in range(2):
        case.pri(case.noise(case.n_rec)
                 + case.echo(case.n_rec, scattered_targets(case, 4, [TARGET_PEAK, 300, 3])))
    add_clean_pri(case, 2)
    return case


def accuracy_n4096_u1():
    case = Case("accuracy_n4096_u1", 505, 4096, 4096, 0, "tutorial")
    case.checks += ["accuracy case"]
    case.pri(case.noise(case.n_rec)
             + case.echo(case.n_rec, scattered_targets(case, 5, [TARGET_PEAK, 1000, 10])))
    return case


def accuracy_mmax_u1():
    # M at its largest for the fill: N_rec - M = F, so the replica folds once onto the period
    case = Case("accuracy_mmax_u1", 606, 256, 256, 177, "tutorial")
    case.checks += ["accuracy case"]
    for _ in range(2):
        case.pri(case.noise(case.n_rec)
                 + case.echo(case.n_rec, scattered_targets(case, 3, [TARGET_PEAK, 100])))
    return case


def dc_nyquist_u1():
    # An odd-length replica, because every even-length symmetric chirp has a null at Nyquist
    case = Case("dc_nyquist_u1", 707, 512, 432, 0, "wideband")
    case.checks += ["accuracy record"]
    levels = np.array([32767, -32768j, 23170 + 23170j, -32768 - 32768j,
                       1000, 3000 - 2000j, -12345 + 54j, 20000 - 30000j])
    beats = np.arange(case.n_rec)[:, None]
    case.pri(np.repeat(levels[None, :], case.n_rec, axis=0))
    nyquist = np.clip(levels.real, -32767, 32767) + 1j * np.clip(levels.imag, -32767, 32767)
    case.pri((-1.0) ** beats * nyquist[None, :])
    both = (16000 - 3000j) + (-1.0) ** beats * (np.arange(CHANNELS) * 2000 + 1000j)[None, :]
    case.pri(both + case.noise(case.n_rec, 1.0))
    return case


# Accuracy at every size and U: a strong target in noise, noise at -20 dBFS and a weak target
FULL_SCALE = 32768
NOISE_20DBFS = FULL_SCALE / 10 / np.sqrt(2)
WEAK_PEAK = 100
WEAK_NOISE = 1.0

# M and N_rec per U, so that both the fill and the no-fill record are run
ACCURACY_FRAMES = {1: (80, -16), 2: (0, 0), 4: (40, -40), 8: (80, -10)}


def accuracy_case(nfft, u, seed):
    m, short = ACCURACY_FRAMES[u]
    ch_mask = 0x0F if u * nfft >= 8192 else 0xFF
    case = Case(f"accuracy_n{nfft}_u{u}_levels", seed, nfft, nfft + short, m, "tutorial", u=u,
                ch_mask=ch_mask)
    case.checks += ["accuracy record"]
    beats = case.n_rec
    case.pri(case.noise(beats) + case.echo(beats, scattered_targets(case, 3, [TARGET_PEAK, 1000, 10])))
    case.pri(case.noise(beats, NOISE_20DBFS))
    case.pri(case.noise(beats, WEAK_NOISE) + case.echo(beats, inside_targets(case, WEAK_PEAK)))
    return case


def inside_targets(case, magnitude):
    """One target per channel whose echo lies wholly on kept samples."""
    high = case.n_rec - len(case.pulse)
    return [[(int(case.rng.integers(case.m, high + 1)), case.random_amplitude(magnitude))]
            for _ in range(CHANNELS)]


def accuracy_sizes():
    cases = {}
    for size_log2 in range(8, 13):
        for u_log2 in range(4):
            if size_log2 + u_log2 <= 14:
                nfft, u = 1 << size_log2, 1 << u_log2
                seed = 1000 + 10 * size_log2 + u_log2
                cases[f"accuracy_n{nfft}_u{u}_levels"] = (lambda n=nfft, k=u, s=seed: accuracy_case(n, k, s))
    return cases


# Dynamic range: weak targets 90 dB below a full-scale one, each more than a pulse length from the rest
STRONG_PEAK = 32000
DYNAMIC_DB = 90.0


def dynamic_case(nfft, seed, pris=3):
    case = Case(f"dynamic_range_n{nfft}", seed, nfft, nfft, 0, "tutorial")
    length = len(case.pulse)
    weak = STRONG_PEAK * 10 ** (-DYNAMIC_DB / 20)
    case.checks += ["accuracy record"]
    spacing = length + 1
    slots = nfft // spacing
    count = min(slots - 1, 6)
    for pri in range(pris):
        targets = []
        for channel in range(CHANNELS):
            offset = int(case.rng.integers(0, nfft))
            picks = np.sort(case.rng.choice(slots, count + 1, replace=False))
            starts = [(offset + spacing * int(k)) % nfft for k in picks]
            strong = int(case.rng.integers(count + 1))
            channel_targets = []
            for k, start in enumerate(starts):
                if k == strong:
                    channel_targets.append((start, case.random_amplitude(STRONG_PEAK)))
                    continue
                amplitude = case.random_amplitude(weak)
                channel_targets.append((start, amplitude))
                case.checks.append(f"weak {pri} {channel} {start} {float(amplitude.real)!r} "
                                   f"{float(amplitude.imag)!r}")
            targets.append(channel_targets)
        case.pri(circular_echo(case, nfft, targets))
    return case


def circular_echo(case, beats, targets):
    """Echoes that run past the record end wrap to its start, as the circulant sees them."""
    wide = case.echo(2 * beats, targets)
    return wide[:beats] + wide[beats:]


def dynamic_sizes():
    return {f"dynamic_range_n{1 << k}": (lambda n=1 << k, s=2000 + k: dynamic_case(n, s))
            for k in range(8, 13)}


# Noise power in ZMF central bins and in UMF
def noise_zmf_u1():
    case = Case("noise_zmf_u1", 208, 2048, 2048, 80, "flat", zmf=True)
    case.checks += ["noise central", "accuracy info"]
    for _ in range(2):
        case.pri(case.noise(case.n_rec))
    return case


def noise_umf_u8():
    case = Case("noise_umf_u8", 209, 2048, 2048, 80, "flat", u=8)
    case.checks += ["noise", "accuracy info"]
    for _ in range(2):
        case.pri(case.noise(case.n_rec))
    return case


# The tutorial's example with the replica sampled at 8 times the rate
def tutorial_n500_m80_u8():
    case = Case("tutorial_n500_m80_u8", 108, 512, 500, 80, "tutorial", u=8)
    case.checks += ["accuracy case", "filter_rows"]
    beats = case.n_rec
    for _ in range(2):
        case.pri(case.noise(beats) + case.echo(beats, scattered_targets(case, 3, [TARGET_PEAK, 3000, 100])))
    add_clean_pri(case, 2)
    add_clean_pri(case, 3)
    return case


# Real mode
REAL_PEAK = 20000


def real_accuracy_n1024_u2():
    case = Case("real_accuracy_n1024_u2", 801, 1024, 1000, 80, "tutorial", u=2, real_mode=True)
    case.checks += ["accuracy record"]
    beats = case.n_rec
    targets = scattered_targets(case, 3, [REAL_PEAK, 1000, 10])
    case.pri(case.pack(case.real_noise(beats) + case.real_echo(beats, targets)))
    case.pri(case.pack(case.real_noise(beats, NOISE_20DBFS)))
    targets = inside_targets(case, WEAK_PEAK)
    case.pri(case.pack(case.real_noise(beats, WEAK_NOISE) + case.real_echo(beats, targets)))
    return case


EQUIVALENCE = dict(seed=802, nfft=512, n_rec=500, m=80, wave="tutorial", u=2)


def real_equivalence_n512_u2():
    e = EQUIVALENCE
    case = Case("real_equivalence_n512_u2", e["seed"], e["nfft"], e["n_rec"], e["m"], e["wave"],
                u=e["u"], real_mode=True)
    case.checks += ["accuracy record"]
    beats = case.n_rec
    for magnitudes in ([REAL_PEAK, 1000, 10], [REAL_PEAK // 4, 300]):
        targets = scattered_targets(case, 3, magnitudes)
        case.pri(case.pack(case.real_noise(beats) + case.real_echo(beats, targets)))
    return case


def real_equivalence_n512_u2_complex():
    """The converted records of the real case, rounded to 16 bits, in complex mode with M = 0."""
    e = EQUIVALENCE
    real = real_equivalence_n512_u2()
    case = Case("real_equivalence_n512_u2_complex", e["seed"], e["nfft"], e["nfft"], 0, e["wave"],
                u=e["u"])
    case.replica = real.replica
    case.checks += ["accuracy record"]
    length = len(real.replica)
    for pri in split_beats(real.beats):
        converted = np.zeros((e["nfft"], CHANNELS), dtype=complex)
        for channel in range(CHANNELS):
            record = ff.build_record(pri[:, channel], e["m"], e["n_rec"], e["nfft"], e["u"], length, False)
            converted[:, channel] = ff.convert_record(record)
        peak = max(np.abs(converted.real).max(), np.abs(converted.imag).max())
        assert peak < 32767.5, "converted record past 16 bits"
        case.pri(converted)
    return case


def split_beats(beats):
    pris = []
    for tuser, _, row in beats:
        if tuser:
            pris.append([])
        pris[-1].append(row)
    return [np.array(p) for p in pris]


# Blind-range gain of the ZMF window
def zmf_gain_n512_u2():
    case = Case("zmf_gain_n512_u2", 901, 512, 500, 80, "tutorial", u=2, zmf=True)
    u, m = case.u, case.m
    pulse_u = waveform(case.wave, u)
    case.gain = ff.gain_table(pulse_u, case.pulse, case.n_rec, m, u)
    blind, central, rows = ff.zmf_gains(pulse_u, case.pulse, case.n_rec, m, u)
    _, first = ff.received_matrix(case.pulse, case.n_rec, m)
    case.checks += ["accuracy record", "gain_table"]

    # Blind bins whose correction fits the table, one point target per record at the bin's best range
    usable = [i for i in range(u * m) if case.gain[i] < ff.GAIN_MAX and blind[i] >= central[i % u] / 64]
    picks = case.rng.choice(usable, 3 * CHANNELS, replace=False)
    beats = case.n_rec
    for pri in range(3):
        targets = []
        for channel in range(CHANNELS):
            index = int(picks[pri * CHANNELS + channel])
            start = first + int(np.argmax(np.abs(rows[index]) ** 2))
            amplitude = case.random_amplitude(TARGET_PEAK)
            targets.append([(start, amplitude)])
            case.checks.append(f"blind {pri} {channel} {index} {start} {float(amplitude.real)!r} "
                               f"{float(amplitude.imag)!r}")
        case.pri(case.echo(beats, targets))
    add_clean_pri(case, 3)
    return case


CASES = {
    "tutorial_n500_m80_u1": tutorial_n500_m80_u1,
    "noise_mf_u1": noise_mf_u1,
    "accuracy_n256_u1": accuracy_n256_u1,
    "accuracy_n1024_u1": accuracy_n1024_u1,
    "accuracy_n4096_u1": accuracy_n4096_u1,
    "accuracy_mmax_u1": accuracy_mmax_u1,
    "dc_nyquist_u1": dc_nyquist_u1,
    **accuracy_sizes(),
    **dynamic_sizes(),
    "noise_zmf_u1": noise_zmf_u1,
    "noise_umf_u8": noise_umf_u8,
    "tutorial_n500_m80_u8": tutorial_n500_m80_u8,
    "real_accuracy_n1024_u2": real_accuracy_n1024_u2,
    "real_equivalence_n512_u2": real_equivalence_n512_u2,
    "real_equivalence_n512_u2_complex": real_equivalence_n512_u2_complex,
    "zmf_gain_n512_u2": zmf_gain_n512_u2,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("names", nargs="*", help="cases to write, all when none")
    args = parser.parse_args(argv)
    names = args.names or list(CASES)
    unknown = [n for n in names if n not in CASES]
    if unknown:
        parser.error("unknown case: " + ", ".join(unknown))
    out = os.path.abspath(args.out)
    shown = os.path.relpath(out, REPO) if out.startswith(REPO + os.sep) else os.path.basename(out)
    for name in names:
        CASES[name]().write(out, f"--out {shown} {name}")
        print(f"wrote {os.path.join(shown, name)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
