#!/usr/bin/env python3
# Acquisition peak against the mean of its own window

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import code, floating  # noqa: E402

BINS = 16
SEGMENT = 64
PULSE_REACH = 8


def parse_path(text):
    delay, re, im = (float(v) for v in text.split(","))
    return delay, complex(re, im)


def chips_of(args):
    if args.stored is not None:
        word = int(args.stored, 16)
        return [(word >> n) & 1 for n in range(args.period)]
    degree, poly_a, fill_a, poly_b, fill_b = args.gold
    return list(code.gold_code(int(degree), int(poly_a, 16), int(fill_a, 16), int(poly_b, 16),
                               int(fill_b, 16), args.period))


def window_cells(chips, segments, window, freq_bins, paths, start):
    """Energies of every offset and bin of one dwell without noise, with the
    reference at code phase 0 and the newest tap of offset 0 at start chips."""
    period = len(chips)
    values = np.array([1.0 - 2.0 * c for c in chips])
    length = SEGMENT * segments
    reference = values[np.arange(length) % period]
    cycles_per_chip = freq_bins / 1024.0
    cells = np.zeros((window, BINS))
    for offset in range(window):
        times = start + offset / 2.0 - (length - 1 - np.arange(length))
        received = np.zeros(length, complex)
        for delay, gain in paths:
            nearest = np.floor(times - delay).astype(int)
            waveform = np.zeros(length)
            for step in range(-PULSE_REACH, PULSE_REACH + 1):
                chip = nearest + step
                waveform += values[chip % period] * floating.raised_cosine(times - delay - chip)
            received += gain * waveform * np.exp(2j * np.pi * cycles_per_chip * times)
        sums = (reference * received).reshape(segments, SEGMENT).sum(axis=1)
        cells[offset] = np.abs(np.fft.fft(sums, BINS)) ** 2
    return cells


def main():
    parser = argparse.ArgumentParser(
        description="Ratio of the strongest cell to the mean cell of a search window, the "
        "quantity that the level test compares with T_l")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--stored", metavar="HEX", help="stored code, chip n in bit n")
    source.add_argument("--gold", nargs=5, metavar=("DEGREE", "POLY_A", "FILL_A", "POLY_B", "FILL_B"),
                        help="Gold pair, hexadecimal polynomials and fills")
    parser.add_argument("--period", type=int, required=True)
    parser.add_argument("--segments", type=int, required=True, help="M / 64")
    parser.add_argument("--window", type=int, required=True, help="N, half-chip offsets")
    parser.add_argument("--bins", type=float, default=0.0, help="carrier offset in bins")
    parser.add_argument("--path", type=parse_path, action="append", required=True,
                        metavar="DELAY,RE,IM", help="delay in chips and complex gain")
    parser.add_argument("--snr", type=float, help="chip SNR in dB for the noise of the sum")
    parser.add_argument("--thresh", type=lambda v: int(v, 16), default=0x1707,
                        help="level threshold register, unsigned 8.8")
    args = parser.parse_args()

    chips = chips_of(args)
    length = SEGMENT * args.segments
    print(f"acq_self_noise: period {len(chips)}, M {length}, N {args.window}, "
          f"carrier {args.bins} bins, {len(args.path)} path(s), T {args.thresh / 256:.2f}")

    # Sweep the sample phase of the window over one sample
    worst = None
    for start in (0.0, 0.125, 0.25, 0.375):
        print(f"acq_self_noise: window start {start} chip ...", flush=True)
        cells = window_cells(chips, args.segments, args.window, args.bins, args.path, start)
        peak = cells.max()
        total = cells.sum()
        line = f"acq_self_noise:   peak {peak * cells.size / total:.1f} times the mean without noise"
        ratio = peak * cells.size / total

        # Compare the mean cell with that of noise of the same power, M per unit power
        power = sum(abs(gain) ** 2 for _, gain in args.path)
        line += f", mean cell {total / cells.size / (length * power):.2f} times that of noise"
        if args.snr is not None:
            noise = cells.size * length / 10.0 ** (args.snr / 10.0)
            ratio = peak * cells.size / (total + noise)
            line += f", {ratio:.1f} with the noise of {args.snr} dB"
        print(line)
        worst = ratio if worst is None else min(worst, ratio)

    verdict = "below" if worst < args.thresh / 256 else "at or above"
    print(f"acq_self_noise: lowest ratio {worst:.1f}, {verdict} T")


if __name__ == "__main__":
    main()
