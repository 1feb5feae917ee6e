#!/usr/bin/env python3
# Carrier turn of an M = 128 acquisition cell

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import code as codes  # noqa: E402
from snf_model import fixed, floating, fraction  # noqa: E402
import check_plant  # noqa: E402

LENGTH = 128
MAG_SHIFT = 8
BIN_DEGREES = 360.0 / fixed.BINS
# The frontend's latency from the channel's sample times to the index of its output
LATENCY = 16.0
FIT_SAMPLES = 60
BLOCK = 32
CLAMP = 7
AGC_LIMIT = 2047


def read_dump(path):
    dump = {"x": {}, "s": [], "d": [], "g": [], "w": []}
    last = None
    for line in path.read_text().splitlines():
        words = line.split()
        values = [int(v) for v in words[1:]]
        if words[0] == "x":
            dump["x"][values[0]] = complex(values[1], values[2])
        elif words[0] == "s":
            dump["s"].append(tuple(values))
        elif words[0] == "d":
            dump["d"].append(tuple(values))
        elif words[0] == "g":
            # Offsets rise within a dwell, so a lower offset opens the next dwell
            if last is None or values[0] < last:
                dump["g"].append({})
            last = values[0]
            dump["g"][-1][values[0]] = tuple(values[1:])
        elif words[0] == "w":
            dump["w"].append(tuple(values))
        else:
            raise ValueError(f"unknown dump line: {line}")
    return dump


def estimate(sums):
    """Best bin and parabola fraction of the cell, in floating point."""
    spectrum = np.abs(np.fft.fft(sums, fixed.BINS)) ** 2
    best = int(np.argmax(spectrum))
    low, peak, high = np.sqrt(spectrum[[(best - 1) % fixed.BINS, best, (best + 1) % fixed.BINS]])
    denominator = 2 * (2 * peak - low - high)
    part = 0.0 if denominator <= 0 else float(np.clip((high - low) / denominator, -0.5, 0.5))
    return (best - fixed.BINS if best >= fixed.BINS // 2 else best) + part


def segments(samples, weights):
    chips = samples[::2]
    return np.array([(chips[:64] * weights[:64]).sum(), (chips[64:] * weights[64:]).sum()])


def turn(sums):
    return (np.degrees(np.angle(sums[1] / sums[0])) + 180.0) % 360.0 - 180.0


def requantize(z, shift):
    half = (1 << shift) >> 1
    return (np.clip(np.floor((z.real + half) / (1 << shift)), -CLAMP, CLAMP)
            + 1j * np.clip(np.floor((z.imag + half) / (1 << shift)), -CLAMP, CLAMP))


def saturate(z):
    return np.clip(z.real, -AGC_LIMIT - 1, AGC_LIMIT) + 1j * np.clip(z.imag, -AGC_LIMIT - 1, AGC_LIMIT)


def ideal(truth, burst, indices):
    """Noise-free filter input of every path, unit gain, from the transmitted preamble chips."""
    channel = truth["channel"]
    out = np.zeros(indices.size, complex)
    for delay, gain in truth["paths"].values():
        position = (indices - LATENCY - burst["start"] - delay) / 2.0
        chips = np.arange(int(burst["chips"]))
        near = chips[(chips > position.min() - 10) & (chips < position.max() + 10)]
        signs = codes.to_signs(codes.chips_at(truth["code"], near))
        pulses = floating.raised_cosine(position[:, None] - near[None, :], channel["rolloff"])
        out += gain * (signs[None, :] * pulses).sum(axis=1)
    return out * np.exp(1j * channel["phase"])


def residual(dump, truth, indices):
    """Carrier left on the filter input by the word in use, in cycles per sample for every index.
    A word counts from the sample of its dump line on, so a cell should not span a change."""
    words = np.zeros(indices.size)
    for sample, word in dump["w"]:
        words[indices >= sample] = word
    return truth["channel"]["carrier"] - words / 2.0**32


def trace_cell(dump, truth, start, offset, trials, rng, extra_shift=0):
    index = [i for i, (s, _) in enumerate(dump["d"]) if s == start]
    if not index:
        raise ValueError(f"no dwell starts on sample {start}")
    reference = dump["d"][index[0]][1]
    newest = start + offset
    indices = np.arange(newest - 2 * (LENGTH - 1), newest + 1)
    samples = np.array([dump["x"][i] for i in indices])
    shifts = np.array([[s for (first, s) in dump["s"] if first <= i][-1] for i in indices])
    shift = int(shifts[-1])
    weights = fixed.reference_weights(truth["code"], reference, LENGTH)

    # Compare the segment sums with the fixed-point model
    buffer = fixed.SampleBuffer.from_samples(indices, samples.real.astype(np.int64),
                                             samples.imag.astype(np.int64), shifts)
    p_re, p_im = fixed.segment_sums(buffer, np.array([newest]), weights)
    model = (int(p_re[0, 0]), int(p_im[0, 0]), int(p_re[0, 1]), int(p_im[0, 1]))
    rtl = dump["g"][index[0]].get(offset)
    x_re, x_im = fixed.fft16(p_re, p_im)
    energy = fixed.energy(x_re[0], x_im[0], MAG_SHIFT)
    best = int(np.argmax(energy))
    near = [int(energy[(best + k) % fixed.BINS]) for k in (-1, 0, 1)]
    word = fraction.carrier_word(0, best, *near)
    word -= (word >> 31) << 32
    print(f"cell: dwell start {start}, reference {reference}, offset {offset}, shift {shift}")
    print(f"  segment sums, model {model}, RTL {rtl}")
    print(f"  bin {best}, energies {near}, word {word} ({word / fraction.BIN_WORD:+.3f} bins)")
    if rtl != model:
        print("  FAILED: the RTL segment sums differ from the model")
        return False

    # Fit the settled gain and block gains of the ideal two-path input
    burst = [b for b in truth["bursts"].values() if b["start"] <= newest][-1]
    offset = residual(dump, truth, indices)
    clean = ideal(truth, burst, indices) * np.exp(2j * np.pi * np.cumsum(offset))
    print(f"  carrier left by the word in use {offset.mean() * 2.0**32 / fraction.BIN_WORD:+.3f} bins")
    late = indices > newest - FIT_SAMPLES
    settled = np.vdot(clean[late], samples[late]) / np.vdot(clean[late], clean[late])
    noise = samples[late] - settled * clean[late]
    sigma = np.sqrt(np.mean(np.abs(noise) ** 2) / 2.0)
    gains = np.zeros(indices.size)
    for first in range(0, indices.size, BLOCK):
        part = slice(first, first + BLOCK)
        gains[part] = abs(np.vdot(clean[part], samples[part]) / np.vdot(clean[part], clean[part]))
    print(f"  settled gain {abs(settled):.0f} at {np.degrees(np.angle(settled)):.1f} deg, block gains "
          f"{gains[0]:.0f} to {gains[-1]:.0f}, noise {sigma:.0f} per rail")

    # Turn of the recorded input and of noise-free inputs
    rotation = np.exp(1j * np.angle(settled))
    # Requantize the modelled cases with the extra shift, if one is asked for
    shift += extra_shift
    if extra_shift:
        print(f"  modelled cases requantized with shift {shift}")
    cases = {
        "recorded input, requantized": requantize(samples, shift),
        "recorded input, no clamp": samples,
        "ideal, settled gain": settled * clean,
        "ideal, settled gain, requantized": requantize(settled * clean, shift),
        "ideal, block gains, both clamps": requantize(saturate(rotation * gains * clean), shift),
    }
    for name, values in cases.items():
        sums = segments(values, weights)
        print(f"  {name:34s} turn {turn(sums):6.1f} deg, estimate {estimate(sums):+.2f} bins")

    # Spread of the estimate with the recorded noise level
    variants = {
        "settled gain, no clamp": lambda n: settled * clean + n,
        "settled gain, requantized": lambda n: requantize(settled * clean + n, shift),
        "block gains, both clamps": lambda n: requantize(saturate(rotation * gains * clean + n), shift),
    }
    for name, build in variants.items():
        results = np.array([estimate(segments(build(sigma * (rng.standard_normal(indices.size)
                                                              + 1j * rng.standard_normal(indices.size))),
                                              weights)) for _ in range(trials)])
        print(f"  {trials} noise draws, {name:26s} mean {results.mean():+.2f}, rms "
              f"{np.sqrt(np.mean(results ** 2)):.2f}, beyond half a bin {np.mean(np.abs(results) > 0.5):.0%}")
    return True


def main():
    parser = argparse.ArgumentParser(description="Trace the carrier turn of M = 128 cells of a tb_top "
                                     "run made with +acq_dump=1")
    parser.add_argument("folder", type=Path)
    parser.add_argument("cells", nargs="+", help="DWELL_START:OFFSET")
    parser.add_argument("--trials", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--extra-shift", type=int, default=0,
                        help="requantize the modelled cases this many bits more coarsely")
    args = parser.parse_args()
    dump = read_dump(args.folder / "acq_dump.txt")
    truth = check_plant.read_truth(args.folder / "chan_truth.txt")
    rng = np.random.default_rng(args.seed)
    good = True
    for cell in args.cells:
        start, offset = (int(v) for v in cell.split(":"))
        good &= trace_cell(dump, truth, start, offset, args.trials, rng, args.extra_shift)
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
