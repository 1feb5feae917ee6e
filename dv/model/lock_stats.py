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

# Dump lengths, SF and LOCK.DWELL for the sums of a wrong phase before symbol lock, with uneven
# last sub-dumps
SUB_CASES = ((4, 4, 4), (8, 16, 4), (16, 16, 4), (16, 12, 4), (64, 16, 4), (64, 12, 4),
             (64, 100, 4), (100, 66, 4), (1000, 100, 4), (4096, 1000, 4), (4, 8, 1), (4, 16, 1),
             (5, 8, 1), (8, 8, 1), (8, 16, 1), (16, 8, 1), (16, 16, 1), (32, 16, 1), (64, 16, 1),
             (64, 64, 1), (4, 4, 1), (8, 4, 1))

# Chips a lock test covers at least before symbol lock
TEST_CHIPS = 256

# Chips a lock test covers at least after symbol lock, counted as SF per dump
SYMBOL_TEST_CHIPS = 32

# Symbol dumps after symbol lock: SF and LOCK.DWELL. Up to SF 8 a test of the rule must pass a
# wrong phase within the bound, and at every point no more often than a test of LOCK.DWELL dumps.
SYMBOL_POINTS = tuple((sf, dwell) for sf in (4, 5, 6, 7, 8, 12, 16, 24, 32, 64)
                      for dwell in (1, 2, 4))
SHORT_SYMBOL_SF = 8

# Largest timing error of finger 0 after symbol lock in the SF 4 top tests, in chips, and the
# roll-off of the raised-cosine chip, for the worst case of a steady path
TIMING_ERROR = 13.0 / 64.0
ROLL_OFF = 0.35
PATH_SNR = 10.0
PATH_MISS = 0.001

# LOCK.DWELL of the fade and reacquisition tests at SF 16, whose loss of lock must not slow down
FADE_POINT = (16, 2)

# Shortest sub-dump before symbol lock, unless half a symbol is shorter
MIN_SUB_CHIPS = 4

# Wrong-phase lock tests in a row, for the choice of sum
SEQUENCE_TESTS = 20

# Data phase changes before symbol lock: DUMP.CHIPS, SF, chip SNR in dB, LOCK.DWELL
CHANGE_POINTS = ((16, 16, 10.0, 1), (64, 16, 10.0, 1), (16, 16, 10.0, 4), (64, 64, 10.0, 1),
                 (256, 64, 10.0, 4), (16, 16, 10.0, 2), (32, 16, 10.0, 1), (4, 16, 10.0, 1),
                 (8, 16, 10.0, 1), (4, 8, 10.0, 1), (8, 8, 10.0, 1), (16, 8, 10.0, 1),
                 (5, 8, 10.0, 1), (12, 16, 10.0, 1))
STRONG_PASS = 0.999

# Below 4 chips a sub-dump of half a symbol keeps no more power than a wrong code phase at the
# worst alignment, so a test before symbol lock holds instead of missing. These points are
# printed and not checked.
SHORT_POINTS = ((4, 4, 10.0, 1), (8, 4, 10.0, 1))


def dump_statistic(rng, chips, gains, own, noise, runs, slip=0):
    """|P|^2 / n of one dump over the AGC power, for a finger on path own (None: wrong phase).
    With slip, the last slip chips of the own path carry the next DQPSK symbol."""
    total = float(np.sum(np.abs(gains) ** 2)) + 2.0 * noise
    prompt = np.zeros(runs, dtype=complex)
    for path, gain in enumerate(gains):
        phase = np.exp(2j * np.pi * rng.random(runs))
        if path == own:
            turn = np.exp(0.5j * np.pi * rng.integers(4, size=runs)) if slip else 0.0
            prompt += ((chips - slip) + slip * turn) * gain * phase
        else:
            ones = 2 * rng.binomial(chips, 0.5, size=runs) - chips
            prompt += ones * gain * phase
    if noise > 0.0:
        scale = math.sqrt(noise * chips / 2.0)
        prompt += scale * (rng.standard_normal(runs) + 1j * rng.standard_normal(runs))
    return np.abs(prompt) ** 2 / (chips * total)


def sub_limit(chips, sf):
    """Longest sub-dump before symbol lock: half the dump but at least 4 chips, at most half a
    symbol."""
    return min(max((chips + 1) // 2, MIN_SUB_CHIPS), sf // 2)


def blind(chips, sf):
    """True when a miss before symbol lock holds the counter, as its sub-dumps are too short."""
    return sub_limit(chips, sf) < MIN_SUB_CHIPS


def sub_lengths(chips, sf):
    """Sub-dump lengths of one dump before symbol lock."""
    limit = sub_limit(chips, sf)
    lengths = [limit] * (chips // limit)
    if chips % limit:
        lengths.append(chips % limit)
    return lengths


def both_statistics(rng, chips, sf, gains, own, noise, runs):
    """|P|^2 / n of one dump and the sum of |P_j|^2 / n of its sub-dumps, over the AGC power.

    Both come from the same chips (own None: wrong phase).
    """
    total = float(np.sum(np.abs(gains) ** 2)) + 2.0 * noise
    phases = [np.exp(2j * np.pi * rng.random(runs)) for _ in gains]
    dump = np.zeros(runs, dtype=complex)
    subs = np.zeros(runs)
    for length in sub_lengths(chips, sf):
        prompt = np.zeros(runs, dtype=complex)
        for path, gain in enumerate(gains):
            if path == own:
                prompt += length * gain * phases[path]
            else:
                ones = 2 * rng.binomial(length, 0.5, size=runs) - length
                prompt += ones * gain * phases[path]
        if noise > 0.0:
            scale = math.sqrt(noise * length / 2.0)
            prompt += scale * (rng.standard_normal(runs) + 1j * rng.standard_normal(runs))
        dump += prompt
        subs += np.abs(prompt) ** 2
    return np.abs(dump) ** 2 / (chips * total), subs / (chips * total)


def test_dumps(chips, dwell):
    """Dumps of a lock test before symbol lock: LOCK.DWELL, and at least TEST_CHIPS chips."""
    return max(dwell, -(-TEST_CHIPS // chips))


def sub_thresh(chips, sf, dumps, thresh):
    """Sub-dump threshold per dump before symbol lock.

    The excess over the AGC target power is halved when the test covers 16 sub-dump lengths and
    quartered when it covers 64, as a sum of four times as many sub-dumps has half the spread.
    """
    if thresh <= 1.0:
        return thresh
    covered = dumps * chips
    limit = sub_limit(chips, sf)
    if covered >= 64 * limit:
        return 1.0 + (thresh - 1.0) / 4.0
    if covered >= 16 * limit:
        return 1.0 + (thresh - 1.0) / 2.0
    return thresh


def rule_rates(rng, chips, sf, gains, own, noise, thresh, dwell=DWELL, runs=RUNS):
    """Rates of a lock test before symbol lock, in runs of SEQUENCE_TESTS tests in a row.

    The first test of a run uses the dump sum S, and every later one the sub-dump sum when the
    previous test found it above S. Returns the rate at which the chosen sum passes (the counter
    rises), the rate at which only the other sum passes or a blind test misses (the counter
    holds), and the rates at which S, the sub-dump sum and either of them pass.
    """
    chains = max(1, runs // SEQUENCE_TESTS)
    dumps = test_dumps(chips, dwell)
    lower = sub_thresh(chips, sf, dumps, thresh)
    use_sub = np.zeros(chains, dtype=bool)
    counts = np.zeros(5)
    for _ in range(SEQUENCE_TESTS):
        dump_sum = np.zeros(chains)
        sub_sum = np.zeros(chains)
        for _ in range(dumps):
            dump, subs = both_statistics(rng, chips, sf, gains, own, noise, chains)
            dump_sum += dump
            sub_sum += subs
        dump_pass = dump_sum >= thresh * dumps
        sub_pass = sub_sum >= lower * dumps
        chosen = np.where(use_sub, sub_pass, dump_pass)
        other = np.where(use_sub, dump_pass, sub_pass) | blind(chips, sf)
        counts += (np.sum(chosen), np.sum(other & ~chosen), np.sum(dump_pass), np.sum(sub_pass),
                   np.sum(dump_pass | sub_pass))
        use_sub = sub_sum > dump_sum
    return tuple(float(count) / (chains * SEQUENCE_TESTS) for count in counts)


def change_statistics(rng, chips, sf, noise, dumps, offset, every, runs):
    """Dump and sub-dump sums of a lock test of the given dumps on one path whose data phase
    changes.

    The symbols start offset chips into the first dump, and each symbol changes the phase by pi
    (every symbol when every is set, else at random), as DBPSK data before symbol lock.
    """
    total = 1.0 + 2.0 * noise
    span = chips * dumps
    symbols = (offset + span) // sf + 2
    if every:
        signs = np.cumprod(np.full((runs, symbols), -1.0), axis=1)
    else:
        signs = np.cumprod(rng.choice((-1.0, 1.0), size=(runs, symbols)), axis=1)
    index = (np.arange(span) + sf - offset) // sf
    chip_values = signs[:, index].astype(complex)
    scale = math.sqrt(noise / 2.0)
    chip_values += scale * (rng.standard_normal((runs, span))
                            + 1j * rng.standard_normal((runs, span)))
    dump_sum = np.zeros(runs)
    sub_sum = np.zeros(runs)
    for dump in range(dumps):
        values = chip_values[:, dump * chips:(dump + 1) * chips]
        dump_sum += np.abs(values.sum(axis=1)) ** 2 / (chips * total)
        start = 0
        for length in sub_lengths(chips, sf):
            part = values[:, start:start + length].sum(axis=1)
            sub_sum += np.abs(part) ** 2 / (chips * total)
            start += length
    return dump_sum, sub_sum


def test_pass(rng, chips, gains, own, noise, thresh, runs=RUNS, dumps=DWELL):
    """Probability that one lock test of the given dumps passes."""
    total = np.zeros(runs)
    for _ in range(dumps):
        total += dump_statistic(rng, chips, gains, own, noise, runs)
    return float(np.mean(total >= thresh * dumps))


def symbol_test_dumps(sf, dwell):
    """Dumps of a lock test after symbol lock: LOCK.DWELL, and at least SYMBOL_TEST_CHIPS chips."""
    return max(dwell, -(-SYMBOL_TEST_CHIPS // sf))


def raised_cosine(tau, roll_off):
    """Amplitude of the raised-cosine chip at tau chips from its centre."""
    edge = 1.0 - (2.0 * roll_off * tau) ** 2
    return float(np.sinc(tau)) * math.cos(math.pi * roll_off * tau) / edge


def path_miss(rng, chips, dumps, amplitude, noise, thresh, runs=RUNS):
    """Probability that a steady path misses a test of the given symbol dumps.

    The dumps follow the symbols, so no phase change falls inside one.
    """
    total = 1.0 + 2.0 * noise
    sums = np.zeros(runs)
    for _ in range(dumps):
        scale = math.sqrt(noise * chips / 2.0)
        prompt = chips * amplitude + scale * (rng.standard_normal(runs)
                                              + 1j * rng.standard_normal(runs))
        sums += np.abs(prompt) ** 2 / (chips * total)
    return float(np.mean(sums < thresh * dumps))


def frame_miss(rng, sf, dumps, amplitude, noise, thresh, slip, runs=RUNS):
    """Probability that a steady DQPSK path misses a test of symbol dumps whose frame lies slip
    chips off the transmitted boundary, so that every dump holds slip chips of the next symbol."""
    total = 1.0 + 2.0 * noise
    sums = np.zeros(runs)
    for _ in range(dumps):
        turn = np.exp(0.5j * np.pi * rng.integers(4, size=runs))
        scale = math.sqrt(noise * sf / 2.0)
        prompt = amplitude * ((sf - slip) + slip * turn)
        prompt = prompt + scale * (rng.standard_normal(runs) + 1j * rng.standard_normal(runs))
        sums += np.abs(prompt) ** 2 / (sf * total)
    return float(np.mean(sums < thresh * dumps))


def lost_within(p_pass, tests, start=LOCK_MAX, lock_max=LOCK_MAX):
    """Probability that a counter started at start reaches 0 within the given tests."""
    state = np.zeros(lock_max + 1)
    state[start] = 1.0
    lost = 0.0
    for _ in range(tests):
        moved = np.zeros(lock_max + 1)
        moved[1:] += p_pass * state[:-1]
        moved[lock_max] += p_pass * state[lock_max]
        moved[:-1] += (1.0 - p_pass) * state[1:]
        lost += moved[0]
        moved[0] = 0.0
        state = moved
    return lost


def frame_points(rng, sf, snr, tests, value, dwell=DWELL, slips=(0, 1), lock_max=LOCK_MAX):
    """Print the misses of a steady path after symbol lock on frames the given chips off the
    true one, at the chip centre and up to a quarter chip off, and the chance of a loss of lock
    within the given tests."""
    noise = 10.0 ** (-snr / 10.0)
    dumps = symbol_test_dumps(sf, dwell)
    print(f"lock: SF {sf} at {snr:+.2f} dB, tests of {dumps} symbol dumps, {tests} tests from "
          f"LOCK_MAX {lock_max}")
    for slip in slips:
        for offset in (0.0, 0.125, 0.25):
            amplitude = raised_cosine(offset, ROLL_OFF)
            miss = frame_miss(rng, sf, dumps, amplitude, noise, value, slip)
            lost = lost_within(1.0 - miss, tests, lock_max, lock_max)
            print(f"lock:   frame {slip} chip off, timing {offset:.2f} chip off: misses "
                  f"{miss:.3f} of the tests, lock lost in {lost:.3f}")


# AGC output power over the target at which the two-path points are printed. The gain is held
# wherever the AGC stands at the hand-off, within 3 dB of the target.
AGC_LEVELS = (0.90, 0.95, 1.00, 1.05, 1.10, 1.15)


def two_path_points(rng, sf, snr, gain, tests, lock_max, value, dwell=DWELL, slip=0):
    """Print the lock tests after symbol lock of a finger on each of two steady paths, the other
    path counting as random chips, at several AGC output levels, and the chance that its counter
    falls from lock_max to 0 within the given tests. With slip, the symbol frame lies that many
    chips off the transmitted boundary."""
    noise = 10.0 ** (-snr / 10.0)
    dumps = symbol_test_dumps(sf, dwell)
    gains = np.array([1.0, gain])
    print(f"lock: SF {sf} at {snr:+.2f} dB, second path at {gain:.2f}, frame {slip} chip(s) off, "
          f"tests of {dumps} symbol dumps, {tests} tests from LOCK_MAX {lock_max}, "
          f"threshold {value:.4f}")
    for own in range(gains.size):
        means = np.zeros(RUNS)
        for _ in range(dumps):
            means += dump_statistic(rng, sf, gains, own, noise, RUNS, slip)
        means /= dumps
        print(f"lock:   finger on path {own}: mean {means.mean():.3f} of the AGC target power, "
              f"standard deviation {means.std():.3f}")
        for level in AGC_LEVELS:
            miss = float(np.mean(means * level < value))
            lost = lost_within(1.0 - miss, tests, start=lock_max, lock_max=lock_max)
            print(f"lock:     AGC output at {level:.2f} of the target: misses {miss:.3f} of the "
                  f"tests, lock lost in {lost:.3f}")


def locked_after(p_pass, tests, p_hold=0.0):
    """Probability that the counter is above 0 after the given number of tests."""
    p_miss = 1.0 - p_pass - p_hold
    state = np.zeros(LOCK_MAX + 1)
    state[(LOCK_MAX + 1) // 2] = 1.0
    for _ in range(tests):
        moved = p_hold * state
        moved[1:] += p_pass * state[:-1]
        moved[LOCK_MAX] += p_pass * state[LOCK_MAX]
        moved[:-1] += p_miss * state[1:]
        moved[0] += p_miss * state[0]
        state = moved
    return 1.0 - state[0]


def locked_share(p_pass, p_hold):
    """Long-run share of tests in which a counter with a large LOCK_MAX is above 0.

    A counter that never falls stays above 0 once it starts there, as on assignment.
    """
    p_miss = 1.0 - p_pass - p_hold
    if p_miss <= 0.0:
        return 1.0
    return min(1.0, p_pass / p_miss)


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
    parser.add_argument("--frame", nargs=3, type=float, metavar=("SF", "SNR", "TESTS"),
                        help="print only a steady path's misses and losses of lock after "
                             "symbol lock, on the true frame and one chip off")
    parser.add_argument("--paths", nargs=4, type=float, metavar=("SF", "SNR", "GAIN", "TESTS"),
                        help="print only the tests after symbol lock of a finger on each of two "
                             "steady paths, the second at GAIN, at several AGC output levels")
    parser.add_argument("--slips", type=int, nargs="+", default=[0, 1],
                        help="frame errors in chips for --frame")
    parser.add_argument("--slip", type=int, default=0,
                        help="frame chips off the transmitted boundary for --paths")
    parser.add_argument("--lock-max", type=int, default=LOCK_MAX,
                        help="LOCK_MAX for --frame and --paths, where the count starts "
                             "(default: %(default)s)")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.frame:
        thresh = reset_threshold() if args.thresh is None else args.thresh
        sf, snr, tests = args.frame
        frame_points(rng, int(sf), snr, int(tests), thresh / 256.0, slips=args.slips,
                     lock_max=args.lock_max)
        return 0
    if args.paths:
        thresh = reset_threshold() if args.thresh is None else args.thresh
        sf, snr, gain, tests = args.paths
        two_path_points(rng, int(sf), snr, gain, int(tests), args.lock_max, thresh / 256.0,
                        slip=args.slip)
        return 0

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

    # Wrong phase before symbol lock, where the counter rises on the chosen sum and holds when
    # only the other sum passes
    share_bound = locked_share(bound, 0.0)
    over_share = 0
    for chips, sf, dwell in SUB_CASES:
        rise, hold, dump_rate, sub_rate, either = rule_rates(rng, chips, sf, np.array([1.0]), None,
                                                             0.0, value, dwell)
        share = locked_share(rise, hold)
        if rise > bound:
            over += 1
        if share > share_bound and not blind(chips, sf):
            over_share += 1
        lengths = sub_lengths(chips, sf)
        dumps = test_dumps(chips, dwell)
        print(f"lock: wrong phase, {chips:5d}-chip dumps at SF {sf:4d}, dwell {dwell}, "
              f"{dumps} dumps a test, {len(lengths)} sub-dumps of {lengths[0]} chips, sub-dump "
              f"threshold {sub_thresh(chips, sf, dumps, value):.4f}: dump sums pass "
              f"{dump_rate:.4f}, sub-dump sums "
              f"{sub_rate:.4f}, either {either:.4f}; counter rises {rise:.4f}, holds "
              f"{hold:.4f}, locked {share:.4f} of the time"
              f"{' until symbol lock (blind, not checked)' if blind(chips, sf) else ''}")

    # A steady strong path through data phase changes before symbol lock, where its counter
    # falls only when both sums miss
    weak_changes = 0
    for chips, sf, snr, dwell in CHANGE_POINTS + SHORT_POINTS:
        noise = 10.0 ** (-snr / 10.0)
        dumps = test_dumps(chips, dwell)
        thresh = value * dumps
        lower = sub_thresh(chips, sf, dumps, value) * dumps
        worst_dump = 1.0
        worst_sub = 1.0
        worst_either = 1.0
        mean_either = 0.0
        for offset in range(sf):
            dump_sum, sub_sum = change_statistics(rng, chips, sf, noise, dumps, offset, True,
                                                  RUNS // 10)
            worst_dump = min(worst_dump, float(np.mean(dump_sum >= thresh)))
            worst_sub = min(worst_sub, float(np.mean(sub_sum >= lower)))
            either = float(np.mean((dump_sum >= thresh) | (sub_sum >= lower)))
            worst_either = min(worst_either, either)
            mean_either += either / sf
        dump_sum, sub_sum = change_statistics(rng, chips, sf, noise, dumps, int(rng.integers(sf)),
                                              False, RUNS // 10)
        random_either = float(np.mean((dump_sum >= thresh) | (sub_sum >= lower)))
        checked = (chips, sf, snr, dwell) in CHANGE_POINTS
        if checked and worst_either < STRONG_PASS:
            weak_changes += 1
        print(f"lock: {chips:4d}-chip dumps at SF {sf:3d}, {snr:+5.1f} dB, dwell {dwell}, "
              f"{dumps} dumps a test, phase change every symbol: at the worst offset dump sums "
              f"pass {worst_dump:.4f}, "
              f"sub-dump sums {worst_sub:.4f}, either {worst_either:.5f}; over all offsets "
              f"either {mean_either:.5f}; random data: either {random_either:.5f}"
              f"{'; a miss holds (blind)' if blind(chips, sf) else ''}"
              f"{'' if checked else ' (not checked)'}")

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

    # Symbol dumps after symbol lock, with and without the chip minimum of a test
    over_symbol = 0
    raised = 0
    weak_symbol = 0
    edge = raised_cosine(TIMING_ERROR, ROLL_OFF)
    noise = 10.0 ** (-PATH_SNR / 10.0)
    for sf, dwell in SYMBOL_POINTS:
        dumps = symbol_test_dumps(sf, dwell)
        rule = max(test_pass(rng, sf, gains, None, case_noise, value, RUNS, dumps)
                   for gains, case_noise in WRONG_PHASE_CASES)
        alone = max(test_pass(rng, sf, gains, None, case_noise, value, RUNS, dwell)
                    for gains, case_noise in WRONG_PHASE_CASES)
        rule_bound = alone + 4.0 * math.sqrt(alone * (1.0 - alone) / RUNS)
        if sf <= SHORT_SYMBOL_SF and rule > bound:
            over_symbol += 1
        if rule > rule_bound:
            raised += 1
        centre = path_miss(rng, sf, dumps, 1.0, noise, value)
        worst = path_miss(rng, sf, dumps, edge, noise, value)
        single = path_miss(rng, sf, dwell, edge, noise, value)
        if worst > PATH_MISS:
            weak_symbol += 1
        print(f"lock: symbol lock, SF {sf:3d}, dwell {dwell}, {dumps} dumps a test: wrong phase "
              f"passes {rule:.4f} ({alone:.4f} at {dwell} dumps"
              f"{', not checked against the bound' if sf > SHORT_SYMBOL_SF else ''}); path at "
              f"{PATH_SNR:+.1f} dB misses {centre:.1e} at the chip centre and {worst:.1e} "
              f"{TIMING_ERROR:.3f} chip off ({single:.1e} at {dwell} dumps)")
    fade_sf, fade_dwell = FADE_POINT
    fade_dumps = symbol_test_dumps(fade_sf, fade_dwell)
    print(f"lock: symbol lock, SF {fade_sf}, dwell {fade_dwell} (fade tests): {fade_dumps} "
          f"symbols a test")

    if args.check is not None and derived != args.check:
        print(f"TEST FAILED: derived 0x{derived:04x}, expected 0x{args.check:04x}")
        return 1
    if over:
        print(f"TEST FAILED: {over} dump lengths pass a wrong phase above {bound:.4f}")
        return 1
    if over_share:
        print(f"TEST FAILED: {over_share} dump lengths keep a wrong phase locked above "
              f"{share_bound:.4f} of the time")
        return 1
    if weak_changes:
        print(f"TEST FAILED: {weak_changes} phase-change points pass a strong path's dump or "
              f"sub-dump sums below {STRONG_PASS}")
        return 1
    if over_symbol:
        print(f"TEST FAILED: {over_symbol} symbol-lock points up to SF {SHORT_SYMBOL_SF} pass a "
              f"wrong phase above {bound:.4f}")
        return 1
    if raised:
        print(f"TEST FAILED: the chip minimum raises the wrong-phase rate at {raised} symbol-lock "
              f"points")
        return 1
    if weak_symbol:
        print(f"TEST FAILED: a steady path misses more than {PATH_MISS} of its tests at "
              f"{weak_symbol} symbol-lock points")
        return 1
    if fade_dumps != fade_dwell:
        print(f"TEST FAILED: the fade tests' lock test grows to {fade_dumps} symbols")
        return 1
    print(f"lock: weakest second-path pass rate {weakest:.4f}")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
