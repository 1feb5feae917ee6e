#!/usr/bin/env python3
# DLL S-curve checker

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from check_plant import read_truth  # noqa: E402
from snf_model import floating  # noqa: E402

SHAPE_TOLERANCE = 0.02
ZERO_TOLERANCE = 1.0 / 64.0
DISC_ONE = 65536.0


def fail(message):
    print(f"check_scurve: ERROR {message}")
    print("check_scurve: FAIL")
    return 1


def read_scurve(path):
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if len(words) != 3 or words[0] != "scurve":
            raise ValueError(f"scurve.txt:{number}: cannot parse '{raw}'")
        rows.append((int(words[1]), int(words[2])))
    return rows


def chain_settings(truth):
    """Pulse, chip phase and code of the channel, or a reason the chain model does not apply."""
    channel = truth.get("channel")
    if channel is None or "code" not in truth or 0 not in truth["bursts"] or 0 not in truth["paths"]:
        return None, "chan_truth.txt lacks the channel, path 0, code or burst 0 line"
    if channel["ppm"] != 0.0 or len(truth["paths"]) != 1 or channel["sigma"] != 0.0:
        return None, "the chain model needs one path, no chip-rate offset and no noise"
    burst = truth["bursts"][0]
    period = truth["code"].size
    if burst["sf"] % period != 0:
        return None, f"SF {burst['sf']} is not a multiple of the code period {period}, so dumps are not whole periods"
    delay, _ = truth["paths"][0]
    return {
        "rolloff": channel["rolloff"],
        "span": int(channel["span"]),
        "sample_phase": float(np.mod(burst["start"] + delay, 1.0)),
        "chips": truth["code"],
    }, None


def main():
    parser = argparse.ArgumentParser(description="Compare a measured S-curve with the model of the receive chain")
    parser.add_argument("folder")
    parser.add_argument("--el-offset", type=int, default=32, help="early-late offset in 1/64 chip")
    parser.add_argument("--disc", choices=("power", "dot"), default="power")
    parser.add_argument("--raw", action="store_true", help="compare with the unnormalized discriminator")
    args = parser.parse_args()

    # Read the sweep and the channel truth
    folder = Path(args.folder)
    for name in ("scurve.txt", "chan_truth.txt"):
        if not (folder / name).is_file():
            return fail(f"{name} not found")
    try:
        rows = read_scurve(folder / "scurve.txt")
        truth = read_truth(folder / "chan_truth.txt")
    except ValueError as error:
        return fail(str(error))
    if len(rows) < 5:
        return fail(f"only {len(rows)} points")
    chain, reason = chain_settings(truth)
    if chain is None:
        return fail(reason)
    offsets = np.array([r[0] for r in rows], dtype=float) / 64.0
    measured = np.array([r[1] for r in rows], dtype=float)
    spacing = min(args.el_offset, 32) / 64.0
    print(f"check_scurve: chain of RRC roll-off {chain['rolloff']:.3f} span {chain['span']}, "
          f"recommended receive filter, chip centre {chain['sample_phase']:.4f} sample after a sample, "
          f"code period {chain['chips'].size}")

    # Fit the unknown scale and the sign of the nudge
    best = None
    for sign in (1.0, -1.0):
        model = floating.s_curve_chain(sign * offsets, spacing, args.disc, chain["rolloff"], chain["span"],
                                       sample_phase=chain["sample_phase"], chips=chain["chips"],
                                       normalized=not args.raw)
        scale = float(np.dot(model, measured) / np.dot(model, model))
        residual = float(np.max(np.abs(measured - scale * model)))
        if best is None or residual < best[0]:
            best = (residual, sign, scale, model)
    residual, sign, scale, model = best
    peak = float(np.max(np.abs(scale * model)))
    shape_error = residual / peak if peak > 0 else float("inf")

    # Show the deviation at the DISC format's own scale, not checked
    format_note = ""
    if not args.raw:
        fixed = np.copysign(DISC_ONE, scale) * model
        fixed_error = float(np.max(np.abs(measured - fixed))) / float(np.max(np.abs(fixed)))
        format_note = f", {100 * fixed_error:.2f}% at the format's scale of 65,536 (not checked)"

    # Show the ideal raised-cosine curve for comparison only
    ideal = floating.s_curve(sign * offsets, spacing, args.disc, "rrc", chain["rolloff"], normalized=not args.raw)
    ideal_scale = float(np.dot(ideal, measured) / np.dot(ideal, ideal))
    ideal_error = float(np.max(np.abs(measured - ideal_scale * ideal))) / float(np.max(np.abs(ideal_scale * ideal)))

    # Find the zero crossing of the measurement nearest to zero offset
    crossings = []
    for k in range(len(offsets) - 1):
        a, b = measured[k], measured[k + 1]
        if a == 0:
            crossings.append(offsets[k])
        elif a * b < 0:
            crossings.append(offsets[k] - a * (offsets[k + 1] - offsets[k]) / (b - a))
    zero = min(crossings, key=abs) if crossings else float("inf")

    for offset, value, expected in zip(offsets, measured, scale * model):
        print(f"check_scurve: offset {offset:+.4f} chip measured {value:+9.0f} model {expected:+9.0f}")
    print(f"check_scurve: {len(rows)} points over {offsets.min():+.3f}..{offsets.max():+.3f} chip, "
          f"{args.disc} discriminator, early-late offset {args.el_offset}/64 chip")
    print(f"check_scurve: fitted scale {abs(scale):.5g} ({abs(scale) / DISC_ONE:.4f} of the format), "
          f"largest deviation {100 * shape_error:.2f}% of the peak (target 2%){format_note}")
    print(f"check_scurve: the ideal raised-cosine curve would be {100 * ideal_error:.2f}% off (not checked)")
    print(f"check_scurve: zero crossing at {zero:+.4f} chip (target within {ZERO_TOLERANCE:.4f})")
    ok = shape_error <= SHAPE_TOLERANCE and abs(zero) <= ZERO_TOLERANCE
    print(f"check_scurve: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
