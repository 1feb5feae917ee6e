"""Carrier fraction between Doppler bins at the hand-off, bit-exact."""

import numpy as np

ENERGY_W = 16
ROOT_FRACTION = 4
ROOT_W = ENERGY_W // 2 + ROOT_FRACTION
FRACTION_BITS = 7
HALF_BIN = 1 << (FRACTION_BITS - 1)
BIN_WORD = 1 << 21
FRACTION_SHIFT = 21 - FRACTION_BITS
WORD_MASK = (1 << 32) - 1


def root(energy):
    """Magnitude of a bin, floor(sqrt(energy * 2^8)) by the bitwise method."""
    radicand = int(energy) << (2 * ROOT_FRACTION)
    remainder = 0
    result = 0
    for step in range(ROOT_W - 1, -1, -1):
        remainder = (remainder << 2) | ((radicand >> (2 * step)) & 3)
        trial = (result << 2) | 1
        result <<= 1
        if remainder >= trial:
            remainder -= trial
            result |= 1
    return result


def fraction(below, peak, above):
    """Signed offset from the peak bin in 1/128 bin, within half a bin.

    Three-point parabola through the magnitudes of bins b-1, b and b+1:
    (m_above - m_below) / (2 (2 m_peak - m_above - m_below)).
    """
    m_below, m_peak, m_above = root(below), root(peak), root(above)
    numerator = m_above - m_below
    denominator = 2 * (2 * m_peak - m_above - m_below)
    if denominator <= 0 or numerator == 0:
        return 0
    size = abs(numerator)
    if 2 * size >= denominator:
        quotient = HALF_BIN
    else:
        # Restoring divide, one quotient bit per step
        remainder = size
        quotient = 0
        for _ in range(FRACTION_BITS):
            remainder <<= 1
            quotient <<= 1
            if remainder >= denominator:
                remainder -= denominator
                quotient |= 1
    return quotient if numerator > 0 else -quotient


def carrier_word(centre, bin_, below, peak, above):
    """Carrier word of the hand-off: centre plus the signed bin and its fraction."""
    signed_bin = bin_ - 16 if bin_ >= 8 else bin_
    word = centre + signed_bin * BIN_WORD + fraction(below, peak, above) * (1 << FRACTION_SHIFT)
    return word & WORD_MASK


def bin_response(offset, segments):
    """Noise-free energy of a bin at `offset` bins from the carrier, M = 64 segments."""
    phases = np.exp(2j * np.pi * offset * np.arange(segments) / 16)
    return abs(phases.sum() * np.sinc(offset * 64 / 1024)) ** 2


def worst_error(segments, steps=257, scale=None):
    """Largest noise-free error of the fraction in bins, carrier anywhere in the bin."""
    peak_energy = bin_response(0, segments)
    if scale is None:
        scale = 60000 / peak_energy
    worst = 0.0
    for carrier in np.linspace(-0.5, 0.5, steps):
        cells = [int(scale * bin_response(carrier - k, segments)) for k in (-1, 0, 1)]
        estimate = fraction(*cells) / (1 << FRACTION_BITS)
        worst = max(worst, abs(estimate - carrier))
    return worst
