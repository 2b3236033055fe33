#!/usr/bin/env python3
"""Score a dumped output stream of one case against the float model."""
import argparse
import math
import os
import sys
import time

import numpy as np
import scipy.linalg

import fbk_float as ff

CHANNELS = 8
DT = 0.5e-6
CONFIG_KEYS = ("nfft_log2", "u_log2", "l_u", "m", "n_rec", "zmf", "ch_mask", "pri_cycles",
               "num_pri", "backpressure_pct")
OPTIONAL_KEYS = {"real_mode": 0, "gain_table": 0}
EXPLICIT_MAX = ff.EXPLICIT_MAX
PAIR_WAIT_S = 600

# Targets of the requirements
ACCURACY_DB = 100.0
DYNAMIC_DB = 0.2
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
    config = dict(OPTIONAL_KEYS)
    for number, words in read_lines(path):
        if len(words) != 2 or words[0] not in CONFIG_KEYS + tuple(OPTIONAL_KEYS):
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
    checks = {"targets": [], "weak": [], "blind": []}
    for number, words in read_lines(path):
        try:
            if words[0] == "waveform" and len(words) == 5:
                checks["waveform"] = (words[1], int(words[2]), float(words[3]), float(words[4]))
            elif words[0] in ("accuracy",) and len(words) == 2 and words[1] in ("case", "record", "info"):
                checks["accuracy"] = words[1]
            elif words[0] in ("noise", "filter_rows", "gain_table") and len(words) == 1:
                checks[words[0]] = True
            elif words[0] == "noise" and words[1:] == ["central"]:
                checks["noise"] = "central"
            elif words[0] in ("target", "weak") and len(words) == 6:
                key = "targets" if words[0] == "target" else "weak"
                checks[key].append((int(words[1]), int(words[2]), int(words[3]),
                                    complex(float(words[4]), float(words[5]))))
            elif words[0] == "blind" and len(words) == 7:
                checks["blind"].append((int(words[1]), int(words[2]), int(words[3]), int(words[4]),
                                        complex(float(words[5]), float(words[6]))))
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
        self.real = bool(c["real_mode"])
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
        self.gain = None
        if c["gain_table"]:
            if not self.zmf:
                raise CaseError("gain_table is set for an MF window")
            self.gain = read_ints(os.path.join(folder, "gain.txt"), 1)[:, 0]
            if len(self.gain) != self.u * self.m:
                raise CaseError(f"gain.txt holds {len(self.gain)} entries, U*M is {self.u * self.m}")
            if np.any(self.gain < 0) or np.any(self.gain > ff.GAIN_MAX):
                raise CaseError("gain.txt: entry outside 16 bits unsigned")
        self.spectrum = ff.engine_spectrum(self.alpha, self.nfft, self.u)
        self.matrices = {}

    def kept(self, pri, channel):
        return self.pris[pri][:, channel]

    def record(self, pri, channel):
        record = ff.build_record(self.kept(pri, channel), self.m, self.n_rec, self.nfft, self.u,
                                 len(self.alpha), self.zmf)
        return ff.convert_record(record) if self.real else record

    def blind_gain(self, z):
        """Blind-range bins of the ZMF window times their gain table entries."""
        if self.gain is None:
            return z
        z = z.copy()
        z[:len(self.gain)] *= self.gain / (1 << ff.GAIN_FRAC)
        return z

    def engine(self, pri, channel):
        return self.blind_gain(ff.engine_filter(self.record(pri, channel), self.alpha, self.nfft, self.u,
                                                self.m, self.n_rec, self.zmf, self.spectrum))

    def scored(self):
        """Emitted bins that the model predicts: without a loaded table the blind range is unknown."""
        mask = np.ones(self.last - self.first, dtype=bool)
        if self.zmf and self.gain is None:
            mask[:self.u * self.m] = False
        return mask

    def y(self, pri, channel):
        """Input vector of equations 19 and 22: kept samples m..n_rec-1, zeros after a short PRI."""
        kept = self.kept(pri, channel)
        y = np.zeros(self.n_rec - self.m, dtype=complex)
        count = max(min(len(kept), self.n_rec) - self.m, 0)
        y[:count] = kept[self.m:self.m + count]
        return y

    def equation(self, pri, channel):
        """The tutorial's equation 19, 21 or 22, explicit where the matrix is small.

        In real mode the equation runs on the Appendix B conversion of the whole record at N_fft,
        because the conversion mixes the fill into every converted sample.
        """
        if self.real:
            return self.blind_gain(self.correlate(self.record(pri, channel))[self.first:self.last])
        y = self.y(pri, channel)
        if self.zmf:
            y = ff.pad(np.concatenate([np.zeros(self.m, dtype=complex), y]), self.nfft)
        return self.blind_gain(self.correlate(y)[:self.last - self.first])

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
    unknown = ~np.tile(model.scored(), expected_records)
    expected_sat = np.where(unknown, sat.astype(bool), expected_sat)
    tally.check(np.array_equal(sat.astype(bool), expected_sat),
                f"saturation flags, {int(sat.sum())} set, {int(expected_sat.sum())} expected")

    # A saturated bin is scored against the clamped float value
    limit_low, limit_high = ff.OUT_MIN / (1 << ff.OUT_FRAC), ff.OUT_MAX / (1 << ff.OUT_FRAC)
    clamped = (np.clip(reference.real, limit_low, limit_high)
               + 1j * np.clip(reference.imag, limit_low, limit_high))
    scored = np.tile(model.scored(), expected_records)
    if not scored.all():
        print(f"  the first {model.u * model.m} bins of every ZMF record are not scored, because the "
              f"case loads no gain table and the testbench's own table is not known here")
    error = np.where(scored, np.abs(values - clamped) ** 2, 0.0)
    print(f"  bins compared {int(scored.sum())}, max abs error {math.sqrt(error.max()):.3e} LSB, "
          f"strongest peak {math.sqrt(peak_power):.1f} LSB")
    error_db = db(error.sum() / scored.sum()) - db(peak_power)
    worst_db = db(error.max()) - db(peak_power)
    floor = 2.0 ** (-2 * ff.OUT_FRAC) / 6
    floor_db = db(floor) - db(peak_power)
    print(f"  error power {error_db:.1f} dB, worst bin {worst_db:.1f} dB, relative to the strongest peak "
          f"(output rounding alone {floor_db:.1f} dB)")
    mode = model.checks.get("accuracy")
    if mode == "case":
        tally.check(error_db <= -ACCURACY_DB,
                    f"accuracy {-error_db:.1f} dB below the strongest peak, target {ACCURACY_DB:.0f} dB")
    elif mode == "info":
        print(f"  accuracy not scored, because the output rounding alone is at {floor_db:.1f} dB "
              f"against a target of -{ACCURACY_DB:.0f} dB")
        margins = record_margins(model, error, reference, scored)
        print(f"  records {margins.min():.1f} to {margins.max():.1f} dB below their own peaks")
    elif mode == "record":
        record_accuracy(model, error, reference, scored, floor, tally)

    if model.checks.get("noise"):
        noise_check(model, values, reference, tally)
    if model.checks["weak"]:
        dynamic_check(model, values, reference, tally)
    if model.gain is not None:
        gain_checks(model, values, tally)
    if "waveform" in model.checks:
        waveform_checks(model, values, tally)
    return model, values, reference


def record_margins(model, error, reference, scored):
    """Error power of every record below its own strongest peak, in dB."""
    width = model.last - model.first
    count = len(list(model.records()))
    per_record = error.reshape(count, width)
    counts = scored.reshape(count, width).sum(axis=1)
    peaks = (np.abs(reference.reshape(count, width)) ** 2).max(axis=1)
    return np.array([db(peaks[r]) - db(per_record[r].sum() / counts[r]) for r in range(count)])


def record_accuracy(model, error, reference, scored, floor, tally):
    """Every record against its own strongest peak, reported per PRI."""
    width = model.last - model.first
    records = list(model.records())
    peaks = (np.abs(reference.reshape(len(records), width)) ** 2).max(axis=1)
    margins = record_margins(model, error, reference, scored)
    floors = np.array([db(peaks[r]) - db(floor) for r in range(len(records))])
    possible = floors >= ACCURACY_DB
    for pri in range(len(model.pris)):
        rows = [r for r, (p, _) in enumerate(records) if p == pri]
        worst = min(rows, key=lambda r: margins[r])
        print(f"  PRI {pri}: peaks {10 * math.log10(min(peaks[rows])):.1f} to "
              f"{10 * math.log10(max(peaks[rows])):.1f} dB LSB^2, worst record {margins[worst]:.1f} dB "
              f"below its peak (output rounding alone {floors[worst]:.1f} dB below)")
    if not possible.all():
        print(f"  {int((~possible).sum())} records not scored, because the output rounding alone is "
              f"less than {ACCURACY_DB:.0f} dB below their peak")
    if not possible.any():
        tally.check(False, "accuracy per record: no record can be scored")
        return
    worst = int(np.argmin(np.where(possible, margins, math.inf)))
    pri, channel = records[worst]
    tally.check(margins[worst] >= ACCURACY_DB,
                f"accuracy per record, worst {margins[worst]:.1f} dB below its own peak "
                f"(PRI {pri} channel {channel}), target {ACCURACY_DB:.0f} dB")


def record_values(model, values, pri, channel):
    width = model.last - model.first
    order = {rc: k for k, rc in enumerate(model.records())}
    if (pri, channel) not in order:
        raise CaseError(f"PRI {pri} channel {channel} is not a record of the case")
    return values[order[(pri, channel)] * width:(order[(pri, channel)] + 1) * width], order[(pri, channel)]


def dynamic_check(model, values, reference, tally):
    """Peak power of every weak target in the dump against the float model at the same bin."""
    width = model.last - model.first
    diffs = []
    for pri, channel, start, amplitude in model.checks["weak"]:
        record, index = record_values(model, values, pri, channel)
        expect = reference[index * width:(index + 1) * width]
        bin_index = model.u * start - model.first
        diffs.append(db(abs(record[bin_index]) ** 2) - db(abs(expect[bin_index]) ** 2))
    diffs = np.array(diffs)
    level = db(abs(model.checks["weak"][0][3]) ** 2 * ff.energy(model.alpha) / np.max(np.abs(model.alpha)) ** 2)
    print(f"  weak targets {len(diffs)}, compressed peak about {level:.1f} dB LSB^2, dump against float: "
          f"mean {diffs.mean():+.4f} dB, rms {math.sqrt(np.mean(diffs ** 2)):.4f} dB, "
          f"{int(np.sum(np.abs(diffs) > DYNAMIC_DB))} beyond {DYNAMIC_DB} dB")
    worst = int(np.argmax(np.abs(diffs)))
    pri, channel, start, _ = model.checks["weak"][worst]
    tally.check(np.all(np.abs(diffs) <= DYNAMIC_DB),
                f"weak target peak power, worst {diffs[worst]:+.3f} dB (PRI {pri} channel {channel} "
                f"range {start}), target {DYNAMIC_DB} dB")


def gain_checks(model, values, tally):
    """The loaded table against equation 29, and the corrected gain of blind-range point targets."""
    name, samples, sweep, roll = model.checks["waveform"]
    u, m = model.u, model.m
    pulse = ff.raised_cosine_chirp(samples, DT, sweep, roll)
    pulse_u = ff.raised_cosine_chirp(samples, DT, sweep, roll, u)
    blind, central, _ = ff.zmf_gains(pulse_u, pulse, model.n_rec, m, u)
    if model.checks.get("gain_table"):
        expect = ff.gain_table(pulse_u, pulse, model.n_rec, m, u)
        clamped = int(np.sum(expect == ff.GAIN_MAX))
        tally.check(np.array_equal(model.gain, expect),
                    f"gain table equals sqrt(g_central / g_i) of equation 29, {clamped} of {u * m} "
                    f"entries clamped at {ff.GAIN_MAX}")
        corrected = blind * (expect / (1 << ff.GAIN_FRAC)) ** 2 / np.tile(central, m)
        fits = expect < ff.GAIN_MAX
        print(f"  corrected equation-29 gain over the {int(fits.sum())} unclamped blind bins: "
              f"{db(corrected[fits].min()):+.5f} to {db(corrected[fits].max()):+.5f} dB of the central gain")
    errors = []
    for pri, channel, bin_index, start, amplitude in model.checks["blind"]:
        record, _ = record_values(model, values, pri, channel)
        gain = abs(record[bin_index]) ** 2 / abs(amplitude) ** 2
        errors.append((gain / central[bin_index % u] - 1, pri, channel, bin_index))
    if errors:
        worst = max(errors, key=lambda e: abs(e[0]))
        print(f"  blind-range point targets {len(errors)}, central gain {db(float(central.mean())):.3f} dB, "
              f"corrected gain within {min(e[0] for e in errors):+.2e} to {max(e[0] for e in errors):+.2e}")
        tally.check(abs(worst[0]) <= GAIN_RES_REL,
                    f"corrected blind-range gain against the central gain, worst {worst[0]:+.2e} "
                    f"(PRI {worst[1]} channel {worst[2]} bin {worst[3]}), target {GAIN_RES_REL:.0%}")


def noise_check(model, values, reference, tally):
    y = np.concatenate([model.y(p, c) for p, c in model.records()])
    p_in = float(np.mean(np.abs(y) ** 2))
    records = len(model.pris) * len(model.channels)
    where = "every emitted bin"
    if model.checks["noise"] == "central":
        # Rows whose whole replica span lies on kept samples
        fill = ff.fill_count(len(model.alpha), model.u)
        mask = np.zeros(model.last - model.first, dtype=bool)
        mask[model.u * model.m - model.first:model.u * (model.n_rec - fill) - model.first] = True
        where = f"central bins {model.u * model.m} to {model.u * (model.n_rec - fill) - 1}"
        mask = np.tile(mask, records)
        values, reference = values[mask], reference[mask]
    ratio = db(float(np.mean(np.abs(values) ** 2)) / p_in)
    ratio_model = db(float(np.mean(np.abs(reference) ** 2)) / p_in)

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
                f"noise power over {where} {ratio:+.4f} dB, target {NOISE_DB} dB")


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


def wait_for_dump(model, path, own_path):
    """The partner run writes its dump at the same time, so wait until it holds every beat.

    A dump written more than PAIR_WAIT_S away from this run's own dump is taken as left over
    from an earlier regression and is not used.
    """
    width = model.last - model.first
    expected = len(model.pris) * len(model.channels) * width
    deadline = time.monotonic() + PAIR_WAIT_S
    size = -1
    while True:
        fresh = (os.path.isfile(path)
                 and abs(os.path.getmtime(path) - os.path.getmtime(own_path)) <= PAIR_WAIT_S)
        if fresh and os.path.getsize(path) == size:
            with open(path) as handle:
                text = handle.read()
            if text.endswith("\n") and text.count("\n") >= expected:
                return
        size = os.path.getsize(path) if os.path.isfile(path) else -1
        if time.monotonic() > deadline:
            raise CaseError(f"no complete and recent dump {path} after {PAIR_WAIT_S} s")
        time.sleep(2)


def pair_check(complex_model, complex_values, real_folder, real_dump, tally):
    """A real record and its converted counterpart in complex mode give the same profile.

    The two dumps differ by the filter's response to the rounding of the converted samples, which
    the float model gives exactly, plus the error of each run. The bound is therefore, per record,
    rms(real - complex) <= rms(float response to the rounding) + 2 * 10^-5 * peak, the last term
    being both runs at the accuracy target of 100 dB below the record's peak.
    """
    real = Model(real_folder)
    c = complex_model
    if not real.real or c.real:
        raise CaseError("--pair takes the complex counterpart first and the real-mode case second")
    if c.m != 0 or c.n_rec != c.nfft or c.zmf or real.zmf:
        raise CaseError("the complex counterpart must run the MF window with M = 0 and N_rec = N_fft")
    if (c.nfft, c.u, c.channels, len(c.pris)) != (real.nfft, real.u, real.channels, len(real.pris)):
        raise CaseError("the pair differs in N_fft, U, channels or PRIs")
    if not np.array_equal(c.alpha, real.alpha):
        raise CaseError("the pair differs in its replica")
    if not os.path.isfile(real_dump) and not os.path.isabs(real_dump):
        real_dump = os.path.join(os.path.dirname(os.path.abspath(c.dump_path)), real_dump)
    wait_for_dump(real, real_dump, c.dump_path)
    dump = read_dump(real_dump)
    width = real.last - real.first
    if len(dump) != len(c.pris) * len(c.channels) * width:
        raise CaseError(f"real-mode dump holds {len(dump)} beats")
    real_values = (dump[:, 4] + 1j * dump[:, 5]) / (1 << ff.OUT_FRAC)

    c_width = c.last - c.first
    # Only the imaginary part is rounded, because the conversion's real part is x[2p] itself
    statistical = math.sqrt(1 / 12)
    worst = None
    for k, (pri, channel) in enumerate(c.records()):
        converted = real.record(pri, channel)
        fed = c.kept(pri, channel)
        if not np.array_equal(fed, np.round(converted.real) + 1j * np.round(converted.imag)):
            raise CaseError(f"PRI {pri} channel {channel}: the complex input is not the rounded conversion")
        bins = slice(real.first, real.last)
        dump_real = real_values[k * width:(k + 1) * width]
        dump_complex = complex_values[k * c_width:(k + 1) * c_width][bins]
        float_real = real.engine(pri, channel)
        float_complex = c.engine(pri, channel)[bins]
        rounding = math.sqrt(np.mean(np.abs(float_real - float_complex) ** 2))
        peak = float(np.max(np.abs(float_real)))
        bound = rounding + 2 * 10 ** (-ACCURACY_DB / 20) * peak
        measured = math.sqrt(np.mean(np.abs(dump_real - dump_complex) ** 2))
        residual = math.sqrt(np.mean(np.abs((dump_real - dump_complex) - (float_real - float_complex)) ** 2))
        if worst is None or measured / bound > worst[0]:
            worst = (measured / bound, pri, channel, measured, rounding, bound, residual, peak)
    _, pri, channel, measured, rounding, bound, residual, peak = worst
    print(f"  real against complex over bins {real.first} to {real.last - 1}: worst record PRI {pri} "
          f"channel {channel}, rms difference {measured:.4f} LSB, float response to the 16-bit rounding "
          f"{rounding:.4f} LSB (about {statistical:.3f} for uniform rounding of Q), engine residual "
          f"{residual:.2e} LSB at a peak of {peak:.0f} LSB")
    tally.check(measured <= bound, f"real and complex profiles agree, {measured:.4f} LSB rms against "
                                   f"a bound of {bound:.4f} LSB")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case directory")
    parser.add_argument("dump", help="dump file of the output stream")
    parser.add_argument("--model-dump", action="store_true",
                        help="write the float model's own dump to DUMP and stop")
    parser.add_argument("--pair", nargs=2, metavar=("REAL_CASE", "REAL_DUMP"),
                        help="compare with the dump of the real-mode case that this case converts; "
                             "a relative dump not found as given is taken beside DUMP")
    args = parser.parse_args(argv)
    tally = Tally()
    try:
        if args.model_dump:
            model = Model(args.case)
            model_dump(model, args.dump)
            print(f"wrote {args.dump}")
            return 0
        scored = score(args.case, args.dump, tally)
        if args.pair:
            if scored is None:
                raise CaseError("the pair is not compared, because the dump's structure failed")
            model, values, _ = scored
            model.dump_path = args.dump
            pair_check(model, values, args.pair[0], args.pair[1], tally)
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
