#!/usr/bin/env python3
# Boundary accuracy against K rho

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import stamp  # noqa: E402

POINTS = [0.5, 1, 2, 3, 4, 5, 6, 8, 10, 15, 20, 25, 30]
TABLE_WINDOW = 32

# Rows of the Time stamp accuracy table: K rho, on the true chip (%), 99.9% within, every burst
# within (chips), every stamp within (samples)
SPEC_ROWS = {0.5: (64.1, 8, 50, 102), 1: (83.0, 4, 24, 50), 2: (95.3, 2, 11, 24), 3: (98.6, 1, 7, 16),
             4: (99.49, 1, 5, 12), 5: (99.85, 1, 4, 10), 6: (99.95, 0, 3, 8), 8: (99.994, 0, 2, 6),
             15: (100.0, 0, 1, 4), 25: (100.0, 0, 0, 2)}
SPEC_DIGITS = {64.1: 1, 83.0: 1, 95.3: 1, 98.6: 1, 99.49: 2, 99.85: 2, 99.95: 2, 99.994: 3, 100.0: 0}
SPEC_BURSTS = 200000


def self_check(rng, bursts):
    """Compare the chip-level estimator, the random walk and the pairwise theory; False on a miss."""
    ok = True

    # Check the walk against 2 Q(sqrt(2 K rho)) where the second offset adds little
    for k_rho in (3.0, 5.5):
        errors = stamp.walk_errors(k_rho, bursts, rng, TABLE_WINDOW)
        off = np.mean(errors != 0)
        theory = 2 * stamp.pairwise(k_rho, 1)
        spread = 4 * np.sqrt(theory / bursts)
        good = abs(off - theory) < spread + 0.15 * theory
        ok &= good
        print(f"stamp_accuracy: check K rho {k_rho}: walk off the chip {off:.5f}, "
              f"2 Q(sqrt(2 K rho)) {theory:.5f} {'ok' if good else 'MISMATCH'}", flush=True)

    # Check the chip-level estimator on one path against the walk, K = 3 DBPSK changes at 0 dB
    quarters = np.tile(np.array([0, 2, 0, 2]), (bursts // 4, 1))
    chips = stamp.chip_errors(0.0, [1.0], [0], [0], quarters, rng)
    walk = stamp.walk_errors(3.0, bursts // 4, rng)
    on_chips, on_walk = np.mean(chips == 0), np.mean(walk == 0)
    good = abs(on_chips - on_walk) < 4 * np.sqrt(2 * on_walk * (1 - on_walk) / (bursts // 4))
    ok &= good
    print(f"stamp_accuracy: check chip estimator {on_chips:.4f} on the chip, walk {on_walk:.4f} "
          f"{'ok' if good else 'MISMATCH'}", flush=True)

    # Check that the bound holds where the estimator sums a few bounded interference chips
    quarters = np.tile(np.array([0, 2, 0]), (bursts // 4, 1))
    for fingers in (1, 2):
        errors = stamp.chip_errors(7.0, [1.0, 1.0], [0, 3], list(range(fingers)), quarters, rng)
        chips_bound = stamp.chip_bound(2 * stamp.rho_bound(7.0, [1.0, 1.0], fingers, 16), 1e-2, 0.0)
        beyond = np.mean(np.abs(errors) > chips_bound)
        good = beyond <= 1e-2
        ok &= good
        print(f"stamp_accuracy: check two equal paths, {fingers} finger(s), K = 2: "
              f"{np.mean(errors == 0):.4f} on the chip, {beyond:.5f} beyond the 1e-2 bound of "
              f"{chips_bound} chips {'ok' if good else 'MISMATCH'}", flush=True)
    return ok


def spec_check(k_rho, errors, bursts):
    """Compare one row of the table with the specification's row; False on a miss."""
    on_chip, within, chips, samples = SPEC_ROWS[k_rho]
    bound = stamp.chip_bound(k_rho)
    ok = bound == chips and stamp.stamp_bound(bound) == samples

    # Allow 4 sigma of both Monte Carlo runs and the rounding of the printed figure
    measured = 100 * np.mean(errors == 0)
    share = on_chip / 100
    sigma = 100 * np.sqrt(share * (1 - share) * (1 / bursts + 1 / SPEC_BURSTS))
    rounding = 0.5 * 10.0 ** -SPEC_DIGITS[on_chip]
    ok &= abs(measured - on_chip) <= 4 * sigma + rounding

    # Take the 99.9% column only from a run as long as the one behind the table
    note = ""
    if bursts >= SPEC_BURSTS:
        ok &= stamp.percentile_chips(errors) == within
    else:
        note = ", 99.9% column not compared below 200000 bursts"
    print(f"stamp_accuracy: check K rho {k_rho} against the specification: {measured:.3f}% on the chip "
          f"for {on_chip}%, bound {bound} chips and {stamp.stamp_bound(bound)} samples for {chips} and "
          f"{samples}{note} {'ok' if ok else 'MISMATCH'}", flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser(description="accuracy of the summed-likelihood boundary estimator")
    parser.add_argument("--bursts", type=int, default=200000, help="Monte Carlo bursts per point")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print(f"stamp_accuracy: {args.bursts} bursts per point, window +/-{TABLE_WINDOW} chips, "
          f"bound at a tail of {stamp.TAIL:g} with a margin of {stamp.MARGIN_DB} dB", flush=True)
    print(f"{'K rho':>6} {'on chip':>9} {'2Q(sqrt(2Kr))':>14} {'99.9% chips':>12} {'1e-6 chips':>11} "
          f"{'stamp (samples)':>16}")
    table = {}
    for k_rho in POINTS:
        errors = stamp.walk_errors(k_rho, args.bursts, rng, TABLE_WINDOW)
        bound = stamp.chip_bound(k_rho)
        table[k_rho] = errors
        print(f"{k_rho:6.1f} {np.mean(errors == 0):9.5f} {2 * stamp.pairwise(k_rho, 1):14.2e} "
              f"{stamp.percentile_chips(errors):12d} {bound:11d} {stamp.stamp_bound(bound):16d}",
              flush=True)

    ok = True
    for k_rho in SPEC_ROWS:
        ok &= spec_check(k_rho, table[k_rho], args.bursts)
    ok &= self_check(rng, min(args.bursts, 200000))
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
