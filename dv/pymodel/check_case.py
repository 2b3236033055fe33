#!/usr/bin/env python3
"""Score a dumped output stream of one case against the float model."""
import argparse
import math
import os
import sys

import numpy as np
import scipy.linalg

import fbk_float as ff

CHANNELS = 8
DT = 0.5e-6
CONFIG_KEYS = ("nfft_log2", "u_log2", "l_u", "m", "n_rec", "zmf", "ch_mask", "pri_cycles",
               "num_pri", "backpressure_pct")
EXPLICIT_MAX = 2048

# Targets of the requirements
ACCURACY_DB = 100.0
NOISE_DB = 0.05
PSL_DB = 0.1
GAIN_RES_REL = 0.01


class CaseError(Exception):
    pass


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print(f"{'PASS' if ok else 'FAIL'}  {text}")
        return ok


def read_lines(path):
    if not os.path.isfile(path):
        raise CaseError(f"missing file {path}")
    with open(path) as handle:
        return [(number, line.split()) for number, line in enumerate(handle, 1) if line.strip()]


def read_ints(path, width):
    rows = []
    for number, words in read_lines(path):
        try:
            values = [int(w) for w in words]
        except ValueError:
            raise CaseError(f"{path}:{number}: not an integer line") from None
        if len(values) != width:
            raise CaseError(f"{path}:{number}: expected {width} fields, found {len(values)}")
        rows.append(values)
    return np.array(rows, dtype=np.int64).reshape(-1, width)


def read_config(path):
    config = {}
    for number, words in read_lines(path):
        if len(words) != 2 or words[0] not in CONFIG_KEYS:
            raise CaseError(f"{path}:{number}: expected 'key value' with a known key")
        try:
            config[words[0]] = int(words[1], 0)
        except ValueError:
            raise CaseError(f"{path}:{number}: value is not an integer") from None
    missing = [k for k in CONFIG_KEYS if k not in config]
    if missing:
        raise CaseError(f"{path}: missing " + ", ".join(missing))
    return config


def read_checks(path):
    checks = {"targets": []}
    for number, words in read_lines(path):
        try:
            if words[0] == "waveform" and len(words) == 5:
                checks["waveform"] = (words[1], int(words[2]), float(words[3]), float(words[4]))
            elif words[0] in ("accuracy",) and len(words) == 2 and words[1] in ("case", "record", "info"):
                checks["accuracy"] = words[1]
            elif words[0] in ("noise", "filter_rows") and len(words) == 1:
                checks[words[0]] = True
            elif words[0] == "target" and len(words) == 6:
                checks["targets"].append((int(words[1]), int(words[2]), int(words[3]),
                                          complex(float(words[4]), float(words[5]))))
            else:
                raise ValueError
        except ValueError:
            raise CaseError(f"{path}:{number}: cannot parse check line") from None
    if "accuracy" not in checks:
        raise CaseError(f"{path}: no accuracy line")
    return checks


def complex_columns(array):
    return array[:, 0::2] + 1j * array[:, 1::2]


class Model:
    """Expected records of a case from its configuration, replica and input."""

    def __init__(self, folder):
        self.config = read_config(os.path.join(folder, "config.txt"))
        c = self.config
        self.nfft = 1 << c["nfft_log2"]
        self.u = 1 << c["u_log2"]
        self.m, self.n_rec, self.zmf = c["m"], c["n_rec"], bool(c["zmf"])
        self.channels = [ch for ch in range(CHANNELS) if c["ch_mask"] >> ch & 1]
        replica = read_ints(os.path.join(folder, "replica.txt"), 2)
        if len(replica) != c["l_u"]:
            raise CaseError(f"replica.txt holds {len(replica)} samples, l_u is {c['l_u']}")
        if np.any(replica < -32768) or np.any(replica > 32767):
            raise CaseError("replica sample outside 16 bits")
        self.alpha = complex_columns(replica)[:, 0]
        if not ff.limits_hold(self.nfft, self.u, len(self.alpha), self.m, self.n_rec, self.zmf):
            raise CaseError("configuration fails the COMMIT limits of the specification")
        if ff.energy(self.alpha) == 0:
            raise CaseError("replica has zero energy")
        beats = read_ints(os.path.join(folder, "input.txt"), 2 + 2 * CHANNELS)
        if np.any(beats[:, :2] < 0) or np.any(beats[:, :2] > 1):
            raise CaseError("input.txt: tuser and tlast must be 0 or 1")
        if np.any(beats[:, 2:] < -32768) or np.any(beats[:, 2:] > 32767):
            raise CaseError("input.txt: sample outside 16 bits")
        if int(beats[:, 0].sum()) != c["num_pri"]:
            raise CaseError(f"input.txt starts {int(beats[:, 0].sum())} PRIs, num_pri is {c['num_pri']}")
        self.pris = ff.frame_pris(beats[:, 0], beats[:, 1], complex_columns(beats[:, 2:]), self.n_rec)
        self.checks = read_checks(os.path.join(folder, "checks.txt"))
        self.first, self.last = ff.window_bins(self.m, self.n_rec, self.u, self.zmf)
        self.spectrum = ff.engine_spectrum(self.alpha, self.nfft, self.u)
        self.matrices = {}

    def kept(self, pri, channel):
        return self.pris[pri][:, channel]

    def engine(self, pri, channel):
        record = ff.build_record(self.kept(pri, channel), self.m, self.n_rec, self.nfft, self.u,
                                 len(self.alpha), self.zmf)
        return ff.engine_filter(record, self.alpha, self.nfft, self.u, self.m, self.n_rec,
                                self.zmf, self.spectrum)

    def y(self, pri, channel):
        """Input vector of equations 19 and 22: kept samples m..n_rec-1, zeros after a short PRI."""
        kept = self.kept(pri, channel)
        y = np.zeros(self.n_rec - self.m, dtype=complex)
        count = max(min(len(kept), self.n_rec) - self.m, 0)
        y[:count] = kept[self.m:self.m + count]
        return y

    def equation(self, pri, channel):
        """The tutorial's equation 19, 21 or 22, explicit where the matrix is small."""
        y = self.y(pri, channel)
        if self.zmf:
            y = ff.pad(np.concatenate([np.zeros(self.m, dtype=complex), y]), self.nfft)
        return self.correlate(y)[:self.last - self.first]

    def correlate(self, y):
        size = self.u * len(y)
        if size > EXPLICIT_MAX:
            return math.sqrt(self.u) * ff.fast_mf(ff.zero_insert(y, self.u), self.alpha)
        if size not in self.matrices:
            circulant = scipy.linalg.circulant(ff.wrap(self.alpha, size))
            self.matrices[size] = circulant.conj().T * math.sqrt(self.u / ff.energy(self.alpha))
        return self.matrices[size] @ ff.zero_insert(y, self.u)

    def records(self):
        for pri in range(len(self.pris)):
            for channel in self.channels:
                yield pri, channel


def read_dump(path):
    return read_ints(path, 6)


def model_dump(model, path):
    with open(path, "w") as handle:
        for pri, channel in model.records():
            re, im, sat = ff.to_output(model.engine(pri, channel))
            for k in range(len(re)):
                last = int(k == len(re) - 1)
                handle.write(f"{channel} {pri} {int(sat[k])} {last} {re[k]} {im[k]}\n")


def db(x):
    return 10 * math.log10(x) if x > 0 else -math.inf


def score(folder, dump_path, tally):
    model = Model(folder)
    width = model.last - model.first
    expected_records = len(model.pris) * len(model.channels)
    if expected_records == 0:
        raise CaseError("the input closes no PRI")
    print(f"case {os.path.basename(os.path.normpath(folder))}: N_fft {model.nfft}, U {model.u}, "
          f"L_u {len(model.alpha)}, M {model.m}, N_rec {model.n_rec}, "
          f"{'ZMF' if model.zmf else 'MF'}, {len(model.pris)} PRIs, "
          f"{expected_records} records of {width} bins")

    # Stream structure
    dump = read_dump(dump_path)
    if not tally.check(len(dump) == expected_records * width,
                       f"beat count {len(dump)}, expected {expected_records * width}"):
        return
    chan, seq, sat, last = dump[:, 0], dump[:, 1], dump[:, 2], dump[:, 3]
    values = (dump[:, 4] + 1j * dump[:, 5]) / (1 << ff.OUT_FRAC)
    expected_chan = np.repeat(np.tile(model.channels, len(model.pris)), width)
    expected_last = np.tile(np.arange(width) == width - 1, expected_records)
    first_seq = int(seq[0])
    expected_seq = (first_seq + np.repeat(np.arange(len(model.pris)), len(model.channels) * width)) % 65536
    in_range = (np.all((dump[:, 4] >= ff.OUT_MIN) & (dump[:, 4] <= ff.OUT_MAX))
                and np.all((dump[:, 5] >= ff.OUT_MIN) & (dump[:, 5] <= ff.OUT_MAX)))
    tally.check(np.array_equal(chan, expected_chan), "channel order by PRI, then enabled channel")
    tally.check(np.array_equal(seq, expected_seq), f"sequence numbers consecutive from {first_seq}")
    tally.check(np.array_equal(last.astype(bool), expected_last) and set(np.unique(last)) <= {0, 1},
                "TLAST on the last bin of every record only")
    tally.check(in_range and set(np.unique(sat)) <= {0, 1}, "output fields in range")

    # Values against the float model
    engine = np.concatenate([model.engine(p, c) for p, c in model.records()])
    reference = np.concatenate([model.equation(p, c) for p, c in model.records()])
    peak_power = float(np.max(np.abs(reference) ** 2))
    agreement = float(np.max(np.abs(engine - reference))) / math.sqrt(peak_power)
    tally.check(agreement < 1e-9, f"float engine formulation equals the tutorial's equation, "
                                  f"max difference {agreement:.1e} of the peak")
    _, _, expected_sat = ff.to_output(reference)
    tally.check(np.array_equal(sat.astype(bool), expected_sat),
                f"saturation flags, {int(sat.sum())} set, {int(expected_sat.sum())} expected")

    # A saturated bin is scored against the clamped float value
    limit_low, limit_high = ff.OUT_MIN / (1 << ff.OUT_FRAC), ff.OUT_MAX / (1 << ff.OUT_FRAC)
    clamped = (np.clip(reference.real, limit_low, limit_high)
               + 1j * np.clip(reference.imag, limit_low, limit_high))
    error = np.abs(values - clamped) ** 2
    print(f"  bins compared {len(values)}, max abs error {math.sqrt(error.max()):.3e} LSB, "
          f"strongest peak {math.sqrt(peak_power):.1f} LSB")
    error_db = db(error.mean()) - db(peak_power)
    worst_db = db(error.max()) - db(peak_power)
    floor_db = db(2.0 ** (-2 * ff.OUT_FRAC) / 6) - db(peak_power)
    print(f"  error power {error_db:.1f} dB, worst bin {worst_db:.1f} dB, relative to the strongest peak "
          f"(output rounding alone {floor_db:.1f} dB)")
    mode = model.checks.get("accuracy")
    if mode == "case":
        tally.check(error_db <= -ACCURACY_DB,
                    f"accuracy {-error_db:.1f} dB below the strongest peak, target {ACCURACY_DB:.0f} dB")
    elif mode == "info":
        print(f"  accuracy not scored, because the output rounding alone is at {floor_db:.1f} dB "
              f"against a target of -{ACCURACY_DB:.0f} dB")
    elif mode == "record":
        per_record = error.reshape(expected_records, width)
        peaks = np.abs(reference.reshape(expected_records, width)) ** 2
        margins = [math.inf if per_record[r].max() == 0 else db(peaks[r].max()) - db(per_record[r].mean())
                   for r in range(expected_records)]
        worst = int(np.argmin(margins))
        tally.check(min(margins) >= ACCURACY_DB,
                    f"accuracy per record, worst {margins[worst]:.1f} dB below its own peak "
                    f"(record {worst}), target {ACCURACY_DB:.0f} dB")

    if model.checks.get("noise"):
        noise_check(model, values, reference, tally)
    if "waveform" in model.checks:
        waveform_checks(model, values, tally)


def noise_check(model, values, reference, tally):
    y = np.concatenate([model.y(p, c) for p, c in model.records()])
    p_in = float(np.mean(np.abs(y) ** 2))
    ratio = db(float(np.mean(np.abs(values) ** 2)) / p_in)
    ratio_model = db(float(np.mean(np.abs(reference) ** 2)) / p_in)
    records = len(model.pris) * len(model.channels)

    # Spread of the ratio for white input: the filter's power response weights the periodogram
    period = model.u * (model.n_rec - model.m)
    response = np.abs(np.fft.fft(ff.wrap(model.alpha, period))) ** 2
    if model.u > 1:
        response = response.reshape(model.u, -1).mean(axis=0)
    spread = float(np.mean(response ** 2) / np.mean(response) ** 2 - 1)
    sigma_db = 10 / math.log(10) * math.sqrt(spread / ((model.n_rec - model.m) * records))
    margin = NOISE_DB / sigma_db if sigma_db > 0 else math.inf
    confidence = math.erf(margin / math.sqrt(2))
    print(f"  input power {p_in:.3f} LSB^2, output/input {ratio:+.4f} dB, float model "
          f"{ratio_model:+.4f} dB, dump/model {ratio - ratio_model:+.5f} dB")
    print(f"  statistical sigma {sigma_db:.4f} dB, so the target is {margin:.1f} sigma and an exact "
          f"filter meets it with probability {confidence:.6f}")
    tally.check(abs(ratio) <= NOISE_DB,
                f"noise power over every emitted bin {ratio:+.4f} dB, target {NOISE_DB} dB")


def waveform_checks(model, values, tally):
    name, samples, sweep, roll = model.checks["waveform"]
    u = model.u
    pulse = ff.raised_cosine_chirp(samples, DT, sweep, roll)
    pulse_u = ff.raised_cosine_chirp(samples, DT, sweep, roll, u)
    figures = ff.waveform_figures(pulse, DT, max(2 * samples, model.n_rec - model.m))
    print(f"  waveform {name}: sweep {sweep / 1e6:.4f} MHz, B_e {figures['b_e'] / 1e6:.4f} MHz, "
          f"T_e {figures['t_e'] * 1e6:.2f} us, gain {db(figures['gain']):.2f} dB, resolution "
          f"{figures['range_resolution']:.1f} m")

    # Float response to a point target, sampled at the output rate
    rho = np.fft.fftshift(ff.umf(ff.pad(pulse, 2 * samples), pulse_u, u))
    gain_float = float(np.max(np.abs(rho) ** 2))
    res_float = ff.energy(rho) / gain_float / u
    psl_float = ff.peak_sidelobe_db(rho)
    print(f"  float point-target response: gain {db(gain_float):.3f} dB, resolution {res_float:.4f} "
          f"bins, peak sidelobe {psl_float:.3f} dB")

    # Clean point targets measured in the dump
    width = model.last - model.first
    order = {rc: k for k, rc in enumerate(model.records())}
    for pri, channel, start, amplitude in model.checks["targets"]:
        if (pri, channel) not in order:
            tally.check(False, f"target record PRI {pri} channel {channel} not in the case")
            continue
        record = values[order[(pri, channel)] * width:(order[(pri, channel)] + 1) * width]
        centre = u * start - model.first
        span = u * (samples - 1)
        response = record[max(centre - span, 0):centre + span + 1]
        power = np.abs(response) ** 2
        gain = float(power.max()) / abs(amplitude) ** 2
        resolution = float(power.sum() / power.max()) / u
        psl = ff.peak_sidelobe_db(response)
        where = f"PRI {pri} channel {channel} range {start}"
        tally.check(abs(psl - psl_float) <= PSL_DB,
                    f"{where}: peak sidelobe {psl:.3f} dB, float {psl_float:.3f} dB, target {PSL_DB} dB")
        tally.check(abs(gain / gain_float - 1) <= GAIN_RES_REL,
                    f"{where}: gain {db(gain):.3f} dB, float {db(gain_float):.3f} dB, "
                    f"target {GAIN_RES_REL:.0%}")
        tally.check(abs(resolution / res_float - 1) <= GAIN_RES_REL,
                    f"{where}: resolution {resolution:.4f} bins, float {res_float:.4f}, "
                    f"target {GAIN_RES_REL:.0%}")

    # Per-bin gain and resolution of the engine's effective filter against equation 26
    if model.checks.get("filter_rows"):
        matrix, _ = ff.received_matrix(pulse, model.n_rec, model.m)
        if model.zmf:
            tally.check(False, "per-bin gain and resolution are only defined here for MF")
            return
        rows = ff.engine_rows(model.alpha, model.nfft, u, model.m, model.n_rec, model.zmf)
        gain_engine, res_engine = ff.gain_resolution(rows @ matrix)
        gain_model, res_model = ff.gain_resolution(ff.response_rows(pulse_u, pulse, model.n_rec,
                                                                    model.m, u))
        gain_err = float(np.max(np.abs(gain_engine / gain_model - 1)))
        res_err = float(np.max(np.abs(res_engine / res_model - 1)))
        central = slice(0, u * (model.n_rec - 2 * model.m) + 1)
        print(f"  equation 26 over the central bins: mean gain {db(float(gain_model[central].mean())):.2f} dB, "
              f"mean resolution "
              f"{float(res_model[central].mean()) * figures['range_resolution'] / figures['resolution']:.1f} m")
        tally.check(gain_err <= GAIN_RES_REL and res_err <= GAIN_RES_REL,
                    f"per-bin gain and resolution of the quantized engine filter against "
                    f"equation 26, worst {gain_err:.2e} and {res_err:.2e}, target {GAIN_RES_REL:.0%}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case directory")
    parser.add_argument("dump", help="dump file of the output stream")
    parser.add_argument("--model-dump", action="store_true",
                        help="write the float model's own dump to DUMP and stop")
    args = parser.parse_args(argv)
    tally = Tally()
    try:
        if args.model_dump:
            model = Model(args.case)
            model_dump(model, args.dump)
            print(f"wrote {args.dump}")
            return 0
        score(args.case, args.dump, tally)
    except CaseError as error:
        tally.check(False, str(error))
    except Exception as error:  # a crash is a failed check, never a pass
        tally.check(False, f"{type(error).__name__}: {error}")
    if tally.passed + tally.failed == 0:
        tally.check(False, "no check ran")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
