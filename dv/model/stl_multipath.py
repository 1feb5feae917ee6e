#!/usr/bin/env python3
"""Timing error bias of the symbol timing loop on a multipath channel.

Forms e and E of the main finger from noise-free chips (symbol unit guide,
Finger integrators) with the generator frame at the true boundary and one chip
either side, for the main path alone and for every path. The pulse is the
raised cosine of the RRC pair. The defaults are the channel and stored code
of top_random_s8.

    python3 dv/model/stl_multipath.py [--symbols N] [--seed S]
"""

from __future__ import annotations

import argparse

import numpy as np

# top_random_s8: stored code of period 23 (chip n is bit n), delays in chips
S8_CODE_WORD = 0x0025C9F7
S8_PERIOD = 23
S8_PATHS = [
    (0.824076, 1.0 + 0.0j),
    (3.685938, 0.423653 + 0.0j),
    (21.129124, -0.481567 - 0.032720j),
    (26.427227, -0.391296 + 0.004821j),
]
S8_SF = 32
ROLLOFF = 0.35
PULSE_SPAN = 8


def raised_cosine(t: np.ndarray) -> np.ndarray:
    # Step off the removable singularity at |t| = 1 / (2 rolloff)
    denominator = 1.0 - (2.0 * ROLLOFF * t) ** 2
    denominator = np.where(np.abs(denominator) < 1e-9, 1e-9, denominator)
    return np.sinc(t) * np.cos(np.pi * ROLLOFF * t) / denominator


def despread(code: np.ndarray, paths, sf: int, symbols: int, rng) -> tuple[np.ndarray, int]:
    # Differential QPSK symbols on every chip
    phases = np.cumsum(rng.integers(0, 4, symbols)) * (np.pi / 2)
    chips = np.arange(symbols * sf)
    sent = np.exp(1j * phases[chips // sf]) * code[chips % len(code)]

    # Main finger samples at its own chip centres and wipes its code
    first = 2 * PULSE_SPAN + 64
    taken = np.arange(first, len(sent) - first)
    main_delay = paths[0][0]
    received = np.zeros(len(taken), complex)
    for delay, gain in paths:
        times = taken + main_delay - delay
        for j in range(-PULSE_SPAN, PULSE_SPAN + 1):
            index = np.round(times).astype(int) + j
            received += gain * sent[index] * raised_cosine(times - index)
    return received * code[taken % len(code)], first


def bias(wiped: np.ndarray, first: int, sf: int, offset: int) -> float:
    # Generator frame: symbol m starts at chip m SF + offset
    def integral(start: int, stop: int) -> complex:
        return wiped[start - first:stop - first].sum()

    error = 0.0
    energy = 0.0
    last = first + len(wiped)
    for m in range(first // sf + 2, last // sf - 2):
        start = m * sf + offset
        previous = integral(start - sf, start)
        current = integral(start, start + sf)
        middle = integral(start - sf // 2, start + sf // 2)
        h = (previous - current) / 2
        error += float(np.real(middle * np.conj(h)))
        energy += float(abs(h) ** 2)
    return error / energy * sf / 2


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--symbols", type=int, default=3000)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()

    code = np.array([1 - 2 * ((S8_CODE_WORD >> n) & 1) for n in range(S8_PERIOD)], float)
    print(f"stl_multipath: SF {S8_SF}, stored code of period {S8_PERIOD}, "
          f"{len(S8_PATHS)} paths, {args.symbols} DQPSK symbols", flush=True)
    for label, paths in (("main path", S8_PATHS[:1]), ("all paths", S8_PATHS)):
        wiped, first = despread(code, paths, S8_SF, args.symbols, np.random.default_rng(args.seed))
        for offset in (0, 1, -1):
            # A generator boundary one chip early is a true error of +1 chip
            print(f"{label}: true error {-offset:+d} chip, e/E x SF/2 "
                  f"{bias(wiped, first, S8_SF, offset):+.3f} chip", flush=True)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
