#!/usr/bin/env python3
"""Score a dumped output stream of one adaptive-engine case against the float64 model."""
import argparse
import math
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "pymodel"))

import apc_exact as ax  # noqa: E402
import apc_float as af  # noqa: E402
import check_case as dpc_checker  # noqa: E402
import fbk_float as ff  # noqa: E402
from check_case import CaseError, Tally, read_ints, read_lines  # noqa: E402

CHANNELS = 8
CONFIG_KEYS = ("n", "k", "alpha_half", "gc", "sigma2", "r0", "l", "m", "chmask", "pri_cycles",
               "num_pri", "n_rec", "backpressure_pct")
SIGMA2_FORMAT = ax.Format(24)
PAIR_WAIT_S = 600

# Targets of the requirements
ACCURACY_DB = 70.0
ACCURACY_SCENE_DB = 60.0
SIDELOBE_DB = 3.0
MASK_DB = 1.0
MASK_MISS_DB = 3.0
MASK_MODEL_DB = 0.2
NOISE_DB = 0.05


def db(x):
    return 10 * math.log10(x) if x > 0 else -math.inf


def read_config(path):
    config = {}
    for number, words in read_lines(path):
        if len(words) != 2 or words[0] not in CONFIG_KEYS:
            raise CaseError(f"{path}:{number}: expected 'key value' with a known key")
        try:
            config[words[0]] = int(words[1], 16 if words[0] == "sigma2" else 10)
        except ValueError:
            raise CaseError(f"{path}:{number}: value is not an integer") from None
    missing = [k for k in CONFIG_KEYS if k not in config]
    if missing:
        raise CaseError(f"{path}: missing " + ", ".join(missing))
    return config


def read_checks(path):
    checks = {"accuracy": False, "scene": {}, "strong": [], "weak": [], "figures": set()}
    for number, words in read_lines(path):
        try:
            if words == ["accuracy"]:
                checks["accuracy"] = True
            elif words[0] == "scene" and len(words) == 4:
                checks["scene"][(int(words[1]), int(words[2]))] = float(words[3])
            elif words[0] == "noise_rms" and len(words) == 2:
                checks["noise_rms"] = float(words[1])
            elif words[0] in ("strong", "weak") and len(words) == 5:
                checks[words[0]].append((int(words[1]), int(words[2]), int(words[3]), float(words[4])))
            elif words[0] in ("sidelobes", "masking", "noise") and len(words) == 1:
                checks["figures"].add(words[0])
            else:
                raise ValueError
        except ValueError:
            raise CaseError(f"{path}:{number}: cannot parse check line") from None
    if not checks["accuracy"]:
        raise CaseError(f"{path}: no accuracy line")
    if (checks["figures"] or checks["strong"] or checks["weak"]) and "noise_rms" not in checks:
        raise CaseError(f"{path}: a figure needs the noise_rms line")
    return checks


class Case:
    """A case folder and the float64 records of its input."""

    def __init__(self, folder):
        self.folder = folder
        c = self.config = read_config(os.path.join(folder, "config.txt"))
        self.n, self.k, self.cells = c["n"], c["k"], c["l"]
        self.r0, self.m, self.n_rec = c["r0"], c["m"], c["n_rec"]
        self.alpha_half, self.gc = bool(c["alpha_half"]), bool(c["gc"])
        self.sigma2 = SIGMA2_FORMAT.value(c["sigma2"])
        self.channels = [ch for ch in range(CHANNELS) if c["chmask"] >> ch & 1]
        if not (4 <= self.n <= 32 and 0 <= self.k <= 3 and 1 <= self.cells <= 1024
                and self.r0 + self.cells <= 4096 and self.channels and self.n_rec >= 1):
            raise CaseError("configuration outside the limits of the specification")
        if not 2.0 ** -16 <= self.sigma2 <= 2.0 ** 40:
            raise CaseError(f"sigma2 {self.sigma2} outside 2^-16 .. 2^40")

        taps = read_ints(os.path.join(folder, "taps.txt"), 2)
        if len(taps) != self.n:
            raise CaseError(f"taps.txt holds {len(taps)} taps, N is {self.n}")
        if np.any(taps < -32768) or np.any(taps > 32767):
            raise CaseError("tap outside 16 bits")
        self.taps = taps[:, 0] + 1j * taps[:, 1]
        if af.energy(self.taps) == 0:
            raise CaseError("taps have zero energy")

        beats = read_ints(os.path.join(folder, "input.txt"), 2 * CHANNELS)
        if len(beats) != c["num_pri"] * self.n_rec:
            raise CaseError(f"input.txt holds {len(beats)} beats, expected num_pri x n_rec = "
                            f"{c['num_pri'] * self.n_rec}")
        if np.any(beats < -32768) or np.any(beats > 32767):
            raise CaseError("input.txt: sample outside 16 bits")
        samples = beats[:, 0::2] + 1j * beats[:, 1::2]
        self.pris = samples.reshape(c["num_pri"], self.n_rec, CHANNELS)
        self.checks = read_checks(os.path.join(folder, "checks.txt"))
        self.stages = {}

    def records(self):
        for pri in range(len(self.pris)):
            for channel in self.channels:
                yield pri, channel

    def float_stages(self, pri, channel):
        """Float64 records x_k(l) sqrt(E_s) of K = 0 .. max(K, 2), each in input LSB."""
        key = (pri, channel)
        if key not in self.stages:
            self.stages[key] = af.apc(self.taps, self.pris[pri][:, channel], self.m, self.n_rec, self.r0,
                                      self.cells, max(self.k, 2), self.alpha_half, self.gc, self.sigma2)
        return self.stages[key]

    def expected(self, stage=None):
        stage = self.k if stage is None else stage
        return np.array([self.float_stages(p, c)[stage] for p, c in self.records()])

    def kept_span(self):
        """Window cells whose span l .. l+N-1 lies on kept samples."""
        cells = self.r0 + np.arange(self.cells)
        return (cells >= self.m) & (cells + self.n <= self.n_rec)

    def noise_floor(self):
        # quantizing I and Q to integers adds 1/12 LSB^2 to each
        return self.checks["noise_rms"] ** 2 + 1 / 6


def read_dump(path):
    if not os.path.isfile(path):
        raise CaseError(f"missing dump {path}")
    return read_ints(path, 6)


def to_words(records):
    re, c_re = ax.to_fixed(records.real)
    im, c_im = ax.to_fixed(records.imag)
    return re, im, c_re | c_im


def write_dump(case, words, path):
    """A dump in the testbench's format from output words (re, im, sat) of shape (records, L)."""
    re, im, sat = words
    with open(path, "w") as handle:
        for row, (pri, channel) in enumerate(case.records()):
            for index in range(case.cells):
                handle.write(f"{channel} {pri % 65536} {index} {re[row, index]} {im[row, index]} "
                             f"{int(sat[row, index])}\n")


def exact_words(case, width):
    rows = []
    for pri, channel in case.records():
        engine = ax.Engine(width, case.taps, case.sigma2, case.alpha_half, case.gc)
        result = engine.run(case.pris[pri][:, channel], case.m, case.n_rec, case.r0, case.cells, case.k)
        rows.append((result["re"], result["im"], result["sat"]))
    return tuple(np.array(field) for field in zip(*rows))


# Stream structure
def structure(case, dump, tally):
    count = len(list(case.records()))
    cells = case.cells
    if not tally.check(len(dump) == count * cells, f"beat count {len(dump)}, expected {count} records "
                                                   f"of {cells} cells"):
        return None
    channel, sequence, index, re, im, sat = dump.T
    expected_channel = np.repeat(np.tile(case.channels, len(case.pris)), cells)
    first = int(sequence[0])
    expected_sequence = (first + np.repeat(np.arange(len(case.pris)), len(case.channels) * cells)) % 65536
    tally.check(np.array_equal(channel, expected_channel), "records by PRI, then by enabled channel")
    tally.check(np.array_equal(sequence, expected_sequence), f"sequence numbers consecutive from {first}")
    tally.check(np.array_equal(index, np.tile(np.arange(cells), count)),
                "cells 0 .. L-1 in increasing order in every record")
    limits = (ax.OUT_MIN, ax.OUT_MAX)
    in_range = bool(np.all((re >= limits[0]) & (re <= limits[1]) & (im >= limits[0]) & (im <= limits[1])))
    at_limit = np.isin(re, limits) | np.isin(im, limits)
    tally.check(in_range and set(np.unique(sat)) <= {0, 1} and np.array_equal(sat.astype(bool), at_limit),
                f"output fields in range, {int(sat.sum())} saturation flags, each on a clamped word")
    return ((re + 1j * im) / (1 << ax.OUT_FRAC)).reshape(count, cells)


def accuracy(case, values, tally):
    """Error power of every record against the float64 model, in dB below its strongest peak."""
    reference = case.expected()
    low, high = ax.OUT_MIN / (1 << ax.OUT_FRAC), ax.OUT_MAX / (1 << ax.OUT_FRAC)
    clamped = np.clip(reference.real, low, high) + 1j * np.clip(reference.imag, low, high)
    error = np.mean(np.abs(values - clamped) ** 2, axis=1)
    peak = np.max(np.abs(reference) ** 2, axis=1)
    margin = np.array([db(p) - db(e) for p, e in zip(peak, error)])
    rounding = np.array([db(p) - db(2.0 ** (-2 * ax.OUT_FRAC) / 6) for p in peak])
    records = list(case.records())
    levels = np.array([case.checks["scene"].get(r, math.nan) for r in records])
    if np.any(np.isnan(levels)):
        raise CaseError("checks.txt lacks a scene line for some record")
    scored = levels <= ACCURACY_SCENE_DB
    for pri in range(len(case.pris)):
        rows = [r for r, (p, _) in enumerate(records) if p == pri]
        worst = min(rows, key=lambda r: margin[r])
        print(f"  PRI {pri}: error {margin[rows].min():.1f} to {margin[rows].max():.1f} dB below the peak, "
              f"worst channel {records[worst][1]} (scene {levels[worst]:.1f} dB, output rounding alone "
              f"{rounding[worst]:.1f} dB)")
    if np.any(~scored):
        worst = int(np.argmin(np.where(~scored, margin, np.inf)))
        print(f"  scenes above {ACCURACY_SCENE_DB:.0f} dB, reported only: {int((~scored).sum())} records, worst "
              f"{margin[worst]:.1f} dB below the peak (PRI {records[worst][0]} channel {records[worst][1]})")
    if np.any(scored):
        worst = int(np.argmin(np.where(scored, margin, np.inf)))
        tally.check(margin[worst] >= ACCURACY_DB,
                    f"accuracy of {int(scored.sum())} records, worst {margin[worst]:.1f} dB below the peak "
                    f"(PRI {records[worst][0]} channel {records[worst][1]}), target {ACCURACY_DB:.0f} dB")
    return reference


def record_of(case, values, pri, channel):
    order = {r: i for i, r in enumerate(case.records())}
    if (pri, channel) not in order:
        raise CaseError(f"checks.txt names PRI {pri} channel {channel}, which is not in the case")
    return order[(pri, channel)]


def sidelobes(case, values, tally):
    floor = case.noise_floor()
    powers = {"dump": [], 0: [], 2: []}
    for pri, channel, cell, _ in case.checks["strong"]:
        near = np.r_[cell - (case.n - 1):cell, cell + 1:cell + case.n] - case.r0
        if near.min() < 0 or near.max() >= case.cells:
            raise CaseError(f"cells within N-1 of cell {cell} leave the window")
        row = record_of(case, values, pri, channel)
        powers["dump"].append(np.abs(values[row, near]) ** 2)
        stages = case.float_stages(pri, channel)
        for stage in (0, 2):
            powers[stage].append(np.abs(stages[stage][near]) ** 2)
    if not powers["dump"]:
        raise CaseError("sidelobe case without strong-target lines")
    figure = {key: db(float(np.mean(p)) / floor) for key, p in powers.items()}
    print(f"  sidelobes over {len(powers['dump'])} seeds, dB above the MF noise floor of {floor:.3f} LSB^2: "
          f"dump {figure['dump']:+.2f}, float64 K = 0 {figure[0]:+.2f}, K = 2 {figure[2]:+.2f}")
    if case.k == 0:
        tally.check(figure["dump"] > SIDELOBE_DB,
                    f"K = 0 leaves the waveform's sidelobes, {figure['dump']:+.2f} dB above the floor "
                    f"(adaptive target {SIDELOBE_DB:.0f} dB)")
    else:
        tally.check(figure["dump"] <= SIDELOBE_DB,
                    f"sidelobes after K = {case.k} {figure['dump']:+.2f} dB above the floor, "
                    f"target {SIDELOBE_DB:.0f} dB")


def masking(case, values, tally):
    dump, model, truth = [], [], []
    for pri, channel, cell, level in case.checks["weak"]:
        if not case.r0 <= cell < case.r0 + case.cells:
            raise CaseError(f"masked target at cell {cell} is outside the window")
        row = record_of(case, values, pri, channel)
        dump.append(abs(values[row, cell - case.r0]) ** 2)
        model.append(abs(case.float_stages(pri, channel)[case.k][cell - case.r0]) ** 2)
        truth.append(case.checks["noise_rms"] ** 2 * 10 ** (level / 10) * case.n)
    if not dump:
        raise CaseError("masking case without weak-target lines")
    dump, model, truth = map(np.array, (dump, model, truth))
    mean = db(dump.mean() / truth.mean())
    mean_model = db(model.mean() / truth.mean())
    per_seed = np.array([db(d) - db(m) for d, m in zip(dump, model)])
    worst = int(np.argmax(np.abs(per_seed)))
    print(f"  masked target over {len(dump)} seeds against its true power: dump {mean:+.3f} dB, "
          f"float64 {mean_model:+.3f} dB")
    if case.k == 0:
        tally.check(abs(mean) > MASK_MISS_DB,
                    f"K = 0 misses the masked target by {mean:+.2f} dB, more than {MASK_MISS_DB:.0f} dB")
    else:
        tally.check(abs(mean) <= MASK_DB,
                    f"masked target after K = {case.k} {mean:+.3f} dB from the truth, target {MASK_DB:.0f} dB")
    pri, channel, cell, _ = case.checks["weak"][worst]
    tally.check(np.all(np.abs(per_seed) <= MASK_MODEL_DB),
                f"masked target against the float64 model on every seed, worst {per_seed[worst]:+.4f} dB "
                f"(PRI {pri} channel {channel}), target {MASK_MODEL_DB} dB")


def noise(case, values, tally):
    if case.k != 0:
        raise CaseError("the noise figure is defined at K = 0")
    kept = case.kept_span()
    if not kept.any():
        raise CaseError("no window cell has its span on kept samples")
    records = list(case.records())
    y = np.concatenate([case.pris[p][case.m:case.n_rec, c] for p, c in records])
    p_in = float(np.mean(np.abs(y) ** 2))
    p_out = float(np.mean(np.abs(values[:, kept]) ** 2))
    p_all = float(np.mean(np.abs(values) ** 2))
    p_model = float(np.mean(np.abs(case.expected()[:, kept]) ** 2))

    # White input: the ratio spreads with the flatness of the taps' power response
    response = np.abs(np.fft.fft(case.taps, case.n_rec - case.m)) ** 2
    spread = float(np.mean(response ** 2) / np.mean(response) ** 2 - 1)
    sigma = 10 / math.log(10) * math.sqrt(spread / (kept.sum() * len(records)))
    ratio = db(p_out / p_in)
    print(f"  input power {p_in:.3f} LSB^2 over samples {case.m} to {case.n_rec - 1}, kept-span cells "
          f"{case.r0 + int(np.argmax(kept))} to {case.r0 + len(kept) - 1 - int(np.argmax(kept[::-1]))} "
          f"({int(kept.sum())} of {case.cells})")
    print(f"  output/input {ratio:+.4f} dB, float64 {db(p_model / p_in):+.4f} dB, over every window cell "
          f"{db(p_all / p_in):+.4f} dB; statistical sigma about {sigma:.4f} dB")
    tally.check(abs(ratio) <= NOISE_DB, f"noise power over the kept-span cells {ratio:+.4f} dB, "
                                        f"target {NOISE_DB} dB")


# K = 0 against the pulse-compression engine's matched filter
def wait_for_dump(path, own_path, lines):
    """The partner run may still be writing its dump. One older than PAIR_WAIT_S from this run's
    own dump is left over from an earlier regression and is not used."""
    deadline = time.monotonic() + PAIR_WAIT_S
    size = -1
    while True:
        fresh = (os.path.isfile(path)
                 and abs(os.path.getmtime(path) - os.path.getmtime(own_path)) <= PAIR_WAIT_S)
        if fresh and os.path.getsize(path) == size:
            with open(path) as handle:
                text = handle.read()
            if text.endswith("\n") and text.count("\n") >= lines:
                return
        size = os.path.getsize(path) if os.path.isfile(path) else -1
        if time.monotonic() > deadline:
            raise CaseError(f"no complete and recent dump {path} after {PAIR_WAIT_S} s")
        time.sleep(2)


def dpc_case(case, folder):
    c = dpc_checker.read_config(os.path.join(folder, "config.txt"))
    if c["u_log2"] != 0 or c["zmf"] != 0 or c["real_mode"] != 0 or c["gain_table"] != 0:
        raise CaseError("the pulse-compression case must run U = 1, the MF window and complex mode")
    if (c["l_u"], c["m"], c["n_rec"], c["ch_mask"], c["num_pri"]) != (
            case.n, case.m, case.n_rec, case.config["chmask"], len(case.pris)):
        raise CaseError("the pulse-compression case differs in L_u, M, n_rec, channels or PRIs")
    replica = read_ints(os.path.join(folder, "replica.txt"), 2)
    if not np.array_equal(replica[:, 0] + 1j * replica[:, 1], case.taps):
        raise CaseError("the replica is not the taps")
    beats = read_ints(os.path.join(folder, "input.txt"), 2 + 2 * CHANNELS)
    pris = ff.frame_pris(beats[:, 0], beats[:, 1], beats[:, 2::2] + 1j * beats[:, 3::2], c["n_rec"])
    if len(pris) != len(case.pris) or any(not np.array_equal(a, b) for a, b in zip(pris, case.pris)):
        raise CaseError("the pulse-compression input is not the same")
    return c


def dpc_compare(case, values, own_dump, folder, dump_path, tally):
    if case.k != 0:
        raise CaseError("the comparison with the matched filter needs K = 0")
    c = dpc_case(case, folder)
    nfft = 1 << c["nfft_log2"]
    bins = case.n_rec - case.m
    records = list(case.records())
    if not os.path.isfile(dump_path) and not os.path.isabs(dump_path):
        dump_path = os.path.join(os.path.dirname(os.path.abspath(own_dump)), dump_path)
    wait_for_dump(dump_path, own_dump, len(records) * bins)
    dump = read_ints(dump_path, 6)
    if len(dump) != len(records) * bins:
        raise CaseError(f"pulse-compression dump holds {len(dump)} beats, expected {len(records) * bins}")
    expected_channel = np.repeat([ch for _, ch in records], bins)
    if not np.array_equal(dump[:, 0], expected_channel):
        raise CaseError("pulse-compression dump is not in PRI and channel order")
    dpc_values = ((dump[:, 4] + 1j * dump[:, 5]) / (1 << ff.OUT_FRAC)).reshape(len(records), bins)

    # Kept-span cells, as window index and as the matched filter's bin (bin b is cell M + b)
    kept = np.flatnonzero(case.kept_span())
    cells = case.r0 + kept
    dpc_bins = cells - case.m

    # Bound: the APC's K = 0 word is z rounded once, times 1/E_s and sqrt(E_s), each rounded once
    # (five roundings at F = 24) before the output rounding of half an LSB per component, and the
    # pulse-compression engine's error power is at most 100 dB below its record's peak, over its bins.
    rounding = 5 * 2.0 ** -24
    worst = None
    models_agree = 0.0
    for row, (pri, channel) in enumerate(records):
        exact = case.float_stages(pri, channel)[0][kept]
        record = ff.build_record(case.pris[pri][:, channel], case.m, case.n_rec, nfft, 1, case.n, False)
        mf = ff.engine_filter(record, case.taps, nfft, 1, case.m, case.n_rec, False)
        models_agree = max(models_agree, float(np.max(np.abs(mf[dpc_bins] - exact))) / max(np.max(np.abs(mf)), 1))
        peak = float(np.max(np.abs(mf)))
        difference = values[row, kept] - dpc_values[row, dpc_bins]
        measured = math.sqrt(float(np.mean(np.abs(difference) ** 2)))
        bound = (10 ** (-dpc_checker.ACCURACY_DB / 20) * peak * math.sqrt(bins / len(kept))
                 + rounding * float(np.max(np.abs(exact))) + 2.0 ** -8.5)
        apc_error = math.sqrt(float(np.mean(np.abs(values[row, kept] - exact) ** 2)))
        dpc_error = math.sqrt(float(np.mean(np.abs(dpc_values[row, dpc_bins] - exact) ** 2)))
        if worst is None or measured / bound > worst[0]:
            worst = (measured / bound, pri, channel, measured, bound, apc_error, dpc_error, peak)
    tally.check(models_agree < 1e-9, f"float models of the two engines agree on the kept-span cells, "
                                     f"{models_agree:.1e} of the peak")
    _, pri, channel, measured, bound, apc_error, dpc_error, peak = worst
    print(f"  {len(kept)} kept-span cells ({cells[0]} to {cells[-1]}) of {len(records)} records; worst record "
          f"PRI {pri} channel {channel}: rms difference {measured:.4f} LSB at a peak of {peak:.0f} LSB, "
          f"each against float64: adaptive {apc_error:.4f}, pulse compression {dpc_error:.4f} LSB")
    tally.check(measured <= bound, f"K = 0 records equal the matched filter on the kept-span cells, "
                                   f"{measured:.4f} LSB rms against a bound of {bound:.4f} LSB")


def score(folder, dump_path, tally, dpc=None):
    case = Case(folder)
    count = len(list(case.records()))
    print(f"case {os.path.basename(os.path.normpath(folder))}: N {case.n}, K {case.k}, "
          f"alpha {'1/2' if case.alpha_half else '1'}, {'GC' if case.gc else 'MMSE'}, sigma2 {case.sigma2:g}, "
          f"R0 {case.r0}, L {case.cells}, M {case.m}, n_rec {case.n_rec}, {len(case.pris)} PRIs, "
          f"{count} records")
    values = structure(case, read_dump(dump_path), tally)
    if values is None:
        return
    accuracy(case, values, tally)
    figures = case.checks["figures"]
    if "sidelobes" in figures:
        sidelobes(case, values, tally)
    if "masking" in figures:
        masking(case, values, tally)
    if "noise" in figures:
        noise(case, values, tally)
    if dpc:
        dpc_compare(case, values, dump_path, dpc[0], dpc[1], tally)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder")
    parser.add_argument("dump", help="dump of the output stream")
    parser.add_argument("--model-dump", action="store_true",
                        help="write the float64 model's records to DUMP and stop")
    parser.add_argument("--exact-dump", type=int, metavar="F",
                        help="write the bit-exact model's records at significand width F to DUMP and stop")
    parser.add_argument("--dpc", nargs=2, metavar=("DPC_CASE", "DPC_DUMP"),
                        help="compare the K = 0 records with the pulse-compression engine's dump of the same "
                             "input; a relative dump not found as given is taken beside DUMP")
    args = parser.parse_args(argv)
    tally = Tally()
    try:
        if args.model_dump or args.exact_dump:
            case = Case(args.case)
            words = exact_words(case, args.exact_dump) if args.exact_dump else to_words(case.expected())
            write_dump(case, words, args.dump)
            print(f"wrote {args.dump}")
            return 0
        score(args.case, args.dump, tally, args.dpc)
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
