#!/usr/bin/env python3
# Lowest chip SNR for long spreading factors, carrier at a bin edge and 100 ppm

import argparse
import re
from pathlib import Path

import target_common as common

PREAMBLE_CHIPS = 65536
REQUIRED = 0.9

# Burst shape per spreading factor: unique-word symbols, allowed UW errors, data symbols
SHAPES = {4096: (16, 2, 8), 16384: (4, 0, 4), 65536: (2, 0, 3)}

# Carrier word of a report against the channel's carrier in cycles per sample
WORD = re.compile(r"burst seq \d+: frequency word (-?\d+)")
CARRIER = re.compile(r"channel .* carrier (\S+) ")
CARRIER_LIMIT = 1 / 8

# Stepped FLL from 256-chip dumps: 9 + 36 dumps at 256 and 1,024 chips, then 4,096-chip sums
LOOP = ["+dump_chips=256", "+fll_k1=2", "+fll_k2=6", "+fll_steps=2", "+fll_dumps=205"]


def plusargs(sf, snr):
    uw_length, uw_errors, data = SHAPES[sf]
    return ["+test=burst", "+dqpsk=0", f"+sf={sf}", f"+preamble={PREAMBLE_CHIPS // sf}", "+rate=1.0",
            "+ppm=100", "+freq=0.5", f"+uw_length={uw_length}", f"+uw_max_err={uw_errors}",
            f"+data={data}", "+bursts=1", "+first_gap=256", f"+snr={snr:.1f}", "+max_errors=1000000",
            *LOOP]


def received(run):
    """One burst per run: its own complete report, matched by order and arrival, every data bit
    right, the time stamp and code phase naming the same chip, and both within the burst's bound
    where one is given."""
    if not (run["status"].get(0) == 0 and run["errors"] == 0 and len(run["boundaries"]) == 1):
        return False
    boundary = run["boundaries"][0]
    return common.same_chip(boundary) and common.within_bound(boundary)


def carrier_error(folder, sf):
    """Carrier word of the run's complete report against the channel, in cycles per symbol."""
    log = (folder / "sim.log").read_text()
    truth = float(CARRIER.search((folder / "chan_truth.txt").read_text()).group(1))
    words = [int(w) for w in WORD.findall(log)]
    if len(words) != 1:
        return None
    return abs(words[0] / 2**32 - truth) * 2 * sf


def measure(binary, folder, sf, start, step, runs, jobs):
    """Step the chip SNR down from start while the carrier is pulled in, and score both criteria.

    A burst is received when the scoreboard matches its report, finds every bit right, and finds
    the time stamp and code phase on the same chip and within the burst's bound. The carrier
    criterion asks only for one complete report whose carrier word is within 1/8 cycle per symbol
    of the channel, so that the pull-in is measured even where the boundary is not found.
    """
    seeds = list(range(201, 201 + runs))
    received_ok = {}
    carrier_ok = {}
    snr = start
    while True:
        name = f"sf{sf}_snr{snr:+.0f}"
        results = common.run_many(binary, folder, name, seeds, plusargs(sf, snr), jobs)
        errors = [carrier_error(folder / name / str(s), sf) for s in seeds]
        good = sum(received(r) for r in results)
        pulled = sum(e is not None and e < CARRIER_LIMIT and r["complete"] >= 1
                     for e, r in zip(errors, results))
        shown = ", ".join("none" if e is None else f"{e:.3f}" for e in errors)
        received_ok[snr] = good >= REQUIRED * runs
        carrier_ok[snr] = pulled >= REQUIRED * runs
        print(f"target_long_sf: SF {sf} chip SNR {snr:+.1f} dB: {good} of {runs} bursts received, "
              f"{pulled} of {runs} with the carrier within 1/8 cycle per symbol (cycles: {shown})",
              flush=True)
        if carrier_ok[snr] and snr - step not in carrier_ok:
            snr -= step
        elif not carrier_ok[snr] and snr + step not in carrier_ok and snr < start + 6:
            snr += step
        else:
            break
    lowest_received = min((s for s, ok in received_ok.items() if ok), default=None)
    lowest_carrier = min((s for s, ok in carrier_ok.items() if ok), default=None)
    return lowest_received, lowest_carrier


def main():
    parser = argparse.ArgumentParser(description="lowest chip SNR at SF 4,096, 16,384 and 65,536")
    parser.add_argument("--runs", type=int, default=10, help="bursts per point, one per run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sf", type=int, nargs="*", default=sorted(SHAPES))
    parser.add_argument("--start", type=float, default=-15.0, help="first chip SNR in dB")
    parser.add_argument("--step", type=float, default=1.0, help="SNR step in dB")
    parser.add_argument("--binary", help="an existing tb_top build to use")
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    folder = Path(args.build)
    binary = Path(args.binary) if args.binary else common.build(folder)
    print(f"target_long_sf: {PREAMBLE_CHIPS}-chip preamble, DBPSK, carrier at a bin edge, 100 ppm, "
          f"{args.runs} bursts per point, received by at least {REQUIRED:.0%}", flush=True)
    lowest = {sf: measure(binary, folder, sf, args.start, args.step, args.runs, args.jobs) for sf in args.sf}
    for sf in args.sf:
        received_snr, carrier_snr = (f"{v:+.1f} dB" if v is not None else "not reached" for v in lowest[sf])
        print(f"target_long_sf: SF {sf}: lowest chip SNR with bursts received {received_snr}, "
              f"with the carrier pulled in {carrier_snr}")
    ok = all(value[0] is not None for value in lowest.values())
    print(f"target_long_sf: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
