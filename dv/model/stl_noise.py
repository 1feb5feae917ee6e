#!/usr/bin/env python3
"""Symbol timing loop: noise of tau and step rates of the old and new rules.

Draws the chips of two symbols with a transition and noise, forms e and E as
the symbol unit guide defines them, and gives the spread of the boundary
error that one update measures. It then runs the leaky loop of the old rule
and the two one-sided sums of the new rule on updates with that spread, on a
correct boundary and after a one-chip error. The loops run in floating point
with the guide's constants; the step decision is what matters here, not the
last bit.

    python3 dv/model/stl_noise.py [--trials N] [--seed S]
"""

from __future__ import annotations

import argparse
import math
import sys

import numpy as np


def tau_spread(rng, sf, amplitude, noise, dqpsk=True, pairs=4000):
    """Spread (standard deviation) in chips of e / E * SF / 2 on a correct boundary."""
    half = sf // 2
    values = []
    for _ in range(pairs):
        turn = int(rng.integers(1, 4)) if dqpsk else 2
        first = amplitude
        second = amplitude * np.exp(1j * math.pi / 2 * turn)
        chips = np.concatenate([np.full(sf, first), np.full(sf, second)])
        chips = chips + noise * (rng.standard_normal(2 * sf) + 1j * rng.standard_normal(2 * sf))
        y0 = chips[:sf].sum()
        y1 = chips[sf:].sum()
        z = chips[half:sf + half].sum()
        h = (y0 - y1) / 2
        values.append((z * np.conj(h)).real / abs(h) ** 2 * sf / 2)
    values = np.array(values)
    return float(values.std()), float(values.mean())


def reciprocal_table():
    """Reciprocals of the energy's mantissa at the middle of each of 32 bins, 2^-15."""
    return [round(2 ** 21 / (65 + 2 * k)) for k in range(32)]


def energy_of(sf, amplitude):
    """|H|^2 of a half-turn transition from noiseless chips, as the fingers scale it."""
    shift = math.ceil(math.log2(sf)) - 4
    return (amplitude * sf / 2.0 ** shift) ** 2


def gain_of(sf, energy, normalized=True):
    """Gain of tau against the boundary error, for one SF and one sum of E."""
    power = math.floor(math.log2(sf))
    level = math.floor(math.log2(energy))
    raw = 2 ** power / sf * energy / 2 ** level
    if not normalized:
        return raw
    index = int(energy / 2 ** level * 32) - 32
    sf_mantissa = (sf << 14 >> power) if power <= 14 else sf >> (power - 14)
    return raw * reciprocal_table()[index] / 2 ** 15 * sf_mantissa / 2 ** 14


def old_rule(rng, spread, gain, updates, trials, shift=4, error=0):
    """Leaky phase, a step when the phase passes half a chip."""
    phase = np.zeros(trials)
    offset = np.full(trials, float(error))
    steps = np.zeros(trials, dtype=int)
    for _ in range(updates):
        tau = np.clip(np.round(256 * gain * (offset + spread * rng.standard_normal(trials))
                               / 2 ** shift), -16383, 16383)
        phase = phase - np.floor(phase / 2 ** (shift + 1)) + tau
        move = np.trunc(phase / 256).clip(-1, 1)
        phase -= 256 * move
        offset -= move
        steps += move != 0
    return steps, offset


def new_rule(rng, spread, gain, updates, trials, shift=4, error=0, prior=None):
    """Two one-sided sums against a threshold from the mean square difference.

    prior, if given, is (differences, spread in chips): N starts as if it held
    that many differences of updates with that spread.
    """
    half = 2.0 ** (15 - shift)
    later = np.full(trials, -half)
    earlier = np.full(trials, -half)
    noise = np.zeros(trials)
    count = np.zeros(trials, dtype=int)
    if prior is not None:
        differences, prior_spread = prior
        tau_spread = 256 * gain * prior_spread / 2 ** shift
        noise[:] = np.floor(differences * 2 * tau_spread ** 2 / 16)
        count[:] = differences
    last = np.zeros(trials)
    have_last = np.zeros(trials, dtype=bool)
    offset = np.full(trials, float(error))
    steps = np.zeros(trials, dtype=int)
    removed = np.full(trials, -1)
    for update in range(updates):
        tau = np.clip(np.round(256 * gain * (offset + spread * rng.standard_normal(trials))
                               / 2 ** shift), -16383, 16383)
        later_sum = later + 256 * tau
        earlier_sum = earlier - 256 * tau
        log = np.where(count >= 32, 5, np.where(count >= 16, 4, 3))
        limit = noise * 2.0 ** (shift + 7 - log)
        warm = count >= 8
        up = warm & (later_sum >= 2 ** 15) & (later_sum >= limit)
        down = warm & ~up & (earlier_sum >= 2 ** 15) & (earlier_sum >= limit)
        moved = up | down

        # Noise sum of the differences, none across a step
        difference = tau - last
        add = have_last
        full = count >= 32
        noise = np.where(add & full, noise - np.floor(noise / 32), noise)
        noise = np.where(add, noise + np.floor(difference ** 2 / 16), noise)
        count = np.where(add & ~full, count + 1, count)
        last = tau
        have_last = ~moved

        later = np.where(moved, -half, np.clip(later_sum, 0, 2 ** 30) - half)
        earlier = np.where(moved, -half, np.clip(earlier_sum, 0, 2 ** 30) - half)
        offset = offset - up + down
        steps += moved
        removed = np.where((removed < 0) & (offset == 0), update + 1, removed)
    return steps, offset, removed


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Check the gain over SF and the energy's mantissa against its stated bounds
    failures = 0
    worst = [2.0, 0.0]
    for sf in list(range(4, 4100)) + [65535, 65536]:
        for step in range(256):
            gain = gain_of(sf, 2 ** 20 * (1 + step / 256))
            worst = [min(worst[0], gain), max(worst[1], gain)]
    print(f"stl_noise: normalized gain from {worst[0]:.4f} to {worst[1]:.4f} "
          f"(SF 4 to 4,099 and 65,535 to 65,536)")
    if worst[0] < 0.984 or worst[1] > 1.016:
        failures += 1
        print("stl_noise:   ERROR: gain outside 0.984 to 1.016")

    cases = [
        ("symbol_sf16_noisy_steady", 16, 300.0, 210.0, 750),
        ("SF 16, chip SNR 1.67 dB", 16, 300.0, 300.0 / math.sqrt(2 * 10 ** 0.167), 375),
        ("SF 64, chip SNR 0 dB", 64, 300.0, 300.0 / math.sqrt(2.0), 96),
        ("SF 256, chip SNR -2.59 dB", 256, 300.0, 300.0 / math.sqrt(2 * 10 ** -0.259), 200),
        ("SF 1,000, chip SNR -6 dB", 1000, 300.0, 300.0 / math.sqrt(2 * 10 ** -0.6), 12),
    ]
    print("stl_noise: spread of one update on a correct boundary, in chips")
    for name, sf, amplitude, noise, updates in cases:
        gain = round(gain_of(sf, energy_of(sf, amplitude)), 3)
        spread, mean = tau_spread(rng, sf, amplitude, noise)
        # Noise of Z alone, averaged over the DQPSK turns of 90 and 180 degrees
        z_only = math.sqrt(5.0 / 12.0 * sf) * noise / amplitude
        print(f"stl_noise: {name}: spread {spread:.2f} chips, mean {mean:+.2f} "
              f"({z_only:.2f} from the noise of Z alone)")
        old_steps, _ = old_rule(rng, spread, gain, updates, args.trials)
        new_steps, _, _ = new_rule(rng, spread, gain, updates, args.trials)
        old_any = np.mean(old_steps > 0)
        new_any = np.mean(new_steps > 0)
        print(f"stl_noise:   {updates} updates at gain {gain}: old rule steps in "
              f"{old_any:.1%} of {args.trials} runs ({old_steps.mean():.1f} steps on average), "
              f"new rule in {new_any:.2%} ({new_steps.sum()} steps in all)")
        if new_any > 0.01:
            failures += 1
            print("stl_noise:   ERROR: new rule steps on noise in more than 1 % of the runs")

    # Pull-in of a one-chip error
    print("stl_noise: updates until a one-chip error is removed (median, 90th percentile)")
    pulls = [
        ("SF 16, noise 60", 16, 300.0, 60.0, True, 4),
        ("symbol_sf16_noisy_steady", 16, 300.0, 210.0, True, 4),
        ("SF 1,000, noise 5, stl_shift 2", 1000, 300.0, 5.0, True, 2),
        ("SF 1,000, noise 5, stl_shift 2, gain not normalized", 1000, 300.0, 5.0, False, 2),
        ("SF 1,000, noise 20, stl_shift 2", 1000, 300.0, 20.0, True, 2),
    ]
    for name, sf, amplitude, noise, normalized, shift in pulls:
        gain = gain_of(sf, energy_of(sf, amplitude), normalized)
        spread, _ = tau_spread(rng, sf, amplitude, noise, pairs=1000)
        trials = 400
        _, _, done = new_rule(rng, spread, gain, 400, trials, shift=shift, error=1)
        removed = done[done >= 0]
        if removed.size:
            print(f"stl_noise: {name}: gain {gain:.3f}, spread {spread:.2f} chips, removed in "
                  f"{removed.size} of {trials} runs within 400 updates, after "
                  f"{np.median(removed):.0f} and {np.percentile(removed, 90):.0f} updates")
        else:
            print(f"stl_noise: {name}: spread {spread:.2f} chips, not removed within 400 updates")

    # A prior for N at SF 1,000 and -6 dB, a burst of 16 data symbols
    print("stl_noise: SF 1,000, -6 dB, 12 updates, with N started from a prior")
    sf, amplitude, noise = 1000, 300.0, 300.0 / math.sqrt(2 * 10 ** -0.6)
    gain = gain_of(sf, energy_of(sf, amplitude))
    spread, _ = tau_spread(rng, sf, amplitude, noise)
    for differences, prior_spread in ((8, 34.0), (8, 17.0), (8, 8.0), (32, 34.0)):
        prior = (differences, prior_spread)
        false_steps, _, _ = new_rule(rng, spread, gain, 12, args.trials, prior=prior)
        _, _, done = new_rule(rng, spread, gain, 12, args.trials, error=1, prior=prior)
        print(f"stl_noise:   prior of {differences} differences at {prior_spread:.0f} chips: "
              f"steps on a correct boundary in {np.mean(false_steps > 0):.1%} of the runs, "
              f"removes one chip in {np.mean(done >= 0):.1%}")
    # The best any rule can do on the mean of 12 updates with a 1 % false-step rate
    deviation = spread / math.sqrt(12)
    level = 2.326 * deviation
    best = 0.5 * math.erfc((level - 1.0) / deviation / math.sqrt(2))
    print(f"stl_noise:   a threshold on the mean of 12 updates ({deviation:.1f} chips spread) "
          f"that steps on a correct boundary in 1 % of the runs removes one chip in "
          f"{best:.1%}")

    if failures:
        print(f"TEST FAILED: {failures} case(s)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
