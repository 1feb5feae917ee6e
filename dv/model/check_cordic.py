#!/usr/bin/env python3
# CORDIC checker

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fixed  # noqa: E402

SHOW = 10


def main(argv):
    if len(argv) != 2:
        print("usage: check_cordic.py <test folder>")
        return 2
    path = Path(argv[1]) / "cordic.txt"
    if not path.is_file():
        print(f"check_cordic: ERROR {path.name} not found")
        print("check_cordic: FAIL")
        return 1

    # Parse every line; anything else is an error
    rows = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words or words[0].startswith("#"):
            continue
        try:
            if words[0] != "cordic" or len(words) != 5:
                raise ValueError
            rows.append([int(w, 0) for w in words[1:]])
        except ValueError:
            errors.append(f"cordic.txt:{number}: cannot parse '{raw.strip()}'")

    # Compare with the model
    mismatches = []
    if rows:
        table = np.array(rows, dtype=np.int64)
        re, im, mag, phase = table.T
        bad_input = (re < -32768) | (re > 32767) | (im < -32768) | (im > 32767)
        for row in np.flatnonzero(bad_input)[:SHOW]:
            errors.append(f"input ({re[row]}, {im[row]}) is not 16-bit signed")
        model_mag, model_phase = fixed.cordic(re, im)
        wrong = np.flatnonzero((model_mag != mag) | (model_phase != phase))
        for row in wrong:
            mismatches.append(f"in ({re[row]}, {im[row]}): rtl mag {mag[row]} phase {phase[row]}, "
                              f"model mag {model_mag[row]} phase {model_phase[row]}")

    print(f"check_cordic: compared {len(rows)} vectors")
    for text in errors[:SHOW]:
        print(f"check_cordic: ERROR {text}")
    for text in mismatches[:SHOW]:
        print(f"check_cordic: MISMATCH {text}")
    if len(mismatches) > SHOW:
        print(f"check_cordic: ... {len(mismatches) - SHOW} more mismatches")
    ok = bool(rows) and not errors and not mismatches
    if not rows:
        print("check_cordic: nothing was compared")
    print(f"check_cordic: {'PASS' if ok else 'FAIL'} ({len(rows)} compared, {len(mismatches)} mismatched, "
          f"{len(errors)} errors)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
