#!/usr/bin/env python3
# Finger lock test statistics

import argparse
import math
import sys

import numpy as np
from scipy import stats

DWELL = 4
LOCK_MAX = 16
FALSE_PASS = 0.1
DUMPS = (4, 8, 16, 32, 64, 128, 256, 1000, 4096, 65536)
RUNS = 100000
TESTS_HELD = 64

# Wrong-phase cases: gains of the paths and the noise relative to the first path
WRONG_PHASE_CASES = ((np.array([1.0]), 0.0), (np.array([1.0, 0.5]), 0.0), (np.array([1.0]), 1.0),
                     (np.array([1.0]), 4.0))

# Top-level path tests: SF, chip SNR in dB, gain of the second path
PATH_POINTS = ((4, 12.0, 0.5), (16, 6.0, 0.5), (64, 0.0, 0.5), (1000, -6.0, 0.5))
DUMP_CHIPS = 64


def dump_statistic(rng, chips, gains, own, noise, runs):
    """|P|^2 / n of one dump over the AGC power, for a finger on path own (None: wrong phase)."""
    total = float(np.sum(np.abs(gains) ** 2)) + 2.0 * noise
    prompt = np.zeros(runs, dtype=complex)
    for path, gain in enumerate(gains):
        phase = np.exp(2j * np.pi * rng.random(runs))
        if path == own:
            prompt += chips * gain * phase
        else:
            ones = 2 * rng.binomial(chips, 0.5, size=runs) - chips
            prompt += ones * gain * phase
    if noise > 0.0:
        scale = math.sqrt(noise * chips / 2.0)
        prompt += scale * (rng.standard_normal(runs) + 1j * rng.standard_normal(runs))
    return np.abs(prompt) ** 2 / (chips * total)


def test_pass(rng, chips, gains, own, noise, thresh, runs=RUNS):
    """Probability that one lock test of DWELL dumps passes."""
    total = np.zeros(runs)
    for _ in range(DWELL):
        total += dump_statistic(rng, chips, gains, own, noise, runs)
    return float(np.mean(total >= thresh * DWELL))


def locked_after(p_pass, tests):
    """Probability that the counter is above 0 after the given number of tests."""
    state = np.zeros(LOCK_MAX + 1)
    state[(LOCK_MAX + 1) // 2] = 1.0
    for _ in range(tests):
        moved = np.zeros_like(state)
        moved[1:] += p_pass * state[:-1]
        moved[LOCK_MAX] += p_pass * state[LOCK_MAX]
        moved[:-1] += (1.0 - p_pass) * state[1:]
        moved[0] += (1.0 - p_pass) * state[0]
        state = moved
    return 1.0 - state[0]


def reset_threshold():
    """Smallest 8.8 threshold that a wrong phase passes with probability FALSE_PASS or less.

    The worst case is one path and no noise. The sum of n random chips then tends to a real
    Gaussian, each dump is chi-square with one degree of freedom, and a test of DWELL dumps is
    chi-square with DWELL degrees over DWELL.
    """
    return math.ceil(256.0 * stats.chi2.isf(FALSE_PASS, DWELL) / DWELL)


def main():
    parser = argparse.ArgumentParser(description="Finger lock test statistics")
    parser.add_argument("--thresh", type=lambda text: int(text, 0), default=None,
                        help="8.8 threshold to evaluate (default: the derived one)")
    parser.add_argument("--check", type=lambda text: int(text, 0), default=None,
                        help="fail unless the derived threshold equals this value")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Derive the threshold from the wrong-phase statistics
    derived = reset_threshold()
    thresh = derived if args.thresh is None else args.thresh
    value = thresh / 256.0
    print(f"lock: derived 0x{derived:04x} for a wrong-phase pass rate of {FALSE_PASS} at "
          f"{DWELL} dumps per test, evaluating 0x{thresh:04x} ({value:.4f} of the AGC target power)")

    # Wrong phase at every dump length
    bound = FALSE_PASS + 4.0 * math.sqrt(FALSE_PASS * (1.0 - FALSE_PASS) / RUNS)
    over = 0
    for chips in DUMPS:
        rates = [test_pass(rng, chips, gains, None, noise, value)
                 for gains, noise in WRONG_PHASE_CASES]
        worst = max(rates)
        if worst > bound:
            over += 1
        listed = ", ".join(f"{rate:.4f}" for rate in rates)
        print(f"lock: wrong phase, {chips:5d}-chip dumps: pass {listed}, locked "
              f"{locked_after(worst, TESTS_HELD):.3f} after {TESTS_HELD} tests")

    # Both paths of the path tests, at DUMP.CHIPS and at symbol dumps
    weakest = 1.0
    for sf, snr, gain in PATH_POINTS:
        noise = 10.0 ** (-snr / 10.0)
        gains = np.array([1.0, gain])
        for chips in sorted({DUMP_CHIPS, sf}):
            p_main = test_pass(rng, chips, gains, 0, noise, value)
            p_second = test_pass(rng, chips, gains, 1, noise, value)
            p_wrong = test_pass(rng, chips, gains, None, noise, value)
            held = locked_after(p_second, TESTS_HELD)
            weakest = min(weakest, p_second)
            print(f"lock: SF {sf:4d} at {snr:+5.1f} dB, {chips:4d}-chip dumps: pass main "
                  f"{p_main:.4f}, second {p_second:.4f} (locked {held:.4f} after "
                  f"{TESTS_HELD} tests), wrong phase {p_wrong:.4f}")

    if args.check is not None and derived != args.check:
        print(f"TEST FAILED: derived 0x{derived:04x}, expected 0x{args.check:04x}")
        return 1
    if over:
        print(f"TEST FAILED: {over} dump lengths pass a wrong phase above {bound:.4f}")
        return 1
    print(f"lock: weakest second-path pass rate {weakest:.4f}")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
