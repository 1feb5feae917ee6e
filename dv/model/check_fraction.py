#!/usr/bin/env python3
# Carrier fraction checker

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fraction  # noqa: E402

M_LIMITS = ((768, 0.08), (1024, 0.25))


def check_dump(path):
    if not path.is_file():
        print(f"TEST FAILED: {path} not found")
        return 1
    compared = 0
    mismatches = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 4:
            print(f"TEST FAILED: line {number} not parsed: {line!r}")
            return 1
        below, peak, above, seen = (int(f) for f in fields)
        want = fraction.fraction(below, peak, above)
        compared += 1
        if seen != want:
            mismatches += 1
            if mismatches <= 10:
                print(f"mismatch: cell {below} {peak} {above}, design {seen}, model {want}")
    print(f"check_fraction: {compared} cells compared, {mismatches} mismatches")
    if compared == 0 or mismatches:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


def report_error():
    # Print the noise-free error for every M against the limits of the channel control guide
    failed = False
    for segments in range(2, 17):
        worst = fraction.worst_error(segments)
        limit = next(limit for top, limit in M_LIMITS if 64 * segments <= top)
        failed |= worst >= limit
        print(f"M = {64 * segments:5d}: worst error {worst:.3f} bin (limit {limit})")
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


def report_noise(segments, chip_snr_db, whole_bin, trials, seed):
    # Error of the hand-off word from one whole cell of a lone path in white noise, with the
    # carrier anywhere in the bin around whole_bin and the energies scaled to 16 bits
    rng = np.random.default_rng(seed)
    amplitude = np.sqrt(10 ** (chip_snr_db / 10))
    chips = np.arange(64 * segments)
    turns = np.exp(-2j * np.pi * np.outer(np.arange(16), np.arange(segments)) / 16)
    errors = np.empty(trials)
    for trial in range(trials):
        carrier = whole_bin + rng.uniform(-0.5, 0.5)
        noise = rng.normal(size=chips.size) + 1j * rng.normal(size=chips.size)
        signal = amplitude * np.exp(2j * np.pi * carrier * chips / 1024) + noise / np.sqrt(2)
        energies = np.abs(turns @ signal.reshape(segments, 64).sum(axis=1)) ** 2
        energies = np.floor(energies * 60000 / energies.max()).astype(int)
        peak = int(np.argmax(energies))
        below, above = energies[(peak - 1) % 16], energies[(peak + 1) % 16]
        signed_bin = peak - 16 if peak >= 8 else peak
        estimate = signed_bin + fraction.fraction(below, energies[peak], above) / 128
        errors[trial] = (estimate - carrier + 8) % 16 - 8
    size = np.abs(errors)
    print(f"M = {64 * segments}, chip SNR {chip_snr_db} dB, carrier in bin {whole_bin}, "
          f"{trials} cells: rms error "
          f"{np.sqrt(np.mean(errors ** 2)):.3f} bin, {np.mean(size > 0.5):.3f} beyond half a bin, "
          f"largest {size.max():.2f} bin")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dir", nargs="?", help="test folder holding fraction_rtl.txt")
    parser.add_argument("--error", action="store_true", help="noise-free error for every M")
    parser.add_argument("--noise", type=float, metavar="SNR",
                        help="print the error in white noise at this chip SNR in dB")
    parser.add_argument("--segments", type=int, default=2, help="segments of the cell (--noise)")
    parser.add_argument("--bin", type=int, default=0,
                        help="whole bin of the carrier, -8 to 7 (--noise)")
    parser.add_argument("--trials", type=int, default=10000, help="cells drawn (--noise)")
    parser.add_argument("--seed", type=int, default=1, help="noise seed (--noise)")
    args = parser.parse_args()
    if args.error:
        return report_error()
    if args.noise is not None:
        return report_noise(args.segments, args.noise, args.bin, args.trials, args.seed)
    return check_dump(Path(args.dir) / "fraction_rtl.txt")


if __name__ == "__main__":
    sys.exit(main())
