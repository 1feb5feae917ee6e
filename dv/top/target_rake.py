#!/usr/bin/env python3
# Rake combining gain with two equal paths at BER 1e-3

import argparse
import math
from pathlib import Path

import target_common as common
from snf_model import floating

TARGET_GAIN_DB = 2.0
TARGET_BER = 1e-3
SF = 16

# Eb/N0 of each path in dB; the rake collects both paths, one finger only one
GRID = {
    "rake_one_finger": [7.0, 8.5, 10.0, 11.5, 13.0],
    "rake_fingers": [4.0, 5.5, 7.0, 8.5, 10.0],
}


def snr_for_target(points):
    """Eb/N0 at BER 1e-3 by interpolating log10(BER) between the two points around it."""
    points = sorted(points)
    for (x0, b0), (x1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BER >= b1 and b0 > 0 and b1 > 0:
            slope = (math.log10(b1) - math.log10(b0)) / (x1 - x0)
            return x0 + (math.log10(TARGET_BER) - math.log10(b0)) / slope
    return None


def main():
    parser = argparse.ArgumentParser(description="Rake gain of at least 2 dB at BER 1e-3, two equal paths 3 chips apart")
    parser.add_argument("--runs", type=int, default=8, help="simulations per Eb/N0 point")
    parser.add_argument("--jobs", type=int, default=common.DEFAULT_JOBS)
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    parser.add_argument("--no-build", action="store_true", help="use the binary already in --build")
    parser.add_argument("--path-thresh", default="", help="PATH.THRESH in hex for the rake (reset value if empty)")
    parser.add_argument("--k1", type=int, default=1, help="dwells of level 1 (path runs take their symbols from SF)")
    args = parser.parse_args()

    folder = Path(args.build)
    print(f"target_rake: measuring commit {common.commit()}", flush=True)
    binary = folder / "Vtb_top" if args.no_build else common.build(folder)
    two_paths = ["+paths=2", "+delay0=0", "+delay1=3", "+gain1=1.0"]
    common_args = ["+test=burst", "+dqpsk=1", f"+sf={SF}", "+rate=1.0", "+bursts=4", "+data=1000",
                   "+max_errors=1000000", "+write_samples=0", f"+k1={args.k1}"] + two_paths

    # Windows of one chip keep the second path, 3 chips away, from getting a finger. PATH.THRESH
    # cannot, because the preamble run's cells stand more than 255 times over the mean.
    extra = {"rake_one_finger": ["+path_window=1", "+reacq_window=1"],
             "rake_fingers": [f"+path_thresh={args.path_thresh}"] if args.path_thresh else []}
    print(f"target_rake: K1 {args.k1}, rake path threshold {args.path_thresh or 'reset value 0x0a00'}, "
          f"one finger by PATH.WINDOW and REACQ_WINDOW of 1 chip", flush=True)
    needed = {}
    seed = 200
    for name, grid in GRID.items():
        points = []

        def measure(ebn0):
            nonlocal seed
            chip_snr = float(floating.chip_snr_from_ebn0(ebn0, SF, True))
            seeds = list(range(seed, seed + args.runs))
            seed += args.runs
            runs = common.run_many(binary, folder, f"{name}_k{args.k1}_{ebn0:.1f}", seeds,
                                   common_args + extra[name] + [f"+snr={chip_snr:.3f}"], args.jobs)
            errors = common.total(runs, "errors")
            erased = common.total(runs, "erased_bits")
            undelivered = common.total(runs, "undelivered_bits")
            bits = common.total(runs, "bits")
            missing = sum(r["bursts"] - len(r["matched"]) for r in runs)
            several = sum(b["fingers"] > 1 for r in runs for b in r["boundaries"])
            ber = errors / bits if bits else float("nan")
            points.append((ebn0, ber))
            print(f"target_rake: {name}: Eb/N0 {ebn0:.1f} dB per path, {errors} errors in {bits} bits "
                  f"({erased} in erased symbols, {undelivered} in symbols never delivered), BER {ber:.2e}, "
                  f"{missing} bursts without a report, {several} reports with more than one finger", flush=True)
            return ber

        # Start in the middle of the grid and step outward until BER 1e-3 is bracketed
        low = len(grid) // 2 - 1
        high = low + 1
        ber_low, ber_high = measure(grid[low]), measure(grid[high])
        while not (ber_low >= TARGET_BER >= ber_high):
            if ber_high > TARGET_BER and high + 1 < len(grid):
                high += 1
                ber_high = measure(grid[high])
            elif ber_low < TARGET_BER and low > 0:
                low -= 1
                ber_low = measure(grid[low])
            else:
                break
        needed[name] = snr_for_target(points)
        if needed[name] is None:
            print(f"target_rake: {name}: BER {TARGET_BER:.0e} not bracketed by the grid", flush=True)
        else:
            print(f"target_rake: {name}: BER {TARGET_BER:.0e} at {needed[name]:.2f} dB per path", flush=True)

    one, two = needed["rake_one_finger"], needed["rake_fingers"]
    if one is None or two is None:
        print("target_rake: FAIL (the gain cannot be measured)")
        return 1
    gain = one - two
    ok = gain >= TARGET_GAIN_DB
    print(f"target_rake: measured rake gain {gain:.2f} dB at BER {TARGET_BER:.0e}, target >= {TARGET_GAIN_DB} dB")
    print(f"target_rake: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
