#!/usr/bin/env python3
# Boundary accuracy of the time stamp against the floating-point estimator

import argparse
import concurrent.futures as futures
import math
import time
from pathlib import Path

import numpy as np

import target_common as common
import target_long_sf
from snf_model import fine, floating, stamp

REQUIRED_POINTS = 3.0
MODEL_BURSTS = 20000

# Per-path chip SNR of the rake target: BER 1e-3 of ideal DQPSK with the two paths combined
RAKE_SNR = float(floating.chip_snr_from_ebn0(floating.ebn0_for_ber(1e-3, True) - 10 * math.log10(2), 16, True))


def point_sf1000(bursts, seed):
    return ["+test=burst", "+dqpsk=1", "+sf=1000", "+rate=1.0", "+snr=-6", "+uw_length=8", "+data=16",
            f"+bursts={bursts}", f"+lead_chips={seed * 37 % 1000}", "+max_errors=1000000",
            "+allow_uw_miss=1", "+write_samples=0"]


def point_long(sf, snr):
    return lambda bursts, seed: target_long_sf.plusargs(sf, snr) + ["+write_samples=0"]


def point_two_paths(bursts, seed):
    return ["+test=burst", "+dqpsk=1", "+sf=16", "+rate=1.0", "+paths=2", "+delay0=0", "+delay1=3",
            "+gain1=1.0", f"+snr={RAKE_SNR:.3f}", "+data=5", f"+bursts={bursts}", "+max_errors=1000000",
            "+allow_uw_miss=1", "+write_samples=0"]


# Name, SF, modulation, chip SNR per path, path gains and delays in chips, data symbols,
# bursts per simulation, plusargs
POINTS = [
    ("sf1000", 1000, True, -6.0, [1.0], [0], 16, 10, point_sf1000),
    ("sf4096", 4096, False, -12.0, [1.0], [0], 8, 1, point_long(4096, -12.0)),
    ("sf65536", 65536, False, -15.0, [1.0], [0], 3, 1, point_long(65536, -15.0)),
    ("sf16_two_paths", 16, True, RAKE_SNR, [1.0, 1.0], [0, 3], 5, 10, point_two_paths),
]


def model_errors(sf, dqpsk, snr, gains, delays, data, fingers, rng, visible=False):
    """Boundary errors of the floating-point estimator for random data on the point's channel.

    With visible, only the boundaries the bank can sum take part: 1 to F - 1, with F the frame
    point's symbol. The decisions of F and later come after the frame point.
    """
    size = (MODEL_BURSTS, data)
    steps = rng.integers(0, 4, size=size) if dqpsk else 2 * rng.integers(0, 2, size=size)
    quarters = np.cumsum(steps, axis=1) % 4
    if visible:
        frame = fine.BoundaryBank(sf, dqpsk, data).frame_symbol
        quarters = quarters[:, :max(1, frame)]
    return stamp.chip_errors(snr, gains, delays, list(range(fingers)), quarters, rng)


def measure(binary, folder, point, bursts, jobs, rng):
    name, sf, dqpsk, snr, gains, delays, data, per_run, plusargs = point
    runs = max(1, math.ceil(bursts / per_run))
    seeds = list(range(1001, 1001 + runs))
    started = time.time()
    print(f"target_stamp: {name}: {runs} simulations of {min(per_run, bursts)} bursts", flush=True)
    with futures.ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(lambda s: common.run_one(binary, folder / name / str(s), s,
                                                         plusargs(min(per_run, bursts), s)), seeds))
    seconds = time.time() - started
    broken = [s for s, r in zip(seeds, results) if not r["ok"]]
    if broken:
        raise SystemExit(f"{name}: runs for seeds {broken} ended without a scoreboard summary "
                         f"(see {folder / name}/<seed>/sim.log)")

    sent = sum(r["bursts"] for r in results)
    found = [b for r in results for b in r["boundaries"]]
    outside = [b for b in found if not common.within_bound(b)]
    count = max(1, len(found))

    # Model at the same point, with as many fingers as each matched report had
    errors = []
    for fingers in sorted({min(b["fingers"], len(gains)) for b in found} or {1}):
        share = sum(min(b["fingers"], len(gains)) == fingers for b in found) / count if found else 1.0
        drawn = model_errors(sf, dqpsk, snr, gains, delays, data, fingers, rng)
        errors.append(drawn[:max(1, int(round(share * drawn.size)))])
    errors = np.concatenate(errors)
    figure = stamp.percentile_chips(errors)
    visible = model_errors(sf, dqpsk, snr, gains, delays, data,
                           min(found[0]["fingers"], len(gains)) if found else 1, rng, visible=True)

    rtl = [100 * sum(test(b["phase"]) for b in found) / count
           for test in (lambda e: e == 0, lambda e: abs(e) <= 1, lambda e: abs(e) <= figure)]
    model = [100 * np.mean(errors == 0), 100 * np.mean(np.abs(errors) <= 1),
             100 * np.mean(np.abs(errors) <= figure)]
    mean_k_rho = np.mean([b["k_rho"] for b in found]) if found else float("nan")
    print(f"target_stamp: {name}: model on the boundaries the bank can sum (1 to F - 1) "
          f"{100 * np.mean(visible == 0):.1f}% on the true chip, for information", flush=True)
    print(f"target_stamp: {name}: {sent} bursts sent, {len(found)} matched, mean K rho {mean_k_rho:.2f}, "
          f"{seconds:.0f} s ({seconds / max(1, sent):.1f} s a burst with {jobs} jobs)", flush=True)
    print(f"target_stamp: {name}: on the true chip RTL {rtl[0]:.1f}% model {model[0]:.1f}%, "
          f"within one chip RTL {rtl[1]:.1f}% model {model[1]:.1f}%, within the 99.9% figure of "
          f"{figure} chips RTL {rtl[2]:.1f}% model {model[2]:.1f}%, {len(outside)} outside the "
          f"per-burst bound", flush=True)
    ok = bool(found) and abs(rtl[0] - model[0]) <= REQUIRED_POINTS and not outside
    return {"ok": ok, "seconds_per_burst": seconds / max(1, sent)}


def main():
    parser = argparse.ArgumentParser(description="time stamp boundary accuracy against the model")
    parser.add_argument("--bursts", type=int, default=1000, help="bursts per point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--points", nargs="*", default=[p[0] for p in POINTS])
    parser.add_argument("--binary", help="an existing tb_top build to use")
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    parser.add_argument("--seed", type=int, default=1, help="seed of the model's Monte Carlo")
    args = parser.parse_args()

    folder = Path(args.build)
    print(f"target_stamp: measuring commit {common.commit()}, {args.bursts} bursts per point, "
          f"model {MODEL_BURSTS} bursts per point, rake SNR {RAKE_SNR:.2f} dB per path", flush=True)
    binary = Path(args.binary) if args.binary else common.build(folder)
    rng = np.random.default_rng(args.seed)
    outcome = {}
    for point in POINTS:
        if point[0] in args.points:
            outcome[point[0]] = measure(binary, folder, point, args.bursts, args.jobs, rng)
    for name, result in outcome.items():
        hours = result["seconds_per_burst"] * 1000 / 3600
        print(f"target_stamp: {name}: {'pass' if result['ok'] else 'FAIL'}, 1,000 bursts take about "
              f"{hours:.1f} h at the same parallelism")
    ok = all(r["ok"] for r in outcome.values())
    print(f"target_stamp: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
