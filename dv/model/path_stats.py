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
PATH_IN_SHIFT = fixed.path_in_shift(4)
MAG_SHIFT = 8
PERIOD = 1023
CHECK_RATE = 1e-3
RUN_CHIPS = 1024
SLOT_RUN_CHIPS = 2048
# A run in REACQ correlates an eighth of those chips
REACQ_SHARE = 8
# Whole-chip bias of the mean cell that runs with a symbol in every segment allow for
SLOT_BIAS = 9 / 8
ROLLOFF = 0.35
PULSE_CHIPS = 8


def run_dwells(sf, window, length, reacq=False):
    """Dwells K of a path run, as channel control chooses them (snf_dwell_span), in TRACK or in
    REACQ."""
    slots = fixed.path_slots(sf, window)
    if slots:
        per_dwell = min(length // fixed.SEGMENT_CHIPS, window // 2 // sf)
        chips = per_dwell * sf
        need = SLOT_RUN_CHIPS
    else:
        chips = min(sf, length)
        need = RUN_CHIPS
    if reacq:
        need //= REACQ_SHARE
    most = 32
    for limit, cap in ((256, 16), (512, 8), (1024, 4)):
        if window > limit:
            most = cap
    dwells = 1
    while dwells * chips < need and dwells < most:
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


def raised_cosine(t, rolloff=ROLLOFF):
    t = np.asarray(t, dtype=float)
    edge = np.isclose(np.abs(2 * rolloff * t), 1.0)
    safe = np.where(edge, 0.0, t)
    out = np.sinc(safe) * np.cos(math.pi * rolloff * safe) / (1 - (2 * rolloff * safe) ** 2)
    return np.where(edge, math.pi / 4 * np.sinc(1 / (2 * rolloff)), out)


def signal(rng, code, sf, size, first_phase, paths, snr_db, pulse, preamble=False):
    """Samples of the main path (delay 0) and further (delay in chips, gain) paths in noise,
    at the AGC target, with random QPSK data on every symbol, or unmodulated symbols for a
    preamble. Sample 2i holds chip i of the main path, whose code phase is first_phase + i.
    Chips are rectangular, two samples each, or shaped by a raised cosine (the transmit and
    receive root raised cosines together)."""
    noise = 10.0 ** (-snr_db / 10.0)
    chips = size // 2 + 64
    phases = first_phase + np.arange(-64, chips - 64)
    # Data for an early path as well
    early = max([0] + [-delay for delay, _ in paths or []])
    data = np.exp(0.5j * math.pi * rng.integers(0, 4, (phases.size + early) // sf + 2))
    if preamble:
        data = np.ones_like(data)
    taps = raised_cosine(np.arange(-2 * PULSE_CHIPS, 2 * PULSE_CHIPS + 1) / 2.0)
    total = np.zeros(size, dtype=complex)
    power = noise
    for delay, gain in paths:
        if pulse == "rc":
            phase = phases[0] + np.arange(chips) - delay
            chip = 1 - 2 * code[phase % code.size].astype(float)
            symbol = data[np.floor_divide(phase, sf) - np.floor_divide(phases[0], sf)]
            train = np.zeros(2 * chips, dtype=complex)
            train[0::2] = chip * symbol
            shaped = np.convolve(train, taps)[2 * PULSE_CHIPS:]
            path = shaped[128:128 + size]
        else:
            phase = phases[0] + np.arange(size) // 2 - delay + 64
            chip = 1 - 2 * code[phase % code.size].astype(float)
            symbol = data[np.floor_divide(phase, sf) - np.floor_divide(phases[0], sf)]
            path = chip * symbol
        total += gain * path * np.exp(1j * rng.uniform(0, 2 * math.pi)) ** (delay != 0)
        power += gain * gain
    total += math.sqrt(noise / 2) * (rng.normal(size=size) + 1j * rng.normal(size=size))
    total *= math.sqrt(AGC_POWER / power)
    return total.real.round().astype(np.int64), total.imag.round().astype(np.int64)


def one_run(rng, code, sf, window, segments, dwells, paths=None, snr_db=None, pulse="rect",
            whole=False):
    run = fixed.AcqRun(code, segments, window, MAG_SHIFT, path_mode=True, sf=sf, whole=whole)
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
        re, im = signal(rng, code, sf, size, main_phase, paths, snr_db, pulse, preamble=whole)
    else:
        sigma = math.sqrt(AGC_POWER / 2)
        re = rng.normal(0.0, sigma, size).round().astype(np.int64)
        im = rng.normal(0.0, sigma, size).round().astype(np.int64)
    buffer = fixed.SampleBuffer.from_samples(np.arange(size), re, im, PATH_IN_SHIFT)
    cells = run.list_cells(run.run(buffer, starts))
    mean = fixed.noise_sum(cells) / (16.0 * window)
    return cells[:, 0] / mean


def measure(sf, window, segments, runs, seed, dwells=None, whole=False, period=PERIOD):
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, period)
    length = segments * fixed.SEGMENT_CHIPS
    dwells = 1 if whole else dwells or run_dwells(sf, window, length)
    distinct, summed = (1, 1) if whole else distinct_symbols(sf, window, length, dwells)
    ratios = np.concatenate([one_run(rng, code, sf, window, segments, dwells, whole=whole)
                             for _ in range(runs)])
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
    """Threshold of a path run as channel control takes it: base x c_n for the power of two n
    at or below the run's symbol count, from the tail at e^PFA_LOG of a real sum of n symbols
    (Gamma of shape n/2), times SLOT_BIAS with a symbol in every segment."""
    slots = fixed.path_slots(sf, window)
    per_dwell = min(length // fixed.SEGMENT_CHIPS, window // 2 // sf) if slots else 1
    n = 1 << int(math.log2(dwells * per_dwell))
    if n <= 2:
        return base, n
    shape = n / 2
    scale = math.ceil(stats.gamma.isf(math.exp(PFA_LOG), shape, scale=1.0 / shape) / 10.0 * 65536)
    if slots:
        scale = math.ceil(scale * SLOT_BIAS)
    return math.ceil(base * 256 * scale / 65536) / 256, n


def detect(sf, window, segments, runs, seed, dwells, delay, gain, snr_db, pulse, whole=False,
           period=PERIOD, reacq=False):
    """Share of runs whose path cell passes, and of runs where a cell 2 chips or more from both
    paths passes, at the table threshold. A preamble run (whole) is one dwell of the whole
    reference on unmodulated symbols, tested against the threshold of one symbol. A REACQ run
    (reacq) looks for the tracked path alone, back delay chips from where it faded, with the
    dwells and threshold of a run in REACQ."""
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, period)
    length = segments * fixed.SEGMENT_CHIPS
    if whole:
        dwells = 1
        thresh, n = 10.0, 1
    else:
        dwells = dwells or run_dwells(sf, window, length, reacq)
        thresh, n = table_thresh(sf, window, length, dwells)
    paths = [(delay, 1.0)] if reacq else [(0, 1.0), (delay, gain)]
    centre = window // 2
    far = np.ones(window, dtype=bool)
    for where in (centre, centre + 2 * delay):
        far[max(0, where - 3):where + 4] = False
    found = 0
    false = 0
    stray = 0.0
    cells = []
    for _ in range(runs):
        ratios = one_run(rng, code, sf, window, segments, dwells, paths, snr_db, pulse, whole)
        stray = max(stray, ratios[far].max())
        cells.append(ratios[centre + 2 * delay])
        found += ratios[centre + 2 * delay] >= thresh
        false += (ratios[far] >= thresh).any()
    cells = np.array(cells)
    return {"sf": sf, "dwells": dwells, "n": n, "thresh": thresh, "pd": found / runs,
            "false": false / runs, "cell": cells.mean(), "low": cells.min(), "high": cells.max(),
            "stray": stray}


def whole_chip(sf, window, segments, runs, seed, dwells, snr_db, pulse, period=PERIOD):
    """Whole-chip and half-chip cells over the mean cell, 1.5 chips or more from one path."""
    rng = np.random.default_rng(seed)
    code = rng.integers(0, 2, period)
    dwells = dwells or run_dwells(sf, window, segments * fixed.SEGMENT_CHIPS)
    offsets = np.arange(window)
    far = np.abs(offsets - window // 2) > 6
    whole = []
    half = []
    for _ in range(runs):
        ratios = one_run(rng, code, sf, window, segments, dwells, [(0, 1.0)], snr_db, pulse)
        whole.append(ratios[far & (offsets % 2 == 0)])
        half.append(ratios[far & (offsets % 2 == 1)])
    whole = np.concatenate(whole)
    half = np.concatenate(half)
    return {"sf": sf, "dwells": dwells, "whole": whole.mean(), "whole_high": whole.max(),
            "half": half.mean(), "half_high": half.max()}


def main():
    global PATH_IN_SHIFT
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
    parser.add_argument("--pulse", choices=("rect", "rc"), default="rect")
    parser.add_argument("--period", type=int, default=PERIOD, help="period of the random code in chips")
    parser.add_argument("--preamble", action="store_true",
                        help="a preamble run: one dwell of the whole reference on the preamble")
    parser.add_argument("--reacq", action="store_true",
                        help="REACQ runs: the tracked path alone, back --delay chips away")
    parser.add_argument("--one-path", action="store_true",
                        help="measure whole-chip and half-chip cells beside a single path")
    parser.add_argument("--in-shift", type=int, default=None,
                        help="requantization shift of the path runs (default that of the run's kind at "
                             "the reset IN_SHIFT, one more for --preamble)")
    args = parser.parse_args()
    PATH_IN_SHIFT = args.in_shift if args.in_shift is not None else fixed.path_in_shift(4, args.preamble)

    if args.one_path:
        print(f"path runs with one path, chip SNR {args.snr} dB, {args.pulse} pulse: N {args.window}, "
              f"M {args.segments * 64}, {args.runs} runs")
        print(f"{'SF':>6} {'K':>3} {'whole':>6} {'high':>6} {'half':>6} {'high':>6}")
        for sf in args.sf:
            r = whole_chip(sf, args.window, args.segments, args.runs, args.seed + sf, args.dwells,
                           args.snr, args.pulse, args.period)
            print(f"{r['sf']:>6} {r['dwells']:>3} {r['whole']:>6.3f} {r['whole_high']:>6.3f} "
                  f"{r['half']:>6.3f} {r['half_high']:>6.3f}", flush=True)
        return

    kind = "preamble runs" if args.preamble else "REACQ runs" if args.reacq else "path runs"
    if args.delay or args.reacq:
        if args.reacq:
            print(f"{kind} with the path back {args.delay} chips from where it faded, "
                  f"chip SNR {args.snr} dB: N {args.window}, M {args.segments * 64}, {args.runs} runs")
        else:
            print(f"{kind} with a second path {args.delay} chips behind at gain {args.gain}, "
                  f"chip SNR {args.snr} dB: N {args.window}, M {args.segments * 64}, {args.runs} runs")
        print(f"{'SF':>6} {'K':>3} {'n':>4} {'T':>6} {'Pd':>6} {'false':>6} {'cell':>6} {'low':>6} {'high':>6} {'stray':>6}")
        for sf in args.sf:
            r = detect(sf, args.window, args.segments, args.runs, args.seed + sf, args.dwells,
                       args.delay, args.gain, args.snr, args.pulse, args.preamble, args.period,
                       args.reacq)
            print(f"{r['sf']:>6} {r['dwells']:>3} {r['n']:>4} {r['thresh']:>6.3f} {r['pd']:>6.2f} "
                  f"{r['false']:>6.2f} {r['cell']:>6.3f} {r['low']:>6.3f} {r['high']:>6.3f} "
                  f"{r['stray']:>6.3f}", flush=True)
        return

    print(f"{kind}, cells on noise: N {args.window}, M {args.segments * 64}, {args.runs} runs a setting")
    print(f"{'SF':>6} {'K':>3} {'distinct':>8} {'summed':>6} {'mean':>6} {'k':>7} "
          f"{'T(e^-10)':>8} {'T(1e-3)':>8} {'seen':>8}")
    for sf in args.sf:
        r = measure(sf, args.window, args.segments, args.runs, args.seed + sf, args.dwells,
                    args.preamble, args.period)
        print(f"{r['sf']:>6} {r['dwells']:>3} {r['distinct']:>8} {r['summed']:>6} {r['mean']:>6.3f} "
              f"{r['shape']:>7.1f} {r['thresh']:>8.3f} {r['check']:>8.3f} {r['seen']:>8.1e}", flush=True)


if __name__ == "__main__":
    main()
