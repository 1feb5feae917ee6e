#!/usr/bin/env python3
# FLL pull-in rule

import argparse
import math
import sys

import numpy as np

BIN_WORD = 2**21
BIN_CHIPS = 1024
HANDOFF_BINS = 0.5
RULE_SNR_DB = -15.0
RULE_DUMP_CHIPS = 256
RULE_K1 = 2
RULE_K2 = 0
STEPS_MAX = 3
SF_MAX = 65536


def limit_cycles(dqpsk):
    """Residual turn per symbol that the unique word tolerates."""
    return 1.0 / 32.0 if dqpsk else 1.0 / 16.0


def rule_dumps(steps):
    """One reference and 8 updates at every stage."""
    return 3 * (4 ** (steps + 1) - 1)


def gains(dump_chips, k1, k2):
    c = (dump_chips - 1).bit_length()
    scale = dump_chips / 2**c
    a = scale * 2.0**-k1 if k1 else 0.0
    b = scale * 2.0**-k2 if k2 else 0.0
    return c, a, b


def linear_pullin(dump_chips, k1, k2, steps, dumps, chip_snr_db, start_bins=HANDOFF_BINS):
    """Mean and standard deviation of the word error in bins after the pull-in.

    The angle between two sums is that of the mean error over both, so the loop runs on the
    error, the error of the reference sum, the rate and the phase noise of the reference sum.
    The covariance of the four follows every sum and step of the stage.
    """
    c, a, b = gains(dump_chips, k1, k2)
    g = a + b
    update = np.array([[1 - g / 2, -g / 2, -1.0, g], [1.0, 0.0, 0.0, 0.0],
                       [b / 2, b / 2, 1.0, -b], [0.0, 0.0, 0.0, 0.0]])
    update_noise = np.array([-g, 0.0, b, 1.0])
    refer = np.diag([1.0, 0.0, 1.0, 0.0])
    refer[1, 0] = 1.0
    refer_noise = np.array([0.0, 0.0, 0.0, 1.0])
    mean = np.array([start_bins, start_bins, 0.0, 0.0])
    cov = np.zeros((4, 4))
    stage = part = updates = 0
    reference = False
    snr = 10 ** (chip_snr_db / 10)
    for _ in range(dumps):
        part += 1
        if part < 4**stage:
            continue
        part = 0
        chips = dump_chips * 4**stage
        noise_var = 1.0 / (2.0 * chips * snr) * (BIN_CHIPS / (2 * math.pi * chips)) ** 2
        if reference:
            mean = update @ mean
            cov = update @ cov @ update.T + noise_var * np.outer(update_noise, update_noise)
            updates += 1
            if stage < steps and updates == 2 ** (k1 + 1) and c + 2 * (stage + 1) <= 16:
                stage, updates, reference = stage + 1, 0, False
                mean[2] = 0.0
                cov[2, :] = cov[:, 2] = 0.0
                continue
        else:
            mean = refer @ mean
            cov = refer @ cov @ refer.T + noise_var * np.outer(refer_noise, refer_noise)
        reference = True
    return mean[0], math.sqrt(cov[0, 0])


def residual_cycles(sf, dump_chips, k1, k2, steps, dumps, chip_snr_db):
    """Worst residual per symbol: the deterministic error plus three standard deviations."""
    error, sigma = linear_pullin(dump_chips, k1, k2, steps, dumps, chip_snr_db)
    return (abs(error) + 3 * sigma) * sf / BIN_CHIPS


def rule_steps(sf, dqpsk, chip_snr_db):
    """Fewest steps of the rule's settings that meet the limit, or None."""
    for steps in range(STEPS_MAX + 1):
        got = residual_cycles(sf, RULE_DUMP_CHIPS, RULE_K1, RULE_K2, steps, rule_dumps(steps),
                              chip_snr_db)
        if got <= limit_cycles(dqpsk):
            return steps
    return None


def largest_sf(steps, dqpsk, chip_snr_db):
    """Largest SF that the given steps serve."""
    low, high = 4, SF_MAX
    if rule_steps(low, dqpsk, chip_snr_db) is None or rule_steps(low, dqpsk, chip_snr_db) > steps:
        return 0
    while low < high:
        middle = (low + high + 1) // 2
        found = rule_steps(middle, dqpsk, chip_snr_db)
        if found is not None and found <= steps:
            low = middle
        else:
            high = middle - 1
    return low


def simulate(sf, dump_chips, k1, k2, steps, dumps, start_bins, chip_snr_db, rng):
    """The loop arithmetic of the carrier unit guide on synthetic dumps; word error in bins."""
    c = (dump_chips - 1).bit_length()
    word_error = round(start_bins * BIN_WORD)
    rate = 0
    stage = part = updates = 0
    reference = None
    total = 0j
    phase = 0.0
    chips = np.arange(dump_chips)
    noise_rms = math.sqrt(dump_chips / 10 ** (chip_snr_db / 10) / 2)
    for _ in range(dumps):
        turn = word_error * 2 / 2**32
        dump = np.exp(1j * (phase + 2 * math.pi * turn * chips)).sum()
        dump += complex(rng.normal(), rng.normal()) * noise_rms
        phase += 2 * math.pi * turn * dump_chips
        total = dump if part == 0 else total + dump
        part += 1
        if part < 4**stage:
            continue
        part = 0
        if reference is not None:
            theta = round(np.angle(total * np.conj(reference)) / (2 * math.pi) * 4096)
            if theta >= 2048:
                theta -= 4096
            error = theta * 2**19
            base = c + 2 * stage
            step = error >> (k1 + base) if k1 else 0
            if k2:
                rate = max(-(2**30), min(2**30, rate + (error >> (k2 + base))))
            word_error -= step + rate
            updates += 1
            if stage < steps and updates == 2 ** (k1 + 1) and c + 2 * (stage + 1) <= 16:
                stage, updates, rate, reference = stage + 1, 0, 0, None
                continue
        reference = total
    return word_error / BIN_WORD


def print_table(chip_snr_db):
    print(f"fll_pullin: DUMP.CHIPS {RULE_DUMP_CHIPS}, K1 {RULE_K1}, K2 {RULE_K2}, "
          f"chip SNR {chip_snr_db} dB, hand-off error {HANDOFF_BINS} bin")
    for steps in range(STEPS_MAX + 1):
        dumps = rule_dumps(steps)
        dbpsk = largest_sf(steps, False, chip_snr_db)
        dqpsk = largest_sf(steps, True, chip_snr_db)
        print(f"fll_pullin: STEPS {steps}, DUMPS {dumps}, {dumps * RULE_DUMP_CHIPS} chips, "
              f"DBPSK up to SF {dbpsk}, DQPSK up to SF {dqpsk}")


def check(trials, seed):
    """Monte-Carlo runs of the loop arithmetic against the rule's deterministic and noise terms."""
    rng = np.random.default_rng(seed)
    failures = 0
    for steps in range(STEPS_MAX):
        dumps = rule_dumps(steps)
        for dqpsk in (False, True):
            sf = largest_sf(steps, dqpsk, RULE_SNR_DB)
            # Measure the noise from a zero start, the worst case from half a bin either way
            noise = np.array([
                simulate(sf, RULE_DUMP_CHIPS, RULE_K1, RULE_K2, steps, dumps, 0.0, RULE_SNR_DB,
                         rng) for _ in range(trials)])
            worst = np.array([
                simulate(sf, RULE_DUMP_CHIPS, RULE_K1, RULE_K2, steps, dumps,
                         HANDOFF_BINS * rng.choice((-1, 1)), RULE_SNR_DB, rng)
                for _ in range(trials)])
            turns = np.abs(worst) * sf / BIN_CHIPS
            error, sigma = linear_pullin(RULE_DUMP_CHIPS, RULE_K1, RULE_K2, steps, dumps,
                                         RULE_SNR_DB)
            over = int(np.sum(turns > limit_cycles(dqpsk)))
            ratio = float(np.sqrt(np.mean(noise**2))) / sigma
            print(f"fll_pullin: STEPS {steps} {'DQPSK' if dqpsk else 'DBPSK'} SF {sf}: "
                  f"{trials} runs, standard deviation {ratio:.3f} of the rule's, "
                  f"{over} over the limit, deterministic {abs(error):.5f} bin")
            if not 0.8 <= ratio <= 1.25 or over > trials // 50:
                failures += 1

    # The settings of top_random_s107's first draw leave far more than the limit
    sf = 7218
    got = residual_cycles(sf, 242, 4, 8, 0, 13, RULE_SNR_DB)
    sim = abs(simulate(sf, 242, 4, 8, 0, 13, 0.30, 20.0, rng)) * sf / BIN_CHIPS
    print(f"fll_pullin: SF {sf}, 13 dumps of 242 chips, K1 4, K2 8: rule {got:.3f}, "
          f"noise-free run from 0.30 bin {sim:.3f} cycle per symbol")
    if got <= limit_cycles(True) or sim <= limit_cycles(True):
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=RULE_SNR_DB, help="chip SNR of the table, dB")
    parser.add_argument("--check", action="store_true", help="Monte-Carlo check of the rule")
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    print_table(args.snr)
    if not args.check:
        return 0
    failures = check(args.trials, args.seed)
    print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
