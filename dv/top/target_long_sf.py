#!/usr/bin/env python3
# Lowest chip SNR for long spreading factors, carrier at a bin edge and 100 ppm

import argparse
from pathlib import Path

import target_common as common

PREAMBLE_CHIPS = 65536
REQUIRED = 0.9

# Burst shape per spreading factor: unique-word symbols, allowed UW errors, data symbols
SHAPES = {4096: (16, 2, 32), 16384: (4, 0, 8), 65536: (2, 0, 3)}

# Stepped FLL from 256-chip dumps: 9 + 36 dumps at 256 and 1,024 chips, then 4,096-chip sums
LOOP = ["+dump_chips=256", "+fll_k1=2", "+fll_k2=6", "+fll_steps=2", "+fll_dumps=205"]


def plusargs(sf, snr):
    uw_length, uw_errors, data = SHAPES[sf]
    return ["+test=burst", "+dqpsk=0", f"+sf={sf}", f"+preamble={PREAMBLE_CHIPS // sf}", "+rate=1.0",
            "+ppm=100", "+freq=0.5", f"+uw_length={uw_length}", f"+uw_max_err={uw_errors}",
            f"+data={data}", "+bursts=1", "+first_gap=256", f"+snr={snr:.1f}", "+max_errors=1000000",
            *LOOP]


def received(run):
    """One burst per run: its own complete report and every data bit right."""
    return 0 in run["matched"] and run["complete"] >= 1 and run["errors"] == 0


def measure(binary, folder, sf, start, runs, jobs):
    """Step the chip SNR down by 1 dB from start while the bursts are received."""
    seeds = list(range(201, 201 + runs))
    passed = {}
    snr = start
    while True:
        name = f"sf{sf}_snr{snr:+.0f}"
        results = common.run_many(binary, folder, name, seeds, plusargs(sf, snr), jobs)
        share = sum(received(r) for r in results) / runs
        passed[snr] = share >= REQUIRED
        print(f"target_long_sf: SF {sf} chip SNR {snr:+.1f} dB: {share * runs:.0f} of {runs} bursts received",
              flush=True)
        if passed[snr] and snr - 1 not in passed:
            snr -= 1
        elif not passed[snr] and snr + 1 not in passed and snr < start + 6:
            snr += 1
        else:
            break
    good = [s for s, ok in passed.items() if ok]
    return min(good) if good else None


def main():
    parser = argparse.ArgumentParser(description="lowest chip SNR at SF 4,096, 16,384 and 65,536")
    parser.add_argument("--runs", type=int, default=10, help="bursts per point, one per run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sf", type=int, nargs="*", default=sorted(SHAPES))
    parser.add_argument("--start", type=float, default=-16.0, help="first chip SNR in dB")
    parser.add_argument("--binary", help="an existing tb_top build to use")
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    folder = Path(args.build)
    binary = Path(args.binary) if args.binary else common.build(folder)
    print(f"target_long_sf: {PREAMBLE_CHIPS}-chip preamble, DBPSK, carrier at a bin edge, 100 ppm, "
          f"{args.runs} bursts per point, received by at least {REQUIRED:.0%}", flush=True)
    lowest = {sf: measure(binary, folder, sf, args.start, args.runs, args.jobs) for sf in args.sf}
    for sf in args.sf:
        figure = f"{lowest[sf]:+.1f} dB" if lowest[sf] is not None else "not reached"
        print(f"target_long_sf: SF {sf}: lowest chip SNR {figure}")
    ok = all(value is not None for value in lowest.values())
    print(f"target_long_sf: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
