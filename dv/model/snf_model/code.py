# Spreading codes

import numpy as np

RESET_DEGREE = 10
RESET_POLY_A = 0x000009
RESET_FILL_A = 0x0003FF
RESET_POLY_B = 0x00034D
RESET_FILL_B = 0x0003FF
RESET_PERIOD = 1023


def lfsr_bits(degree, poly, fill, length):
    """Return a[0..length-1] for a[n+d] = xor of a[n+i] over the set bits i of poly."""
    if not 2 <= degree <= 24:
        raise ValueError(f"LFSR degree {degree} outside 2..24")
    mask = (1 << degree) - 1
    poly &= mask
    state = fill & mask
    out = np.empty(length, dtype=np.uint8)

    # Keep a[n..n+d-1] in bits 0..d-1 of state
    for n in range(length):
        out[n] = state & 1
        feedback = (state & poly).bit_count() & 1
        state = (state >> 1) | (feedback << (degree - 1))
    return out


def gold_code(degree, poly_a, fill_a, poly_b, fill_b, period):
    """Chips c[0..P-1] of the Gold pair, 0 for +1 and 1 for -1."""
    if not 1 <= period < (1 << 24):
        raise ValueError(f"code period {period} outside 1..2^24-1")
    a = lfsr_bits(degree, poly_a, fill_a, period)
    b = lfsr_bits(degree, poly_b, fill_b, period)
    return a ^ b


def reset_code():
    return gold_code(RESET_DEGREE, RESET_POLY_A, RESET_FILL_A,
                     RESET_POLY_B, RESET_FILL_B, RESET_PERIOD)


def stored_code_from_words(words, period):
    """Chip n is bit (n mod 32) of 32-bit word floor(n/32)."""
    if not 1 <= period <= 4096:
        raise ValueError(f"stored code period {period} outside 1..4096")
    words = np.asarray(words, dtype=np.uint64)
    bits = ((words[:, None] >> np.arange(32, dtype=np.uint64)) & 1).astype(np.uint8)
    chips = bits.reshape(-1)
    if chips.size < period:
        raise ValueError(f"{chips.size} stored chips for a period of {period}")
    return chips[:period].copy()


def stored_code_to_words(chips):
    chips = np.asarray(chips, dtype=np.uint64)
    count = (chips.size + 31) // 32
    padded = np.zeros(count * 32, dtype=np.uint64)
    padded[:chips.size] = chips
    weights = np.uint64(1) << np.arange(32, dtype=np.uint64)
    return (padded.reshape(count, 32) * weights).sum(axis=1).astype(np.uint64)


def chips_at(code, phases):
    """Chip values c[n mod P] for an array of code phases."""
    code = np.asarray(code)
    return code[np.asarray(phases, dtype=np.int64) % code.size]


def to_signs(chips):
    return 1 - 2 * np.asarray(chips, dtype=np.int64)
