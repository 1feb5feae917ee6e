#!/usr/bin/env python3
# Carrier fraction checker

import argparse
import sys
from pathlib import Path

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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dir", nargs="?", help="test folder holding fraction_rtl.txt")
    parser.add_argument("--error", action="store_true", help="noise-free error for every M")
    args = parser.parse_args()
    if args.error:
        return report_error()
    return check_dump(Path(args.dir) / "fraction_rtl.txt")


if __name__ == "__main__":
    sys.exit(main())
