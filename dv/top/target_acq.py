#!/usr/bin/env python3
# Acquisition Pd and false-alarm target against the floating model

import argparse
import math
import re
import time
from pathlib import Path

import target_common as common
from snf_model import floating

TARGET_PD = 0.9
PFA = 1e-4
MARGIN_DB = 1.0
SEGMENTS = 16
SF = 256

# Carrier offset in bins and timing error in chips of each point
POINTS = {
    "bin_centre": (0.0, 0.0),
    "bin_edge": (0.5, 0.0),
    "bin_edge_quarter_chip": (0.5, 0.25),
}
SEED_BASE = {"bin_centre": 10000, "bin_edge": 20000, "bin_edge_quarter_chip": 30000, "noise": 40000}

# The rail rms after the chip filter is about 256 LSB, so a shift of 7 puts it at 2 LSB of the
# 4-bit requantizer. The reset shift of 4 would clip the noise to nearly one bit.
IN_SHIFT = 7

# Long code, triggered search, one dwell of 2,048 offsets, one level. Burst 0 starts at sample 0
# and each later burst follows the guard after the one before it, so the first M chips of every
# burst complete inside the first dwell after the search (re)starts, and one cell sees each
# preamble. DBPSK at SF 256 keeps the unique word readable at the low chip SNR of these points.
# The preamble of 12 symbols leaves 2,048 chips after the first M for the rest of the dwell, the
# hand-off and four FLL dumps.
COMMON = ["+test=burst", "+dqpsk=0", f"+sf={SF}", "+rate=1.0", "+triggered=1", "+degree=18", "+poly_a=81",
          "+fill_a=3ffff", "+poly_b=27", "+fill_b=1", "+period=262143", f"+segments={SEGMENTS}",
          f"+in_shift={IN_SHIFT}", "+levels=1", "+k1=1", "+fll_dumps=4", f"+dump_chips={SF}",
          "+preamble=12", "+uw_length=16", "+uw_timeout=30", "+data=2", "+first_gap=0",
          "+gap=0", "+allow_uw_miss=1", "+max_errors=1000000", "+drain=20000", "+write_samples=0"]
WINDOW_PD = 2048

# A report belongs to a burst when its time stamp is within half a symbol of the burst's data
# symbol 0. The scoreboard's own match (2 samples) is not used, because the time stamp is off by
# up to about 14 samples at SF 256.
MATCH_SAMPLES = SF
STAMP = re.compile(r"time stamp (\d+) is [\d.]+ samples|, stamp (\d+) \(")
DATA0 = re.compile(r"^data0 (\d+) 0 ([\d.]+)$", re.M)

# Noise only, with a second level that never passes, so every level-1 crossing is counted
NOISE_WINDOW = 256


def received(folder):
    """Bursts of one simulation and the set of those that have a report of their own."""
    stamps = [int(a or b) for a, b in STAMP.findall((folder / "sim.log").read_text())]
    data0 = {int(b): float(t) for b, t in DATA0.findall((folder / "chan_truth.txt").read_text())}
    got = {b for b, t in data0.items() if any(abs(s - t) <= MATCH_SAMPLES for s in stamps)}
    return len(data0), got


def counted(folder):
    """Bursts that open a search on their own, and how many of them were received.

    A burst counts when the burst before it was received: the search then restarted at the end
    of that burst, and its first dwell holds the new burst's first M chips. Burst 0 never counts,
    because the filter is not yet full of samples in the first dwell after enable."""
    bursts, got = received(folder)
    eligible = [b for b in range(1, bursts) if b - 1 in got]
    return len(eligible), sum(1 for b in eligible if b in got)


def wilson(hits, trials, z=1.96):
    if trials == 0:
        return float("nan"), float("nan")
    p = hits / trials
    centre = (p + z * z / (2 * trials)) / (1 + z * z / trials)
    half = z * math.sqrt(p * (1 - p) / trials + z * z / (4 * trials * trials)) / (1 + z * z / trials)
    return centre - half, centre + half


def measure_point(binary, folder, name, threshold, args):
    freq, timing = POINTS[name]
    model_snr = floating.acq_snr_for_pd(TARGET_PD, SEGMENTS, 1, PFA, freq_bins=freq, bin_=0,
                                        timing_chips=timing)
    chip_snr = model_snr + MARGIN_DB
    plusargs = COMMON + [f"+window={WINDOW_PD}", f"+t1={threshold:x}", f"+freq={freq}",
                         f"+delay0={timing}", f"+snr={chip_snr:.3f}", f"+bursts={args.per_run}"]
    print(f"target_acq: {name}: model needs {model_snr:.2f} dB chip SNR for Pd {TARGET_PD}, "
          f"running at {chip_snr:.2f} dB", flush=True)
    trials = hits = runs_done = 0
    stopped = []
    next_seed = SEED_BASE[name]
    start = time.monotonic()
    while trials < args.bursts:
        # Size the next batch from the yield of the runs so far
        per_run = trials / runs_done if runs_done else args.per_run - 1
        batch = max(args.jobs, min(4 * args.jobs, math.ceil((args.bursts - trials) / max(per_run, 1.0))))
        seeds = list(range(next_seed, next_seed + batch))
        next_seed += batch
        runs = common.run_many(binary, folder, f"acq_{name}", seeds, plusargs, args.jobs, keep_assertions=True,
                                reuse=args.reuse)
        for seed, run in zip(seeds, runs):
            # A run stopped by an RTL assertion is reported and not counted
            if run["assertion"]:
                stopped.append(seed)
                print(f"target_acq: {name}: seed {seed} stopped on: {run['assertion']}", flush=True)
                continue
            n, d = counted(folder / f"acq_{name}" / str(seed))
            trials += n
            hits += d
        runs_done += batch
        print(f"target_acq: {name}: {hits} of {trials} counted bursts received after {runs_done} runs "
              f"({time.monotonic() - start:.0f} s)", flush=True)
    pd = hits / trials
    low, high = wilson(hits, trials)
    ok = pd >= TARGET_PD
    print(f"target_acq: {name}: measured Pd {pd:.3f} ({hits} of {trials}, 95% {low:.3f} to {high:.3f}) "
          f"at {chip_snr:.2f} dB chip SNR, target Pd >= {TARGET_PD} at the model's SNR + {MARGIN_DB} dB: "
          f"{'PASS' if ok else 'FAIL'}", flush=True)
    if stopped:
        print(f"target_acq: {name}: {len(stopped)} of {runs_done} runs stopped on an RTL assertion and are "
              f"not counted (seeds {stopped})", flush=True)
    return ok and not stopped


def measure_noise(binary, folder, threshold, args):
    plusargs = ["+test=noise", "+rate=1.0", "+bursts=0", "+triggered=1", "+degree=18", "+poly_a=81", "+fill_a=3ffff",
                "+poly_b=27", "+fill_b=1", "+period=262143", f"+segments={SEGMENTS}",
                f"+in_shift={IN_SHIFT}", f"+window={NOISE_WINDOW}", "+levels=2", "+k1=1", "+k2=1",
                f"+t1={threshold:x}", "+t2=ffff", f"+noise_samples={args.noise_samples}",
                "+write_samples=0"]
    seeds = list(range(SEED_BASE["noise"], SEED_BASE["noise"] + args.noise_runs))
    print(f"target_acq: noise: {args.noise_runs} runs of {args.noise_samples} samples, "
          f"window {NOISE_WINDOW}, threshold 0x{threshold:04x}", flush=True)
    runs = common.run_many(binary, folder, "acq_noise", seeds, plusargs, args.jobs, keep_assertions=True)
    for seed, run in zip(seeds, runs):
        if run["assertion"]:
            print(f"target_acq: noise: seed {seed} stopped on: {run['assertion']}", flush=True)
    runs = [r for r in runs if not r["assertion"]]
    rounds = common.total(runs, "rounds")
    cells = common.total(runs, "cells")
    crossings = common.total(runs, "crossings")
    if cells == 0:
        raise SystemExit("target_acq: noise: no search round finished, the false-alarm rate cannot be shown")
    rate = crossings / cells
    low, high = wilson(crossings, cells)
    # The rate is over the target only when its whole 95% interval is
    ok = low <= PFA
    print(f"target_acq: noise: {crossings} level-1 crossings in {cells} cells ({rounds} search rounds), "
          f"{rate:.2e} per cell (95% {low:.2e} to {high:.2e}), target {PFA:.0e}: "
          f"{'PASS' if ok else 'FAIL'}", flush=True)
    print("target_acq: noise: crossings are peak-list entries over the threshold, so cells of one "
          "offset and cells within two offsets of a stronger one count once", flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser(description="Pd 0.9 at 1e-4 false alarms per cell within 1 dB of the model")
    parser.add_argument("--bursts", type=int, default=1000, help="counted bursts per point")
    parser.add_argument("--per-run", type=int, default=25, help="bursts per simulation")
    parser.add_argument("--jobs", type=int, default=common.DEFAULT_JOBS)
    parser.add_argument("--points", nargs="*", default=list(POINTS) + ["noise"],
                        choices=list(POINTS) + ["noise"])
    parser.add_argument("--noise-runs", type=int, default=6)
    parser.add_argument("--noise-samples", type=int, default=400000)
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    parser.add_argument("--no-build", action="store_true", help="use the binary already in --build")
    parser.add_argument("--reuse", action="store_true",
                        help="take finished runs of the same command from an interrupted measurement")
    args = parser.parse_args()

    folder = Path(args.build)
    print(f"target_acq: measuring commit {common.commit()}", flush=True)
    binary = folder / "Vtb_top" if args.no_build else common.build(folder)
    if not binary.is_file():
        raise SystemExit(f"target_acq: no binary {binary}")
    threshold = floating.acq_threshold_register(1, PFA)
    print(f"target_acq: threshold 0x{threshold:04x} for {PFA:.0e} per cell, M {64 * SEGMENTS}, "
          f"one dwell, in_shift {IN_SHIFT}", flush=True)
    failed = False
    for name in args.points:
        if name == "noise":
            failed |= not measure_noise(binary, folder, threshold, args)
        else:
            failed |= not measure_point(binary, folder, name, threshold, args)
    print(f"target_acq: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
