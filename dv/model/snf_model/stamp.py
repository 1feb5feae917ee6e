# Symbol boundary accuracy

import numpy as np
from scipy import stats

from . import fine

# Per-burst check: tail probability and the margin for the implementation loss
TAIL = 1e-6
MARGIN_DB = 2.0

# Offsets either side of the true boundary that the Monte Carlo estimator weighs
WINDOW = 8

# Cycles from the start of symbol m + 1 to the decision of symbol m
COMBINER_CYCLES = 31


def transition_weight(before, after):
    """Weight |s1 - s0|^2 / 4 of a phase change, from quarter turns (a quarter turn is half)."""
    return np.sin(np.pi * (np.asarray(after) - np.asarray(before)) / 4.0) ** 2


def burst_transitions(data_quarters, sf, cycles_per_chip=1.0, spread_chips=0.0):
    """K of a burst: the weighted phase changes that the boundary bank sums.

    Boundary m lies between data symbols m - 1 and m. The bank sums boundaries 1 to F - 1,
    with F the frame point's symbol, and none when F is below 2. A decision comes 31 cycles
    after symbol m + 1 starts on the latest finger, so below SF 64 the last boundaries before
    the frame point come too late and are left out.
    """
    quarters = np.asarray(data_quarters)
    frame = fine.bank_last_symbol(sf, quarters.size) - 1 - fine.bank_lead(sf)
    total = 0.0
    for m in range(1, frame):
        ahead = (frame - 1 - m) * sf + sf // 4 - spread_chips
        if ahead * cycles_per_chip <= COMBINER_CYCLES:
            continue
        total += float(transition_weight(quarters[m - 1], quarters[m]))
    return total


def finger_sinr(snr_db, gains, path, interference_scale=1.0):
    """Chip SINR of a finger on one path, the other paths counting as interference."""
    snr = 10.0 ** (snr_db / 10.0)
    power = np.abs(np.asarray(gains, dtype=complex)) ** 2
    return snr * power[path] / (1.0 + interference_scale * snr * (power.sum() - power[path]))


def rho(snr_db, gains, fingers):
    """Chip SINR summed over the fingers in lock, the fingers on the weakest paths."""
    sinr = sorted(finger_sinr(snr_db, gains, p) for p in range(len(gains)))
    return float(sum(sinr[:max(1, min(fingers, len(sinr)))]))


def rho_bound(snr_db, gains, fingers, sf):
    """The SINR sum that the per-burst bound uses.

    Every other path counts at twice its power, because interference in phase with the finger
    puts all its power in the real part that the estimator weighs, where circular noise puts
    half. Each finger also loses the factor SF rho / (1 + SF rho) of a direction taken from one
    symbol's integral. With the fingers' paths unknown, a count of fingers takes the weakest
    paths, so the bound is never tighter than for the paths the fingers hold.
    """
    sinr = sorted(finger_sinr(snr_db, gains, p, 2.0) for p in range(len(gains)))
    total = 0.0
    for value in sinr[:max(1, min(fingers, len(sinr)))]:
        total += value * sf * value / (1.0 + sf * value)
    return float(total)


def pairwise(k_rho, offset):
    """Probability that the summed likelihood prefers a boundary offset chips off the truth."""
    return stats.norm.sf(np.sqrt(2.0 * abs(offset) * k_rho))


def chip_bound(k_rho, tail=TAIL, margin_db=MARGIN_DB):
    """Chips within which a burst's boundary lies but for a probability of tail, or None.

    Each offset d either side has the Chernoff bound exp(-d K rho) of Q(sqrt(2 d K rho)), which
    also holds when the interference is a few bounded chips rather than Gaussian. Their sum
    beyond e chips is 2 exp(-(e + 1) x) / (1 - exp(-x)) with x = K rho less the margin.
    """
    x = k_rho * 10.0 ** (-margin_db / 10.0)
    if x <= 0.0:
        return None
    chips = np.log(2.0 / (tail * (1.0 - np.exp(-x)))) / x - 1.0
    return max(0, int(np.ceil(chips - 1e-9)))


def stamp_bound(chips):
    """Time stamp bound in samples for a boundary within chips: two samples a chip plus two."""
    return 2 * chips + 2


# Monte Carlo of the floating-point estimator

def walk_errors(k_rho, bursts, rng, window=WINDOW, chunk=100000):
    """Boundary errors of the ideal summed-likelihood estimator.

    Moving the boundary one chip away from the truth changes the summed log-likelihood by a
    Gaussian step of mean -4 K rho and variance 8 K rho, independent from chip to chip, so the
    estimate is the arg max of two random walks that start at offset 0.
    """
    errors = []
    for start in range(0, bursts, chunk):
        count = min(chunk, bursts - start)
        steps = rng.normal(-4.0 * k_rho, np.sqrt(8.0 * max(k_rho, 0.0)), size=(count, 2, window))
        walks = np.concatenate([np.zeros((count, 2, 1)), np.cumsum(steps, axis=2)], axis=2)
        late = walks[:, 0, :]
        early = walks[:, 1, :]
        best_late = late.argmax(axis=1)
        best_early = early.argmax(axis=1)
        take_early = early.max(axis=1) > late.max(axis=1)
        errors.append(np.where(take_early, -best_early, best_late))
    return np.concatenate(errors)


def chip_errors(snr_db, gains, delays, fingers, data_quarters, rng, window=WINDOW):
    """Boundary errors of the estimator run on chips, one burst per row of data_quarters.

    Each finger despreads its own path with a random code, so the other paths reach it as
    spread interference. Each finger's curves over the transitions are weighted by its
    amplitude over its noise and interference power and summed, and the estimate is the offset
    of the largest sum within the window. Delays are whole chips, and the coarse alignment is
    taken to be on the true chip.
    """
    gains = np.asarray(gains, dtype=complex)
    power = np.abs(gains) ** 2
    noise = 10.0 ** (-snr_db / 10.0)
    quarters = np.asarray(data_quarters)
    bursts, symbols = quarters.shape
    turns = np.exp(0.5j * np.pi * quarters)
    span = window + int(max(delays) - min(delays)) + 1
    offsets = np.arange(-window, window + 1)
    chips = np.arange(-window, window)
    total = np.zeros((bursts, offsets.size))
    for path in fingers:
        weight = np.conj(gains[path]) / (noise + power.sum() - power[path])
        for t in range(1, symbols):
            before = turns[:, t - 1][:, None]
            after = turns[:, t][:, None]
            code = rng.choice([-1.0, 1.0], size=(bursts, 2 * span + 2 * window))
            own = code[:, span + chips]
            received = np.zeros((bursts, chips.size), dtype=complex)
            for other in range(gains.size):
                shift = int(delays[path] - delays[other])
                symbol = np.where(chips + shift < 0, before, after)
                received += gains[other] * symbol * code[:, span + chips + shift]
            received *= own
            received += np.sqrt(noise / 2.0) * (rng.standard_normal(received.shape)
                                                 + 1j * rng.standard_normal(received.shape))
            for column, offset in enumerate(offsets):
                model = np.where(chips < offset, before, after)
                total[:, column] += np.real(weight * np.conj(model) * received).sum(axis=1)

    # Keep the alignment where no offset does better, as with no phase change at all
    best = total.argmax(axis=1)
    stay = total[np.arange(bursts), best] <= total[:, window]
    return np.where(stay, 0, offsets[best])


def percentile_chips(errors, fraction=0.999):
    """Smallest chip error e with at least fraction of the bursts within +/- e."""
    magnitude = np.sort(np.abs(errors))
    return int(magnitude[int(np.ceil(fraction * magnitude.size)) - 1])
