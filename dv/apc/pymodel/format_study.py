#!/usr/bin/env python3
"""Significand width study: exact rendering at each F against the float64 model."""
import argparse
import itertools
import math
import multiprocessing
import os
import sys
import time

# One BLAS thread per worker, since the pool already fills the cores
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import apc_exact as ax  # noqa: E402
import apc_float as af  # noqa: E402

WIDTHS = (24, 28, 32)
SIZES = (4, 8, 16, 32)
STAGES = 3
LEVELS_DB = (20, 40, 50, 60)
NOISE_RMS = (2.0, 4.0)
TARGET_DB = -70.0
LOADING_FACTORS = (0.1, 10.0)
CELLS = 96
R0 = 40
BLANKED = 8


# Scenes
def scene_targets(rng, n, cells, strongest_db):
    """The strongest target inside the window, three more anywhere the window reaches."""
    first, last = R0 - (n - 1), R0 + cells + n - 1
    main = R0 + int(rng.integers(0, cells))
    targets = [(main, strongest_db)]
    targets.append((main + int(rng.integers(1, n)), strongest_db - rng.uniform(3, 40)))
    for _ in range(2):
        targets.append((int(rng.integers(first, last)), rng.uniform(0, strongest_db)))
    return targets


def build_scene(n, waveform, seed, level, cells):
    rng = np.random.default_rng([n, seed, 0 if waveform == "lfm" else 1, 999 if level is None else level])
    taps = af.lfm(n) if waveform == "lfm" else af.phase_code(n, rng)
    rms = NOISE_RMS[seed % len(NOISE_RMS)]
    strongest = 20 * math.log10(af.SAMPLE_MAX / rms) if level is None else level
    n_rec = R0 + cells + n // 2
    samples = af.scene(taps, n_rec, scene_targets(rng, n, cells, strongest), rms, rng)
    return taps, samples, n_rec, rms


def error_db(result, reference):
    out = (result[0] + 1j * result[1]) / (1 << ax.OUT_FRAC)
    error = np.mean(np.abs(out - reference) ** 2)
    peak = np.max(np.abs(reference) ** 2)
    return 10 * math.log10(max(error, 1e-300) / peak)


def run_case(case):
    n, waveform, seed, level, alpha_half, gc, cells, loading = case
    taps, samples, n_rec, rms = build_scene(n, waveform, seed, level, cells)
    sigma2 = float(ax.Format(24).round(loading * rms * rms)[0])
    reference = af.apc(taps, samples, BLANKED, n_rec, R0, cells, STAGES, alpha_half, gc, sigma2)
    rows = []
    for f in WIDTHS:
        engine = ax.Engine(f, taps, sigma2, alpha_half, gc)
        result = engine.run(samples, BLANKED, n_rec, R0, cells, STAGES, every_stage=True)
        errors = [error_db(result["records"][k], reference[k]) for k in range(STAGES + 1)]
        rows.append((f, errors, result["clamps"], result["sats"]))
    return case, rows


# Sidelobe and masking cases of the float64 model
FIGURE_SEEDS = 32
FIGURE_RMS = 4.0
SWEEPS = (1.0, 0.9)


def float_figures(case):
    n, sweep, gc = case
    taps = af.lfm(n, sweep=sweep)
    # The strong target sits far enough inside the window that all its
    # neighbours within N - 1 cells are window cells at N = 32
    r0, cells = 64, 96
    n_rec = r0 + cells + 64
    strong = r0 + 40
    weak = strong + n // 2
    near = np.r_[strong - (n - 1):strong, strong + 1:strong + n] - r0
    sidelobe = np.zeros(2)
    masked = np.zeros(2)
    for seed in range(FIGURE_SEEDS):
        rng = np.random.default_rng([n, seed])
        samples = af.scene(taps, n_rec, [(strong, 50)], FIGURE_RMS, rng)
        records = af.apc(taps, samples, 0, n_rec, r0, cells, 2, 0, gc, FIGURE_RMS ** 2)
        sidelobe += [np.mean(np.abs(records[k][near]) ** 2) for k in (0, 2)]
        samples = af.scene(taps, n_rec, [(strong, 50), (weak, 10)], FIGURE_RMS, rng)
        records = af.apc(taps, samples, 0, n_rec, r0, cells, 2, 0, gc, FIGURE_RMS ** 2)
        masked += [abs(records[k][weak - r0]) ** 2 for k in (0, 2)]
    floor = FIGURE_RMS ** 2
    truth = floor * 10 ** (10 / 10) * n
    return case, 10 * np.log10(sidelobe / FIGURE_SEEDS / floor), 10 * np.log10(masked / FIGURE_SEEDS / truth)


def cases(seeds, cells):
    levels = list(LEVELS_DB) + [None]
    for n, waveform, seed, level, alpha_half, gc in itertools.product(
            SIZES, ("lfm", "code"), range(seeds), levels, (0, 1), (0, 1)):
        yield n, waveform, seed, level, alpha_half, gc, cells, 1.0


def loading_cases(seeds, cells):
    for waveform, seed, gc, loading in itertools.product(("lfm", "code"), range(seeds), (0, 1), LOADING_FACTORS):
        yield 32, waveform, seed, 60, 0, gc, cells, loading


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=12, help="scenes per level and waveform")
    parser.add_argument("--cells", type=int, default=CELLS, help="window length L")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    start = time.time()
    work = list(cases(args.seeds, args.cells)) + list(loading_cases(args.seeds, args.cells))
    work.sort(key=lambda c: -c[0])
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_case, work, chunksize=1)
        figures = pool.map(float_figures, itertools.product((16, 32), SWEEPS, (0, 1)))

    # Worst error per (F, N, class), and per GC at alpha = 1
    worst = {}
    clamps = {}
    for (n, waveform, seed, level, alpha_half, gc, cells, loading), rows in results:
        if loading != 1.0:
            for f, errors, _, _ in rows:
                worst[(f, "loading", loading)] = max(worst.get((f, "loading", loading), -math.inf), max(errors))
            continue
        scene_class = "full" if level is None else "snr"
        for f, errors, clamp_count, _ in rows:
            keys = [(f, n, scene_class)]
            if not alpha_half:
                keys.append((f, n, scene_class, gc))
            for key in keys:
                worst[key] = max(worst.get(key, -math.inf), max(errors))
            clamps[(f, n, scene_class)] = clamps.get((f, n, scene_class), 0) + clamp_count

    runs = sum(1 for case, _ in results if case[-1] == 1.0)
    print(f"{runs} scenes x {len(WIDTHS)} widths, L = {args.cells}, K = 0 .. {STAGES}, "
          f"alpha 1/2 and 1, GC 0 and 1, sigma2 = noise power per sample")
    print("Worst error power in dB below the strongest output peak (clamped cells in brackets)")
    header = (f"{'F':>3} {'N':>3} | {'<= 60 dB':>16} | {'full scale':>16} | "
              f"{'alpha=1 GC=0':>12} | {'alpha=1 GC=1':>12}")
    print(header)
    print("-" * len(header))
    for f in WIDTHS:
        for n in SIZES:
            snr = f"{-worst[(f, n, 'snr')]:6.1f} [{clamps[(f, n, 'snr')]:5d}]"
            full = f"{-worst[(f, n, 'full')]:6.1f} [{clamps[(f, n, 'full')]:5d}]"
            mmse = -worst[(f, n, "snr", 0)]
            gc = -worst[(f, n, "snr", 1)]
            print(f"{f:>3} {n:>3} | {snr:>16} | {full:>16} | {mmse:12.1f} | {gc:12.1f}")

    print()
    chosen = None
    for f in WIDTHS:
        margin = TARGET_DB - max(worst[(f, 32, "snr", gc)] for gc in (0, 1))
        missed = [n for n in SIZES if worst[(f, n, "snr")] > TARGET_DB]
        verdict = f"missed at N = {', '.join(map(str, missed))}" if missed else "met at every N"
        print(f"F = {f}: margin at N = 32, alpha = 1 is {margin:.1f} dB, target {verdict}")
        if chosen is None and not missed:
            chosen = f
    print(f"Smallest F meeting the {-TARGET_DB:.0f} dB target: {chosen}")

    print()
    print("Other loadings at N = 32, alpha = 1, GC 0 and 1, 60 dB scenes: worst dB below the peak")
    for loading in LOADING_FACTORS:
        row = ", ".join(f"F = {f}: {-worst[(f, 'loading', loading)]:.1f}" for f in WIDTHS)
        print(f"sigma2 = {loading:g} x noise power: {row}")

    print()
    print(f"Float64 model, LFM, K = 2, alpha = 1, {FIGURE_SEEDS} seeds, noise {FIGURE_RMS:g} LSB rms")
    print("Sidelobes: mean power within N-1 cells of a 50 dB target, dB above the MF noise floor")
    print("Masking: mean power of a 10 dB target N/2 cells away, dB against its true power")
    header = f"{'N':>3} {'sweep':>5} {'GC':>2} | {'sidelobe K=0':>12} {'K=2':>6} | {'masked K=0':>10} {'K=2':>6}"
    print(header)
    print("-" * len(header))
    for (n, sweep, gc), sidelobe, masked in figures:
        print(f"{n:>3} {sweep:5.2f} {gc:>2} | {sidelobe[0]:12.1f} {sidelobe[1]:6.1f} | "
              f"{masked[0]:10.1f} {masked[1]:6.2f}")
    print(f"Run time {time.time() - start:.0f} s on {args.jobs} processes")
    return 0 if chosen is not None else 1


if __name__ == "__main__":
    sys.exit(main())
