#!/usr/bin/env python3
# Combining weights of the symbol unit: model, replay check and SF 4 study

import argparse
import sys
from pathlib import Path

import numpy as np

WINDOW_LOG2 = 6
READY_LOG2 = 4
FRACTION_W = 8
SHIFT_MAX = 15
MASK32 = (1 << 32) - 1


def log2_eighths(value):
    """Eighths of log2 from the leading one and the three bits below it."""
    position = value.bit_length() - 1
    return 8 * position + (((value << (31 - position)) & MASK32) >> 28) - 8


def ramp(n):
    return min(n.bit_length() - 1, WINDOW_LOG2) if n > 0 else 0


class Finger:
    """Running mean and variance of one finger's symbol power, bit-exact."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.count = 0
        self.mean = 0
        self.variance = 0
        self.ratio = 0
        self.ready = False
        self.last_take = None

    def update(self, power):
        count = self.count
        step = (power << FRACTION_W) - self.mean
        self.mean += step >> ramp(count + 1)
        deviation = min(abs(step >> FRACTION_W), 0xFFFF)
        whole_mean = self.mean >> FRACTION_W
        if count:
            self.variance += ((deviation * deviation) - self.variance) >> ramp(count)
        if count < (1 << WINDOW_LOG2):
            self.count = count + 1
        amplitude4 = whole_mean * whole_mean - self.variance
        amplitude4 = amplitude4 if amplitude4 > 0 else 1
        variance = self.variance if self.variance else 1
        self.ratio = (log2_eighths(amplitude4) >> 1) - log2_eighths(variance)
        self.ready = self.count >= (1 << READY_LOG2)


def shifts(fingers):
    """Shift of every finger below the best ready one, in whole octaves."""
    ready = [f for f in fingers if f.ready]
    if not ready:
        return [0] * len(fingers)
    best = max(f.ratio for f in ready)
    return [min(SHIFT_MAX, (best - f.ratio) >> 3) if f.ready else 0 for f in fingers]


def replay(path):
    """Replay weight.txt of tb_symbol and compare every ratio and shift."""
    fingers = [Finger() for _ in range(4)]
    errors = []
    checks = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words:
            continue
        try:
            kind, values = words[0], [int(w) for w in words[1:]]
        except ValueError:
            errors.append(f"{path.name}:{number}: cannot parse '{raw.strip()}'")
            continue
        if kind == "reset" and len(values) == 2:
            fingers[values[1]].reset()
        elif kind == "take" and len(values) == 3:
            fingers[values[1]].update(values[2])
        elif kind == "ratio" and len(values) == 4:
            f = fingers[values[1]]
            checks += 1
            if (f.ratio, int(f.ready)) != (values[2], values[3]):
                errors.append(f"{path.name}:{number}: finger {values[1]} ratio {values[2]} ready "
                              f"{values[3]}, model {f.ratio} ready {int(f.ready)}")
        elif kind == "shift" and len(values) == 5:
            checks += 1
            want = shifts(fingers)
            if want != values[1:]:
                errors.append(f"{path.name}:{number}: shifts {values[1:]}, model {want}")
        else:
            errors.append(f"{path.name}:{number}: cannot parse '{raw.strip()}'")
    return checks, errors


def study(symbols, seed):
    """Symbol error rate at SF 4 with a half-amplitude path 17 chips behind,
    12 dB chip SNR, for one finger, equal weights and the weight rule."""
    rng = np.random.default_rng(seed)
    sf = 4
    delay = 17
    gains = [1.0, 0.5]
    chips = (symbols + 8) * sf
    code = rng.choice([-1.0, 1.0], chips)
    data = np.exp(0.5j * np.pi * rng.integers(0, 4, symbols + 8).cumsum())
    sent = np.repeat(data, sf) * code
    noise_rms = np.sqrt(0.5 * 10 ** (-12 / 10))
    received = gains[0] * sent + gains[1] * np.roll(sent, delay)
    received = received + noise_rms * (rng.standard_normal(chips) + 1j * rng.standard_normal(chips))
    scale = 2 ** 13
    products = []
    fingers = [Finger(), Finger()]
    for offset in (0, delay):
        wiped = np.roll(received, -offset)[:chips - delay] * code[:chips - delay]
        integral = wiped[:(chips - delay) // sf * sf].reshape(-1, sf).sum(axis=1) / sf * scale
        integral = np.round(integral.real) + 1j * np.round(integral.imag)
        products.append(integral[1:] * np.conj(integral[:-1]) / 2 ** 16)
        powers = np.floor(np.abs(integral) ** 2 / 2 ** 16).astype(int)
        products[-1] = (products[-1], powers[1:])
    want = (data[1:] * np.conj(data[:-1]))[:len(products[0][0])]
    results = {"one finger": 0, "equal weights": 0, "weight rule": 0}
    for m in range(len(want)):
        for f, (_, powers) in zip(fingers, products):
            f.update(int(min(powers[m], 0xFFFF)))
        weight = shifts(fingers)
        main, other = products[0][0][m], products[1][0][m]
        for name, value in (("one finger", main), ("equal weights", main + other),
                            ("weight rule", main + other / 2 ** weight[1])):
            decided = 1j ** np.round(np.angle(value) / (np.pi / 2))
            results[name] += abs(decided - want[m]) > 0.5
    return {name: count / len(want) for name, count in results.items()}


def main():
    parser = argparse.ArgumentParser(description="Combining weight model of the symbol unit")
    parser.add_argument("folder", nargs="?", help="test folder with weight.txt to replay")
    parser.add_argument("--study", type=int, default=0, help="symbols of the SF 4 study")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.study:
        print(f"symbol_weight: SF 4 study over {args.study} symbols", flush=True)
        for name, rate in study(args.study, args.seed).items():
            print(f"symbol_weight: {name}: symbol error rate {rate:.4f}")
    if args.folder:
        path = Path(args.folder) / "weight.txt"
        if not path.is_file():
            print(f"symbol_weight: FAIL, no {path.name} in the test folder")
            return 1
        checks, errors = replay(path)
        for line in errors[:10]:
            print(f"symbol_weight: {line}")
        if errors or checks == 0:
            print(f"symbol_weight: FAIL, {len(errors)} mismatches in {checks} checks")
            return 1
        print(f"symbol_weight: PASS, {checks} ratios and shifts match the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
