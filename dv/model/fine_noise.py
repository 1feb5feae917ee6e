#!/usr/bin/env python3
# Fine timing error against a known boundary

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from check_fine import parse  # noqa: E402

HYPOTHESES = 16


def read(path):
    """The SF, the chips (cycle, chip_in_sym, re, im) and the measurements of a fine.txt."""
    rows, errors = parse(path)
    if errors:
        sys.exit(f"fine_noise: {path}: {errors[0]}")
    configs = [values for kind, values in rows if kind == "config"]
    chips = [(v[0], v[1], v[3], v[4]) for kind, v in rows if kind == "chip"]
    measures = [tuple(v) for kind, v in rows if kind == "measure"]
    if not configs or not chips:
        sys.exit(f"fine_noise: {path} holds no config line or no chips")
    return configs[0][0], chips, measures


def main(argv):
    parser = argparse.ArgumentParser(
        description="Measurements of the fine timing in a fine.txt (+fine_dump=1) against the "
        "true boundary, with the noise on the chips between them")
    parser.add_argument("dir", type=Path, help="test folder holding fine.txt")
    parser.add_argument("--boundary", type=int, required=True,
                        help="true boundary as chip_in_sym of the main finger's count")
    args = parser.parse_args(argv)

    # Read the chips in order of arrival
    sf, chips, measures = read(args.dir / "fine.txt")
    if sf < HYPOTHESES:
        sys.exit("fine_noise: SF below 16 has one hypothesis a chip, nothing to compare")
    spacing = sf // HYPOTHESES
    offsets = [h * sf // HYPOTHESES for h in range(HYPOTHESES)]
    values = np.array([complex(c[2], c[3]) for c in chips])
    cycles = np.array([c[0] for c in chips])
    first = chips[0][1]

    # Stop on a jump, because chips are located by their count from the first
    counts = np.array([c[1] for c in chips])
    jumps = np.nonzero(counts[1:] != (counts[:-1] + 1) % sf)[0]
    if len(jumps):
        sys.exit(f"fine_noise: the chip count jumps after chip {jumps[0]}, which this "
                 "script does not follow")
    print(f"fine_noise: SF {sf}, {len(values)} chips from chip_in_sym {first}, "
          f"true boundary at {args.boundary}")

    # Take every boundary with half a symbol on both sides
    start = (args.boundary - first) % sf
    reach = sf // 2
    changes = 0
    for at in range(start, len(values), sf):
        if at < reach or at + reach > len(values):
            continue
        before = values[at - reach:at].mean()
        after = values[at:at + reach].mean()
        turn = np.angle(after / before, deg=True)
        if abs(turn) < 45.0:
            continue
        step = (before - after) / abs(before - after)
        level_before = np.real(before * np.conj(step))
        level_after = np.real(after * np.conj(step))
        projected = np.real(values[at - reach:at + reach] * np.conj(step))
        sigma = np.std(projected[:reach] - level_before)
        amplitude = (abs(before) + abs(after)) / 2.0

        # Maximum likelihood over half a symbol either side, as an ideal reference
        ideal = int(np.argmax(np.concatenate([[0.0], np.cumsum(projected)]))) - reach
        if abs(ideal) > max(spacing, 8):
            sys.exit(f"fine_noise: the chips put change {changes + 1} {ideal:+d} chips from "
                     f"{args.boundary}, so that is not the boundary of this run")
        changes += 1
        print(f"fine_noise: change {changes} at chip {at}, turn {turn:+.0f} degrees, "
              f"amplitude {amplitude:.1f}, noise {sigma:.1f} a rail "
              f"({10 * np.log10(amplitude ** 2 / (2 * sigma ** 2)):.2f} dB chip SNR), "
              f"ideal estimate {ideal:+d} chips")

        # Measurements of this change whose window holds the boundary. Each
        # comes about a symbol after its window.
        for cycle, hyp, value in measures:
            arrived = int(np.searchsorted(cycles, cycle, side="right"))
            if not at + reach <= arrived < at + 3 * reach:
                continue
            distance = (offsets[hyp] - args.boundary + reach) % sf - reach
            if abs(distance) > spacing:
                continue
            position = (offsets[hyp] + value - args.boundary + reach) % sf - reach
            if position == 0:
                print(f"fine_noise:   hypothesis {hyp:2d} measures {value:+6d}, on the boundary")
                continue
            # A measurement k chips late needs the k chips after the boundary,
            # whose mean is on the new symbol's side, to sum to the old side
            if position > 0:
                part = projected[reach:reach + position]
                mean = level_after * position
            else:
                part = projected[reach + position:reach]
                mean = level_before * -position
            score = (part.sum() - mean) / (sigma * np.sqrt(len(part)))
            print(f"fine_noise:   hypothesis {hyp:2d} measures {value:+6d}, {position:+d} chips, "
                  f"noise on those chips {score:+.2f} standard deviations")
    if changes == 0:
        sys.exit("fine_noise: no phase change at the boundary")
    print(f"fine_noise: {changes} changes")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
