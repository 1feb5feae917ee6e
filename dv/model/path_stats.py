#!/usr/bin/env python3
# Path-mode cell statistics

import argparse
import math
import sys
from pathlib import Path

import numpy as np
from scipy import stats

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fixed  # noqa: E402

PFA_LOG = -10.0
AGC_POWER = 0x0400 * 256
PATH_IN_SHIFT = 4 + 2
MAG_SHIFT = 8
PERIOD = 1023
CHECK_RATE = 1e-3
RUN_CHIPS = 1024


def run_dwells(sf, window, length):
    """Dwells K of a path run, as channel control chooses them (snf_dwell_span)."""
    slots = fixed.path_slots(sf, window)
    if slots:
        per_dwell = min(length // fixed.SEGMENT_CHIPS, window // 2 // sf)
        chips = per_dwell * sf
    else:
        chips = min(sf, length)
    most = 32
    for limit, cap in ((256, 16), (512, 8), (1024, 4)):
        if window > limit:
            most = cap
    dwells = 1
    while dwells * chips < RUN_CHIPS and dwells < most:
        dwells *= 2
    return dwells


def distinct_symbols(sf, window, length, dwells):
    """Symbols of distinct reference chips in a run, and all symbols summed."""
    slots = fixed.path_slots(sf, window)
    if not slots:
        return dwells, dwells
    step = fixed.path_anchor_step(sf, window, length)
    seen = []
    for d in range(dwells):
        slot = d % slots
        for segment in range(length // fixed.SEGMENT_CHIPS):
            seen.append(d * step + segment * fixed.SEGMENT_CHIPS + slot * sf)
    return len(set(seen)), len(seen)


def signal(rng, code, sf, size, first_phase, paths, snr_db):
    """Samples of the main path (delay 0) and further (delay in chips, gain) paths in noise,
    at the AGC target. Chips are rectangular, two samples each, with random QPSK data on
    every symbol. Sample 2i holds chip i of the main path, whose code phase is first_phase + i."""
    noise = 10.0 ** (-snr_db / 10.0)
    chips = size // 2 + 64
    phases = first_phase + np.arange(-64, chips - 64)
    data = np.exp(0.5j * math.pi * rng.integers(0, 4, phases.size // sf + 2))
    total = np.zeros(size, dtype=complex)
    power = noise
    for delay, gain in paths:
        index = np.arange(size) // 2 - delay + 64
        chip = 1 - 2 * code[phases[index] % code.size].astype(float)
        symbol = data[np.floor_divide(phases[index], sf) - np.floor_divide(phases[0], sf)]
        total += gain * chip * symbol * np.exp(1j * rng.uniform(0, 2 * math.pi)) ** (delay != 0)
        power += gain * gain
    total += math.sqrt(noise / 2) * (rng.normal(size=size) + 1j * rng.normal(size=size))
    total *= math.sqrt(AGC_POWER / power)
    return total.real.round().astype(np.int64), total.imag.round().astype(np.int64)


def one_run(rng, code, sf, window, segments, dwells, paths=None, snr_db=None):
    run = fixed.AcqRun(code, segments, window, MAG_SHIFT, path_mode=True, sf=sf)
    step = fixed.path_anchor_step(sf, window, run.length)
    first = 2 * run.length
    # Start the reference on a symbol boundary of the unwrapped code phase
    ref = 17 * sf
    starts = [(first + 2 * step * d, (ref + step * d) % code.size) for d in range(dwells)]
    last = starts[-1][0] + window + 4
    size = last + 8
    if paths:
        # Put the main path's chip of phase ref + M - 1 on offset N/2 of the first dwell
        main_phase = ref + run.length - 1 - (first + window // 2) // 2
        re, im = signal(rng, code, sf, size, main_phase, paths, snr_db)
    else:
        sigma = math.sqrt(AGC_POWER / 2)
        re = rng.normal(0.0, sigma, size).round().astype(np.int64)
        im = rng.normal(0.0, sigma, size).round().astype(np.int64)
    buffer = fixed.SampleBuffer.from_samples(np.arange(size), re, im, PATH_IN_SHIFT)
    cells = run.list_cells(run.run(buffer, starts))
    mean = fixed.noise_sum(cells) / (16.0 * window)
    return cells[:, 0] / mean


def measure(sf, window, segments, runs, seed, dwells=None):
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, PERIOD)
    length = segments * fixed.SEGMENT_CHIPS
    dwells = dwells or run_dwells(sf, window, length)
    distinct, summed = distinct_symbols(sf, window, length, dwells)
    ratios = np.concatenate([one_run(rng, code, sf, window, segments, dwells) for _ in range(runs)])
    mean = ratios.mean()
    shape = mean * mean / ratios.var()
    thresh = stats.gamma.isf(math.exp(PFA_LOG), shape, scale=mean / shape)
    check = stats.gamma.isf(CHECK_RATE, shape, scale=mean / shape)
    seen = float((ratios >= check).mean())
    return {
        "sf": sf, "dwells": dwells, "distinct": distinct, "summed": summed, "cells": ratios.size,
        "mean": mean, "shape": shape, "thresh": thresh, "check": check, "seen": seen,
    }


def table_thresh(sf, window, length, dwells, base=10.0):
    """Threshold of a path run as channel control takes it: base x c_n for the power of two
    at or below the run's symbol count, from the complex Gamma tail at e^PFA_LOG."""
    slots = fixed.path_slots(sf, window)
    per_dwell = min(length // fixed.SEGMENT_CHIPS, window // 2 // sf) if slots else 1
    n = 1 << int(math.log2(dwells * per_dwell))
    scale = math.ceil(stats.gamma.isf(math.exp(PFA_LOG), n, scale=1.0 / n) / 10.0 * 65536)
    return math.ceil(base * 256 * min(scale, 65536) / 65536) / 256, n


def detect(sf, window, segments, runs, seed, dwells, delay, gain, snr_db):
    """Share of runs whose path cell passes, and of runs where a cell 2 chips or more from both
    paths passes, at the table threshold."""
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, PERIOD)
    length = segments * fixed.SEGMENT_CHIPS
    dwells = dwells or run_dwells(sf, window, length)
    thresh, n = table_thresh(sf, window, length, dwells)
    centre = window // 2
    far = np.ones(window, dtype=bool)
    for where in (centre, centre + 2 * delay):
        far[max(0, where - 3):where + 4] = False
    found = 0
    false = 0
    cells = []
    for _ in range(runs):
        ratios = one_run(rng, code, sf, window, segments, dwells, [(0, 1.0), (delay, gain)], snr_db)
        cells.append(ratios[centre + 2 * delay])
        found += ratios[centre + 2 * delay] >= thresh
        false += (ratios[far] >= thresh).any()
    cells = np.array(cells)
    return {"sf": sf, "dwells": dwells, "n": n, "thresh": thresh, "pd": found / runs,
            "false": false / runs, "cell": cells.mean(), "low": cells.min(), "high": cells.max()}


def main():
    parser = argparse.ArgumentParser(description="Path-mode cells of the fixed-point model")
    parser.add_argument("--runs", type=int, default=200)
    parser.add_argument("--sf", type=int, nargs="*", default=[4, 8, 16, 32, 64, 10, 100, 200, 300, 600, 1000])
    parser.add_argument("--window", type=int, default=256)
    parser.add_argument("--segments", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dwells", type=int, default=0, help="dwells of every run (default as channel control)")
    parser.add_argument("--delay", type=int, default=0, help="second path's delay in chips")
    parser.add_argument("--gain", type=float, default=0.5)
    parser.add_argument("--snr", type=float, default=12.0, help="chip SNR of the main path in dB")
    args = parser.parse_args()

    if args.delay:
        print(f"path runs with a second path {args.delay} chips behind at gain {args.gain}, "
              f"chip SNR {args.snr} dB: N {args.window}, M {args.segments * 64}, {args.runs} runs")
        print(f"{'SF':>6} {'K':>3} {'n':>4} {'T':>6} {'Pd':>6} {'false':>6} {'cell':>6} {'low':>6} {'high':>6}")
        for sf in args.sf:
            r = detect(sf, args.window, args.segments, args.runs, args.seed + sf, args.dwells,
                       args.delay, args.gain, args.snr)
            print(f"{r['sf']:>6} {r['dwells']:>3} {r['n']:>4} {r['thresh']:>6.3f} {r['pd']:>6.2f} "
                  f"{r['false']:>6.2f} {r['cell']:>6.3f} {r['low']:>6.3f} {r['high']:>6.3f}", flush=True)
        return

    print(f"path cells on noise: N {args.window}, M {args.segments * 64}, {args.runs} runs a setting")
    print(f"{'SF':>6} {'K':>3} {'distinct':>8} {'summed':>6} {'mean':>6} {'k':>7} "
          f"{'T(e^-10)':>8} {'T(1e-3)':>8} {'seen':>8}")
    for sf in args.sf:
        r = measure(sf, args.window, args.segments, args.runs, args.seed + sf, args.dwells)
        print(f"{r['sf']:>6} {r['dwells']:>3} {r['distinct']:>8} {r['summed']:>6} {r['mean']:>6.3f} "
              f"{r['shape']:>7.1f} {r['thresh']:>8.3f} {r['check']:>8.3f} {r['seen']:>8.1e}", flush=True)


if __name__ == "__main__":
    main()
