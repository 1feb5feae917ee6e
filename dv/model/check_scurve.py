#!/usr/bin/env python3
# DLL S-curve checker

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import floating  # noqa: E402

SHAPE_TOLERANCE = 0.02
ZERO_TOLERANCE = 1.0 / 64.0


def main():
    parser = argparse.ArgumentParser(description="Compare a measured S-curve with the model")
    parser.add_argument("folder")
    parser.add_argument("--el-offset", type=int, default=32, help="early-late offset in 1/64 chip")
    parser.add_argument("--disc", choices=("power", "dot"), default="power")
    parser.add_argument("--rolloff", type=float, default=floating.DEFAULT_ROLLOFF)
    parser.add_argument("--raw", action="store_true", help="compare with the unnormalized discriminator")
    args = parser.parse_args()

    path = Path(args.folder) / "scurve.txt"
    if not path.is_file():
        print(f"check_scurve: ERROR {path.name} not found")
        print("check_scurve: FAIL")
        return 1
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if len(words) != 3 or words[0] != "scurve":
            print(f"check_scurve: ERROR scurve.txt:{number}: cannot parse '{raw}'")
            print("check_scurve: FAIL")
            return 1
        rows.append((int(words[1]), int(words[2])))
    if len(rows) < 5:
        print(f"check_scurve: ERROR only {len(rows)} points")
        print("check_scurve: FAIL")
        return 1
    offsets = np.array([r[0] for r in rows], dtype=float) / 64.0
    measured = np.array([r[1] for r in rows], dtype=float)

    # Fit the unknown scale and the sign of the nudge; the DISC format sets the scale
    best = None
    for sign in (1.0, -1.0):
        model = floating.s_curve(sign * offsets, args.el_offset / 64.0, args.disc, "rrc", args.rolloff,
                                 normalized=not args.raw)
        scale = float(np.dot(model, measured) / np.dot(model, model))
        residual = float(np.max(np.abs(measured - scale * model)))
        if best is None or residual < best[0]:
            best = (residual, sign, scale, model)
    residual, sign, scale, model = best
    peak = float(np.max(np.abs(scale * model)))
    shape_error = residual / peak if peak > 0 else float("inf")

    # Zero crossing of the measurement nearest to zero offset
    crossings = []
    for k in range(len(offsets) - 1):
        a, b = measured[k], measured[k + 1]
        if a == 0:
            crossings.append(offsets[k])
        elif a * b < 0:
            crossings.append(offsets[k] - a * (offsets[k + 1] - offsets[k]) / (b - a))
    zero = min(crossings, key=abs) if crossings else float("inf")

    print(f"check_scurve: {len(rows)} points over {offsets.min():+.3f}..{offsets.max():+.3f} chip, "
          f"{args.disc} discriminator, early-late offset {args.el_offset}/64 chip")
    print(f"check_scurve: fitted scale {scale * sign:.4g}, largest deviation {100 * shape_error:.2f}% of the peak "
          f"(target 2%)")
    print(f"check_scurve: zero crossing at {zero:+.4f} chip (target within {ZERO_TOLERANCE:.4f})")
    ok = shape_error <= SHAPE_TOLERANCE and abs(zero) <= ZERO_TOLERANCE
    print(f"check_scurve: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
