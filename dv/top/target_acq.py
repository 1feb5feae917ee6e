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
          "+gap=0", "+allow_uw_miss=1", "+max_errors=1000000", "+drain=20000", "+write_samples=0",
          "+handoff_trace=1"]
WINDOW_PD = 2048

# A report belongs to a burst when its time stamp is within half a symbol of the burst's data
# symbol 0. The scoreboard's own match (2 samples) is not used, because the time stamp is off by
# up to about 14 samples at SF 256.
MATCH_SAMPLES = SF
STAMP = re.compile(r"time stamp (\d+) is [\d.]+ samples|, stamp (\d+) \(")
DATA0 = re.compile(r"^data0 (\d+) 0 ([\d.]+)$", re.M)
BURST = re.compile(r"^burst (\d+) start ([\d.]+) dqpsk \d+ sf (\d+) lead (\d+) preamble (\d+) uw (\d+) "
                   r"data \d+ chips (\d+)$", re.M)
HANDOFF = re.compile(r"^\[\d+\] hand-off \d+: finger 0 starts on sample (\d+), (\d+) samples after")
JUMP = re.compile(r"jump of generator 0 to phase (\d+) accepted")

# A frontend output sample is centred 16 samples back, so the acquisition engine and finger 0
# see the channel's chip c of a burst on sample start + 2c + 16
FRONTEND_CENTRE = 16

# Noise only, with a second level that never passes, so every level-1 crossing is counted
NOISE_WINDOW = 256


def received(folder):
    """Bursts of one simulation and the set of those that have a report of their own."""
    stamps = [int(a or b) for a, b in STAMP.findall((folder / "sim.log").read_text())]
    data0 = {int(b): float(t) for b, t in DATA0.findall((folder / "chan_truth.txt").read_text())}
    got = {b for b, t in data0.items() if any(abs(s - t) <= MATCH_SAMPLES for s in stamps)}
    return len(data0), got


def handoffs(folder):
    """First chip, deciding dwell end and jump phase of every hand-off, the phase None without
    +handoff_trace."""
    out = []
    phase = None
    for line in (folder / "sim.log").read_text().splitlines():
        jump = JUMP.search(line)
        if jump:
            phase = int(jump.group(1))
            continue
        handoff = HANDOFF.match(line)
        if handoff:
            first, after = int(handoff.group(1)), int(handoff.group(2))
            out.append((first, first - after, phase))
            phase = None
    return out


def counted(folder, window=WINDOW_PD, segments=SEGMENTS):
    """Score the bursts that open a search on their own.

    A burst is a trial when the burst before it was received, because the search then restarted
    at the end of that burst. Burst 0 never counts, because the filter is not yet full of samples
    in the first dwell after enable. A trial is unseen when the dwell of its first hand-off starts
    after the moment its first M chips fill the filter but less than N/2 samples later, that is,
    when the search restarted too late for its first dwell to hold the burst. An unseen burst is
    kept out of Pd and reported. A hand-off from a dwell that starts later still comes from a
    later run after a first dwell without a pass, so that burst stays a miss. A trial is detected
    when finger 0 starts on the burst's own code phase within one chip, or without the jump phase
    in the log when the burst was received."""
    bursts, got = received(folder)
    text = (folder / "chan_truth.txt").read_text()
    period = int(re.search(r"^code gold \d+ \w+ \w+ \w+ \w+ (\d+)$", text, re.M).group(1))
    data0 = {int(b): float(t) for b, t in DATA0.findall(text)}
    spans = {}
    for b, start, sf, lead, preamble, uw, chips in BURST.findall(text):
        b, start = int(b), float(start)
        chip_period = (data0[b] - start) / ((int(lead) + int(preamble) + int(uw)) * int(sf))
        spans[b] = (start, start + int(chips) * chip_period, chip_period)
    chips_m = 64 * segments
    score = {"trials": 0, "detected": 0, "unseen": 0, "missed": 0, "later_run": 0, "none": 0, "unprobed": 0,
             "unreceived": 0}
    steps = handoffs(folder)

    # Score a log from before the hand-off probe by its reports alone
    if not steps:
        score["unprobed"] = 1
        for b in range(1, bursts):
            if b - 1 in got:
                score["trials"] += 1
                score["detected" if b in got else "unreceived"] += 1
        return score

    for b in range(1, bursts):
        if b - 1 not in got:
            continue
        start, end, chip_period = spans[b]
        fill = start + (chips_m - 1) * chip_period + FRONTEND_CENTRE
        mine = [h for h in steps if start <= h[0] < end]
        if not mine:
            score["trials"] += 1
            score["none"] += 1
            continue
        first, dwell_end, phase = mine[0]
        dwell_start = dwell_end - window + 1
        if fill < dwell_start <= fill + window / 2:
            score["unseen"] += 1
            continue
        score["trials"] += 1
        if phase is None:
            own = b in got
        else:
            expected = round((first - FRONTEND_CENTRE - start) / chip_period) % period
            off = (phase - expected) % period
            own = min(off, period - off) <= 1
        if own:
            score["detected"] += 1
        elif dwell_start > fill:
            score["later_run"] += 1
        else:
            score["missed"] += 1
    return score


def wilson(hits, trials, z=1.96):
    if trials == 0:
        return float("nan"), float("nan")
    p = hits / trials
    centre = (p + z * z / (2 * trials)) / (1 + z * z / trials)
    half = z * math.sqrt(p * (1 - p) / trials + z * z / (4 * trials * trials)) / (1 + z * z / trials)
    return centre - half, centre + half


def false_alarms_met(crossings, cells):
    """The measured rate per cell, not its interval, is held against the target."""
    return cells > 0 and crossings / cells <= PFA


def self_test():
    """Check the false-alarm verdict on made-up counts."""
    cases = [(655, 6553600, True), (656, 6553600, False), (680, 6553600, False),
             (0, 6553600, True), (0, 0, False)]
    failed = 0
    for crossings, cells, expected in cases:
        got = false_alarms_met(crossings, cells)
        low, high = wilson(crossings, cells)
        failed += got != expected
        print(f"target_acq: self-test {'pass' if got == expected else 'FAIL'}: {crossings} in {cells} "
              f"cells (95% {low:.2e} to {high:.2e}) gives {'PASS' if got else 'FAIL'}, "
              f"expected {'PASS' if expected else 'FAIL'}", flush=True)
    print(f"target_acq: self-test: {len(cases) - failed} of {len(cases)} cases passed")
    return 1 if failed else 0


def point_snr(name):
    freq, timing = POINTS[name]
    model_snr = floating.acq_snr_for_pd(TARGET_PD, SEGMENTS, 1, PFA, freq_bins=freq, bin_=0,
                                        timing_chips=timing)
    return model_snr, model_snr + MARGIN_DB


def add_score(total, folder):
    for key, value in counted(folder).items():
        total[key] = total.get(key, 0) + value


def report_point(name, chip_snr, score, runs_done, stopped):
    trials, hits = score.get("trials", 0), score.get("detected", 0)
    if trials == 0:
        print(f"target_acq: {name}: no counted burst, Pd cannot be shown: FAIL", flush=True)
        return False
    pd = hits / trials
    low, high = wilson(hits, trials)
    ok = pd >= TARGET_PD
    print(f"target_acq: {name}: measured Pd {pd:.3f} ({hits} of {trials}, 95% {low:.3f} to {high:.3f}) "
          f"at {chip_snr:.2f} dB chip SNR, target Pd >= {TARGET_PD} at the model's SNR + {MARGIN_DB} dB: "
          f"{'PASS' if ok else 'FAIL'}", flush=True)
    print(f"target_acq: {name}: misses: {score.get('missed', 0)} held by the first dwell and not handed "
          f"off on their own cell, {score.get('later_run', 0)} handed off from a later run, "
          f"{score.get('none', 0)} without a hand-off, {score.get('unreceived', 0)} not received in runs "
          f"without a hand-off line", flush=True)

    # A burst the first dwell never held is a restart fault, not a detector miss
    unseen = score.get("unseen", 0)
    if unseen:
        print(f"target_acq: {name}: FAIL: {unseen} bursts not held by the first dwell, because the search "
              f"restarted more than the guard time after the burst before them; they are not in Pd",
              flush=True)
    if stopped:
        print(f"target_acq: {name}: {len(stopped)} of {runs_done} runs stopped on an RTL assertion and are "
              f"not counted (seeds {stopped})", flush=True)
    return ok and not unseen and not stopped


def measure_point(binary, folder, name, threshold, args):
    freq, timing = POINTS[name]
    model_snr, chip_snr = point_snr(name)
    plusargs = COMMON + [f"+window={WINDOW_PD}", f"+t1={threshold:x}", f"+freq={freq}",
                         f"+delay0={timing}", f"+snr={chip_snr:.3f}", f"+bursts={args.per_run}"]
    print(f"target_acq: {name}: model needs {model_snr:.2f} dB chip SNR for Pd {TARGET_PD}, "
          f"running at {chip_snr:.2f} dB", flush=True)
    score = {}
    runs_done = 0
    stopped = []
    next_seed = SEED_BASE[name]
    start = time.monotonic()
    while score.get("trials", 0) < args.bursts:
        # Size the next batch from the yield of the runs so far
        trials = score.get("trials", 0)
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
            add_score(score, folder / f"acq_{name}" / str(seed))
        runs_done += batch
        print(f"target_acq: {name}: {score.get('detected', 0)} of {score.get('trials', 0)} counted bursts "
              f"detected, {score.get('unseen', 0)} not held by the first dwell, after {runs_done} runs "
              f"({time.monotonic() - start:.0f} s)", flush=True)
    return report_point(name, chip_snr, score, runs_done, stopped)


def score_point(folder, name):
    """Score the finished runs of one point already in folder, without simulating."""
    model_snr, chip_snr = point_snr(name)
    runs = sorted((f for f in (folder / f"acq_{name}").glob("*") if (f / "sim.log").is_file()),
                  key=lambda f: int(f.name))
    print(f"target_acq: {name}: scoring {len(runs)} runs in {folder / f'acq_{name}'} at "
          f"{chip_snr:.2f} dB chip SNR", flush=True)
    score = {}
    stopped = []
    unfinished = []
    traced = 0
    for run in runs:
        parsed = common.parse((run / "sim.log").read_text(), 0)
        if parsed["assertion"]:
            stopped.append(int(run.name))
            continue
        if not parsed["ok"]:
            unfinished.append(int(run.name))
            continue
        traced += "jump of generator 0" in (run / "sim.log").read_text()
        add_score(score, run)
    if unfinished:
        print(f"target_acq: {name}: {len(unfinished)} runs have no scoreboard summary yet and are not "
              f"counted (seeds {unfinished})", flush=True)
    scored = len(runs) - len(stopped) - len(unfinished)
    if score.get("unprobed"):
        print(f"target_acq: {name}: {score['unprobed']} runs have no hand-off line, so their bursts are "
              f"scored by their reports alone and not checked against the first dwell", flush=True)
    if traced < scored:
        print(f"target_acq: {name}: {scored - traced} of {scored} runs have no jump phase in their log, so "
              f"their bursts count as detected only when received", flush=True)
    if not runs:
        print(f"target_acq: {name}: no runs to score: FAIL", flush=True)
        return False
    return report_point(name, chip_snr, score, len(runs), stopped)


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
    ok = false_alarms_met(crossings, cells)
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
    parser.add_argument("--score", metavar="FOLDER",
                        help="score the finished runs already in FOLDER without building or simulating")
    parser.add_argument("--self-test", action="store_true",
                        help="check the false-alarm verdict on made-up counts and exit")
    args = parser.parse_args()
    if args.self_test:
        return self_test()

    if args.score:
        failed = False
        for name in args.points:
            if name == "noise":
                print("target_acq: noise: not scored from folders, run the measurement", flush=True)
                failed = True
            else:
                failed |= not score_point(Path(args.score), name)
        print(f"target_acq: {'FAIL' if failed else 'PASS'}")
        return 1 if failed else 0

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
