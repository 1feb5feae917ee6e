# Floating-point model

import numpy as np
from scipy import special, stats

BINS = 16
SEGMENT_CHIPS = 64
BIN_CHIPS = BINS * SEGMENT_CHIPS
DEFAULT_ROLLOFF = 0.35


def db_to_ratio(db):
    return 10.0 ** (np.asarray(db, dtype=float) / 10.0)


def ratio_to_db(ratio):
    return 10.0 * np.log10(ratio)


# Differential detection

def ber_dbpsk(ebn0_db):
    return 0.5 * np.exp(-db_to_ratio(ebn0_db))


def ber_dqpsk(ebn0_db):
    """Gray-coded DQPSK with differential detection, Pb = Q1(a, b) - I0(ab) exp(-(a^2+b^2)/2) / 2."""
    gamma = db_to_ratio(ebn0_db)
    a = np.sqrt(2.0 * gamma * (1.0 - np.sqrt(0.5)))
    b = np.sqrt(2.0 * gamma * (1.0 + np.sqrt(0.5)))
    marcum = stats.ncx2.sf(b * b, 2, a * a)
    bessel = 0.5 * special.i0e(a * b) * np.exp(a * b - 0.5 * (a * a + b * b))
    return marcum - bessel


def bits_per_symbol(dqpsk):
    return 2 if dqpsk else 1


def ebn0_from_chip_snr(chip_snr_db, sf, dqpsk):
    """Eb/N0 in dB from the chip SNR Ec/N0 in dB."""
    return np.asarray(chip_snr_db, dtype=float) + ratio_to_db(sf / bits_per_symbol(dqpsk))


def chip_snr_from_ebn0(ebn0_db, sf, dqpsk):
    return np.asarray(ebn0_db, dtype=float) - ratio_to_db(sf / bits_per_symbol(dqpsk))


def ber(ebn0_db, dqpsk):
    return ber_dqpsk(ebn0_db) if dqpsk else ber_dbpsk(ebn0_db)


def ber_at_chip_snr(chip_snr_db, sf, dqpsk):
    return ber(ebn0_from_chip_snr(chip_snr_db, sf, dqpsk), dqpsk)


def ebn0_for_ber(target, dqpsk, low=-5.0, high=20.0):
    """Eb/N0 in dB at which the ideal BER equals target."""
    for _ in range(80):
        mid = 0.5 * (low + high)
        if ber(mid, dqpsk) > target:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


# Phase change in quarter turns for the dibit (first, second)
GRAY_PHASE = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}


def differential_encode(bits, dqpsk, reference=1.0 + 0j):
    """Symbols after the reference symbol: DBPSK bit 1 turns by pi, DQPSK by the Gray map."""
    bits = np.asarray(bits, dtype=np.int64)
    if dqpsk:
        pairs = bits.reshape(-1, 2)
        quarter = np.array([GRAY_PHASE[(int(f), int(s))] for f, s in pairs])
    else:
        quarter = 2 * bits
    return reference * np.exp(0.5j * np.pi * np.cumsum(quarter))


def differential_decide(symbols, dqpsk, reference=1.0 + 0j):
    """Hard bits from the products z[i] conj(z[i-1]), the first against the reference."""
    symbols = np.asarray(symbols, dtype=complex)
    previous = np.concatenate(([reference], symbols[:-1]))
    product = symbols * np.conj(previous)
    if not dqpsk:
        return (product.real < 0).astype(np.int64)
    turned = product * np.exp(0.25j * np.pi)
    first = (turned.imag < 0).astype(np.int64)
    second = (turned.real < 0).astype(np.int64)
    return np.stack([first, second], axis=-1).reshape(-1)


def monte_carlo_ber(ebn0_db, dqpsk, bits, rng):
    """BER of ideal differential detection over complex AWGN, with Es = 1."""
    per_symbol = bits_per_symbol(dqpsk)
    bits = bits - bits % per_symbol
    data = rng.integers(0, 2, bits)
    symbols = differential_encode(data, dqpsk)
    esn0 = db_to_ratio(ebn0_db) * per_symbol
    sigma = np.sqrt(0.5 / esn0)
    reference = 1.0 + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
    noisy = symbols + sigma * (rng.standard_normal(symbols.size) + 1j * rng.standard_normal(symbols.size))
    decided = differential_decide(noisy, dqpsk, reference)
    return np.count_nonzero(decided != data) / bits


def ber_interval(errors, bits, z=4.0):
    """Wilson score interval of a measured error rate."""
    p = errors / bits
    centre = (p + z * z / (2 * bits)) / (1 + z * z / bits)
    half = z * np.sqrt(p * (1 - p) / bits + z * z / (4 * bits * bits)) / (1 + z * z / bits)
    return max(0.0, centre - half), min(1.0, centre + half)


# Chip pulses

def raised_cosine(tau, rolloff=DEFAULT_ROLLOFF):
    """Raised-cosine pulse at tau chips, the RRC chip pulse after its matched filter."""
    tau = np.asarray(tau, dtype=float)
    denominator = 1.0 - (2.0 * rolloff * tau) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(tau) * np.cos(np.pi * rolloff * tau) / safe
    limit = (np.pi / 4.0) * np.sinc(1.0 / (2.0 * rolloff)) if rolloff > 0 else 0.0
    return np.where(singular, limit, value)


def triangle(tau):
    """Rectangular chip after its matched filter."""
    return np.maximum(0.0, 1.0 - np.abs(np.asarray(tau, dtype=float)))


def chip_correlation(tau, pulse="rrc", rolloff=DEFAULT_ROLLOFF):
    if pulse == "rrc":
        return raised_cosine(tau, rolloff)
    if pulse == "rect":
        return triangle(tau)
    raise ValueError(f"unknown chip pulse {pulse}")


def rrc_taps(rolloff, samples_per_chip, span_chips):
    """Root-raised-cosine impulse response, unit energy, centred, 2 span + 1 chips long."""
    t = np.arange(-span_chips * samples_per_chip, span_chips * samples_per_chip + 1) / samples_per_chip
    return rrc_pulse(t, rolloff) / np.sqrt(np.sum(rrc_pulse(t, rolloff) ** 2))


def rrc_pulse(t, rolloff=DEFAULT_ROLLOFF):
    """Root-raised-cosine pulse at t chips, peak 1 + beta (4/pi - 1)."""
    t = np.asarray(t, dtype=float)
    beta = rolloff
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9 if beta > 0 else np.zeros_like(zero)
    rest = ~(zero | edge)
    out[zero] = 1.0 + beta * (4.0 / np.pi - 1.0)
    if beta > 0:
        out[edge] = (beta / np.sqrt(2.0)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                             + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    numerator = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    out[rest] = numerator / (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


# Acquisition

def coherent_gain(freq_bins, bin_, segments):
    """|X_k| / M for a unit chip stream turning by freq_bins bins of chip rate/1024."""
    length = SEGMENT_CHIPS * segments
    chips = np.arange(length)
    segment = chips // SEGMENT_CHIPS
    turn = np.exp(2j * np.pi * freq_bins * chips / BIN_CHIPS)
    twiddle = np.exp(-2j * np.pi * bin_ * segment / BINS)
    return abs(np.sum(turn * twiddle)) / length


def acq_threshold(dwells, pfa=1e-4):
    """Threshold over the mean noise cell for a false-alarm probability pfa per cell."""
    return special.gammainccinv(dwells, pfa) / dwells


def acq_threshold_register(dwells, pfa=1e-4):
    """The same threshold in the unsigned 8.8 format of LEVEL_l.THRESH."""
    return int(round(256.0 * acq_threshold(dwells, pfa)))


def acq_pfa(dwells, threshold):
    return special.gammaincc(dwells, threshold * dwells)


# Dwells of a round that share samples

def dwell_correlation(dwells, segments, window):
    """Noise correlation of the dwells of a round, the share of the M chips two dwells both see.

    Dwell d+1 starts N samples after dwell d with its reference N/2 chips on, so the same
    sample meets the same chip in both wherever their M-chip spans overlap."""
    length = SEGMENT_CHIPS * segments
    step = window / 2.0
    index = np.arange(dwells)
    return np.clip(1.0 - np.abs(index[:, None] - index[None, :]) * step / length, 0.0, 1.0)


def dwell_weights(dwells, segments, window):
    """Eigenvalues of dwell_correlation, the weights of the independent exponential terms."""
    return np.linalg.eigvalsh(dwell_correlation(dwells, segments, window))


def sum_exponential_sf(weights, x):
    """P(sum of w_i E_i >= x) for unit exponentials E_i, by partial fractions.

    Equal weights (dwells that share no sample) give a gamma variable. Dwells that overlap
    give distinct weights, and a pair closer than 1e-6 of their size is refused."""
    weights = np.sort(np.asarray(weights, dtype=float))
    if weights[-1] - weights[0] < 1e-6 * weights[-1]:
        return special.gammaincc(weights.size, x / weights[-1])
    if np.min(np.diff(weights)) < 1e-6 * weights[-1]:
        raise ValueError(f"weights {weights} too close for partial fractions")
    total = 0.0
    for i, w in enumerate(weights):
        others = np.delete(weights, i)
        total += np.prod(w / (w - others)) * np.exp(-x / w)
    return float(min(max(total, 0.0), 1.0))


def acq_round_pfa(dwells, threshold, segments, window):
    """False-alarm probability of a cell whose dwells share samples, threshold over the mean cell."""
    weights = dwell_weights(dwells, segments, window)
    return sum_exponential_sf(weights, threshold * np.sum(weights))


def acq_round_threshold(dwells, pfa, segments, window):
    """Threshold over the mean cell for pfa per cell when the dwells share samples."""
    low, high = 0.0, 255.0
    for _ in range(60):
        mid = 0.5 * (low + high)
        if acq_round_pfa(dwells, mid, segments, window) > pfa:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def acq_round_threshold_register(dwells, pfa, segments, window):
    """The same threshold in the unsigned 8.8 format of LEVEL_l.THRESH, at most 0xFFFF."""
    return min(0xFFFF, int(np.floor(256.0 * acq_round_threshold(dwells, pfa, segments, window) + 0.5)))


def acq_round_monte_carlo(segments, dwells, window, trials, rng, bin_=0):
    """Noise cells of a round of back-to-back dwells, each dwell N/2 chips on, sigma^2 = 1."""
    length = SEGMENT_CHIPS * segments
    step = window // 2
    span = length + (dwells - 1) * step
    noise = np.sqrt(0.5) * (rng.standard_normal((trials, span)) + 1j * rng.standard_normal((trials, span)))
    code = rng.choice((-1.0, 1.0), size=(trials, span))
    products = noise * code
    segment_index = np.arange(length) // SEGMENT_CHIPS
    statistic = np.zeros(trials)
    for d in range(dwells):
        part = products[:, d * step:d * step + length]
        sums = np.zeros((trials, BINS), dtype=complex)
        np.add.at(sums.T, segment_index, part.T)
        spectrum = np.fft.fft(sums, axis=1)
        statistic += np.abs(spectrum[:, bin_]) ** 2
    return statistic / (dwells * length)


def acq_noncentrality(chip_snr_db, segments, freq_bins=0.0, bin_=0, timing_chips=0.0,
                      pulse="rrc", rolloff=DEFAULT_ROLLOFF):
    """Per-dwell noncentrality 2|S|^2 / (M sigma^2) of the cell at (offset, bin_)."""
    length = SEGMENT_CHIPS * segments
    amplitude = chip_correlation(timing_chips, pulse, rolloff) * coherent_gain(freq_bins, bin_, segments)
    return 2.0 * db_to_ratio(chip_snr_db) * length * amplitude ** 2


def acq_pd(chip_snr_db, segments, dwells, pfa=1e-4, freq_bins=0.0, bin_=0, timing_chips=0.0,
           pulse="rrc", rolloff=DEFAULT_ROLLOFF):
    """Probability that the cell at (offset, bin_) passes the threshold for pfa after K dwells."""
    threshold = acq_threshold(dwells, pfa)
    lam = acq_noncentrality(chip_snr_db, segments, freq_bins, bin_, timing_chips, pulse, rolloff)
    return stats.ncx2.sf(2.0 * dwells * threshold, 2 * dwells, dwells * lam)


def acq_snr_for_pd(pd, segments, dwells, pfa=1e-4, **kwargs):
    """Chip SNR in dB at which acq_pd reaches pd."""
    low, high = -40.0, 30.0
    for _ in range(80):
        mid = 0.5 * (low + high)
        if acq_pd(mid, segments, dwells, pfa, **kwargs) < pd:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def acq_monte_carlo(chip_snr_db, segments, dwells, trials, rng, freq_bins=0.0, bin_=0):
    """Cell statistics from white chip noise, with sigma^2 = 1, for checking acq_pd."""
    length = SEGMENT_CHIPS * segments
    amplitude = np.sqrt(db_to_ratio(chip_snr_db))
    chips = np.arange(length)
    turn = amplitude * np.exp(2j * np.pi * freq_bins * chips / BIN_CHIPS)
    segment_index = chips // SEGMENT_CHIPS
    statistic = np.zeros(trials)
    for _ in range(dwells):
        noise = np.sqrt(0.5) * (rng.standard_normal((trials, length)) + 1j * rng.standard_normal((trials, length)))
        phase = np.exp(2j * np.pi * rng.random((trials, 1)))
        samples = turn[None, :] * phase + noise
        sums = np.zeros((trials, BINS), dtype=complex)
        np.add.at(sums.T, segment_index, samples.T)
        spectrum = np.fft.fft(sums, axis=1)
        statistic += np.abs(spectrum[:, bin_]) ** 2
    return statistic / (dwells * length)


# Delay-locked loop

# Recommended receive chip filter, coefficients 0 to 16 of the 33 symmetric
# taps at two samples per chip, signed with 15 fractional bits (reset values)
RRC_COEFS = (51, -64, 4, 61, -96, 45, 123, -190, 33, 157, -417, 419, 935, -2213, -1387, 9952, 17942)
RRC_COEF_SCALE = 32768
SAMPLES_PER_CHIP = 2


def receive_taps(coefs=RRC_COEFS):
    """The 33 taps of the receive chip filter from its 17 programmed coefficients."""
    half = [float(c) for c in coefs]
    return np.array(half + half[-2::-1]) / RRC_COEF_SCALE


def chain_pulse(t, rolloff=DEFAULT_ROLLOFF, span=8, coefs=RRC_COEFS):
    """Transmitted RRC chip, cut at +/- span chips, through the receive filter, at t chips."""
    t = np.asarray(t, dtype=float)
    taps = receive_taps(coefs)
    centre = taps.size // 2
    out = np.zeros_like(t)
    for i, weight in enumerate(taps):
        u = t - (i - centre) / SAMPLES_PER_CHIP
        out += weight * np.where(np.abs(u) <= span, rrc_pulse(u, rolloff), 0.0)
    return out


def cubic_interpolate(pulse, t, sample_phase):
    """Cubic Lagrange value at t chips from the samples of pulse at two samples per chip.

    The samples lie at (m - sample_phase) / 2 chips for every integer m, so
    the chip centre falls sample_phase of a sample after a sample. The four
    samples around the point give the cubic, as in the Farrow interpolator.
    """
    position = SAMPLES_PER_CHIP * np.asarray(t, dtype=float) + sample_phase
    base = np.floor(position)
    mu = position - base
    xm1, x0, x1, x2 = (pulse((base + j - sample_phase) / SAMPLES_PER_CHIP) for j in (-1, 0, 1, 2))
    c3 = (-xm1 + 3.0 * x0 - 3.0 * x1 + x2) / 6.0
    c2 = (xm1 + x1) / 2.0 - x0
    c1 = (x1 - xm1) / 2.0 - c3
    return ((c3 * mu + c2) * mu + c1) * mu + x0


def periodic_correlation(chips, reach):
    """R[k] / P for k = -reach..reach of a code of P chips (0 for +1, 1 for -1)."""
    signs = 1.0 - 2.0 * np.asarray(chips, dtype=float)
    lags = np.arange(-reach, reach + 1)
    values = np.array([np.dot(signs, np.roll(signs, k)) for k in lags]) / signs.size
    return lags, values


def discriminate(early, prompt, late, discriminator, normalized=True):
    """Discriminator of the finger section on noise-free E, P and L."""
    if not normalized:
        return early ** 2 - late ** 2 if discriminator == "power" else (early - late) * prompt
    if discriminator == "power":
        total = early ** 2 + late ** 2
        return np.where(total > 0, (early ** 2 - late ** 2) / np.where(total > 0, total, 1.0), 0.0)
    if discriminator == "dot":
        power = prompt ** 2
        return np.where(power > 0, (early - late) * prompt / np.where(power > 0, power, 1.0), 0.0)
    raise ValueError(f"unknown discriminator {discriminator}")


def s_curve(error_chips, spacing_chips, discriminator="power", pulse="rrc", rolloff=DEFAULT_ROLLOFF,
            normalized=True):
    """Noise-free discriminator output for a prompt point error_chips late.

    Early and late sit spacing_chips before and after prompt. 'power' is
    (|E|^2 - |L|^2) / (|E|^2 + |L|^2), 'dot' is Re{(E - L) P*} / |P|^2, and
    without normalization the numerators alone. A positive output means the
    prompt point is late. The chips are ideal (unlimited interpolation, no
    neighbouring chips); s_curve_chain models the receiver.
    """
    error = np.asarray(error_chips, dtype=float)
    early = chip_correlation(error - spacing_chips, pulse, rolloff)
    late = chip_correlation(error + spacing_chips, pulse, rolloff)
    prompt = chip_correlation(error, pulse, rolloff)
    return discriminate(early, prompt, late, discriminator, normalized)


def s_curve_chain(error_chips, spacing_chips, discriminator="power", rolloff=DEFAULT_ROLLOFF, span=8,
                  coefs=RRC_COEFS, sample_phase=0.0, chips=None, normalized=True):
    """Noise-free S-curve of the receive chain for a prompt point error_chips late.

    The chip is the transmitted RRC pulse cut at +/- span chips, filtered by
    the 33-tap receive filter and sampled at two samples per chip with the
    chip centre sample_phase of a sample after a sample. Early, prompt and
    late are cubic Lagrange values of those samples. Each correlator sums
    the code-wiped taps over whole periods of the code chips, so a
    neighbouring chip k away adds its pulse weighted by the periodic
    autocorrelation R[k] / P. Without chips the neighbours are left out.
    """
    error = np.asarray(error_chips, dtype=float)

    def pulse(t):
        return chain_pulse(t, rolloff, span, coefs)

    reach = 2 * span + 2
    if chips is None:
        lags, weights = np.zeros(1), np.ones(1)
    else:
        lags, weights = periodic_correlation(chips, reach)

    def correlate(point):
        return np.sum(weights * cubic_interpolate(pulse, point[..., None] + lags, sample_phase), axis=-1)

    early = correlate(error - spacing_chips)
    prompt = correlate(error)
    late = correlate(error + spacing_chips)
    return discriminate(early, prompt, late, discriminator, normalized)


def s_curve_zero(spacing_chips, discriminator="power", pulse="rrc", rolloff=DEFAULT_ROLLOFF):
    """Zero crossing of the S-curve nearest to zero error, by bisection over +/- spacing/2."""
    low, high = -0.5 * spacing_chips, 0.5 * spacing_chips
    f_low = s_curve(low, spacing_chips, discriminator, pulse, rolloff)
    for _ in range(60):
        mid = 0.5 * (low + high)
        f_mid = s_curve(mid, spacing_chips, discriminator, pulse, rolloff)
        if np.sign(f_mid) == np.sign(f_low):
            low, f_low = mid, f_mid
        else:
            high = mid
    return 0.5 * (low + high)
