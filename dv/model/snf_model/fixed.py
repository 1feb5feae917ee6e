# Fixed-point model

import math

import numpy as np

SEGMENT_CHIPS = 64
BINS = 16
ENERGY_MAX = 65535
PEAKS = 8
NOISE_MASK = (1 << 32) - 1
CORDIC_STAGES = 12
CORDIC_XY_BITS = 18
PATH_SHIFT = 2
CARRIER_SHIFT = 3
IN_SHIFT_MAX = 11


def path_in_shift(in_shift, whole=False):
    """Requantization shift of the filter input from the acceptance of a path run on, one bit
    coarser for a run with the whole reference, whose cells the carrier check reads."""
    return min(IN_SHIFT_MAX, in_shift + (CARRIER_SHIFT if whole else PATH_SHIFT))


def wrap_signed(value, bits):
    value = np.asarray(value, dtype=np.int64)
    half = np.int64(1) << (bits - 1)
    return ((value + half) & ((half << 1) - 1)) - half


# Requantization

def requantize(x, shift):
    """q = clamp(round(x / 2^s), -7, +7), rounding half up by (x + 2^(s-1)) >>> s.

    shift is one value or one per sample.
    """
    x = np.asarray(x, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    x = (x + ((np.int64(1) << shift) >> 1)) >> shift
    return np.clip(x, -7, 7)


# Matched filter

def reference_weights(code, ref_phase, length, mask=None, live=None, slot=None, sf=None):
    """w_j = +1 for chip 0, -1 for chip 1, 0 where masked or at j >= live, j = 0..M-1.

    With a slot, chip j is live only when (j mod 64) // sf equals it: one
    symbol in every 64-chip segment.
    """
    code = np.asarray(code, dtype=np.int64)
    phases = (ref_phase + np.arange(length, dtype=np.int64)) % code.size
    weights = 1 - 2 * code[phases]
    if mask is not None:
        weights = np.where(np.asarray(mask, dtype=bool), 0, weights)
    if live is not None:
        weights = np.where(np.arange(length) < live, weights, 0)
    if slot is not None:
        weights = np.where((np.arange(length) % SEGMENT_CHIPS) // sf == slot, weights, 0)
    return weights


def path_live_chips(sf, length):
    """Path mode correlates one symbol: the first min(SF, M) chips of the reference."""
    return min(sf, length)


def path_slots(sf, window):
    """A path run puts one symbol in every segment when SF is 4 to 64 chips,
    a power of two, and divides N/2. Returns the number of symbol slots in a
    segment (64/SF), or 0 for a path run of one symbol."""
    if sf in (4, 8, 16, 32, 64) and (window // 2) % sf == 0:
        return SEGMENT_CHIPS // sf
    return 0


def path_mean_cells(cells):
    """Mean of the 16 bins, floor(sum / 16), in every bin."""
    cells = np.asarray(cells, dtype=np.int64)
    mean = cells.sum(axis=1) >> 4
    return np.repeat(mean[:, None], cells.shape[1], axis=1)


def path_anchor_step(sf, window, length):
    """Chips from one path dwell's symbol boundary to the next.

    The smallest multiple of SF that is even (the reference port delivers
    pairs) and at least max(N/2, M/8), so the next reference can be fetched
    while the dwell before runs. With one symbol in every segment the
    reference advances N/2 chips, as in a periodic search.
    """
    if path_slots(sf, window):
        return window // 2
    least = max(window // 2, length // 8)
    step = sf
    while step < least or step % 2:
        step += sf
    return step


# Runs in a stream: how the first dwell of a run follows the last dwell before it
TAKEOVER_CHIPS = {"hold": lambda window: 0, "advance": lambda window: window // 2,
                  "extra": lambda window: window}


def takeover_reference(previous_ref, how, window, period):
    """Reference phase of a run that takes over without a gap.

    hold: the next round of a stream keeps the reference, so its hypotheses
    move back by N/2 chips; advance: the run continues the hypotheses;
    extra: a verify behind a search round gets N/2 chips more, so it keeps
    the hypotheses of the round before.
    """
    return (previous_ref + TAKEOVER_CHIPS[how](window)) % period


class SampleBuffer:
    """Requantized samples by index, with a record of which indices are known."""

    def __init__(self, first_index, q_re, q_im, known=None):
        self.first = int(first_index)
        self.re = np.asarray(q_re, dtype=np.int64)
        self.im = np.asarray(q_im, dtype=np.int64)
        if known is None:
            known = np.ones(self.re.size, dtype=bool)
        self.known = np.asarray(known, dtype=bool)

    @classmethod
    def from_samples(cls, indices, re, im, shift):
        indices = np.asarray(indices, dtype=np.int64)
        first = int(indices.min())
        size = int(indices.max()) - first + 1
        q_re = np.zeros(size, dtype=np.int64)
        q_im = np.zeros(size, dtype=np.int64)
        known = np.zeros(size, dtype=bool)
        q_re[indices - first] = requantize(re, shift)
        q_im[indices - first] = requantize(im, shift)
        known[indices - first] = True
        return cls(first, q_re, q_im, known)

    @property
    def last(self):
        return self.first + self.re.size - 1

    def covered(self, newest, length):
        """True where samples newest-2(M-1) .. newest are all known."""
        newest = np.asarray(newest, dtype=np.int64)
        oldest = newest - 2 * (length - 1)
        inside = (oldest >= self.first) & (newest <= self.last)
        result = np.zeros(newest.shape, dtype=bool)
        if not inside.any():
            return result
        missing = np.concatenate(([0], np.cumsum(~self.known)))
        lo = np.clip(oldest - self.first, 0, self.re.size)
        hi = np.clip(newest - self.first + 1, 0, self.re.size)
        result[inside] = (missing[hi] - missing[lo])[inside] == 0
        return result


def segment_sums(buffer, newest, weights):
    """P_s(n) = sum over j in segment s of w_j q[n - 2(M-1-j)], s = 0..15.

    Returns (re, im) int64 arrays of shape (len(newest), 16). Every window must
    be covered by the buffer.
    """
    newest = np.asarray(newest, dtype=np.int64)
    length = weights.size
    segments = -(-length // SEGMENT_CHIPS)
    if segments > BINS:
        raise ValueError(f"filter of {length} chips exceeds {BINS} segments")
    if not buffer.covered(newest, length).all():
        raise ValueError("filter window reaches samples that were not given")

    # Gather the taps at chip spacing, oldest first
    offsets = 2 * (np.arange(length, dtype=np.int64) - (length - 1))
    taps = newest[:, None] + offsets[None, :] - buffer.first
    padded = np.zeros((BINS, SEGMENT_CHIPS))
    padded.reshape(-1)[:length] = weights
    out = []
    for rail in (buffer.re, buffer.im):
        window = np.zeros((newest.size, BINS * SEGMENT_CHIPS))
        window[:, :length] = rail[taps]
        # Exact in float64: every product and sum stays far below 2^53.
        sums = np.einsum("nsj,sj->ns", window.reshape(newest.size, BINS, SEGMENT_CHIPS), padded)
        out.append(np.rint(sums).astype(np.int64))
    return out[0], out[1]


# FFT

def twiddle_table():
    """W[m] = (round(2^14 cos(2 pi m/16)), round(-2^14 sin(2 pi m/16))), half away from zero."""
    def round_away(v):
        return int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)

    table = []
    for m in range(BINS):
        angle = 2.0 * math.pi * m / BINS
        table.append((round_away(16384.0 * math.cos(angle)), round_away(-16384.0 * math.sin(angle))))
    return np.array(table, dtype=np.int64)


TWIDDLE = twiddle_table()


def dft4(re, im):
    """Exact 4-point DFT Y[k] = sum_n x[n] (-j)^(nk) along the last axis."""
    x0r, x1r, x2r, x3r = (re[..., i] for i in range(4))
    x0i, x1i, x2i, x3i = (im[..., i] for i in range(4))
    s02r, s02i = x0r + x2r, x0i + x2i
    d02r, d02i = x0r - x2r, x0i - x2i
    s13r, s13i = x1r + x3r, x1i + x3i
    d13r, d13i = x1r - x3r, x1i - x3i
    # (-j) * d13 = (d13i, -d13r)
    yr = np.stack([s02r + s13r, d02r + d13i, s02r - s13r, d02r - d13i], axis=-1)
    yi = np.stack([s02i + s13i, d02i - d13r, s02i - s13i, d02i + d13r], axis=-1)
    return yr, yi


def fft16(p_re, p_im, stages=False):
    """Radix-4 FFT of the 16 segment sums along the last axis, bit-exact."""
    p_re = np.asarray(p_re, dtype=np.int64)
    p_im = np.asarray(p_im, dtype=np.int64)
    lead = p_re.shape[:-1]

    # Stage A: DFT-4 over s1 for each s2 (s = 4 s1 + s2)
    xr = p_re.reshape(*lead, 4, 4).swapaxes(-1, -2)
    xi = p_im.reshape(*lead, 4, 4).swapaxes(-1, -2)
    a_re, a_im = dft4(xr, xi)

    # Twiddle W[s2 k1] with rounding to 14 fraction bits
    s2 = np.arange(4)[:, None]
    k1 = np.arange(4)[None, :]
    w = TWIDDLE[s2 * k1]
    w_re, w_im = w[..., 0], w[..., 1]
    prod_re = a_re * w_re - a_im * w_im
    prod_im = a_re * w_im + a_im * w_re
    b_re = (prod_re + (1 << 13)) >> 14
    b_im = (prod_im + (1 << 13)) >> 14

    # Stage B: DFT-4 over s2 for each k1 (k = k1 + 4 k2)
    yr, yi = dft4(b_re.swapaxes(-1, -2), b_im.swapaxes(-1, -2))
    x_re = yr.swapaxes(-1, -2).reshape(*lead, BINS)
    x_im = yi.swapaxes(-1, -2).reshape(*lead, BINS)
    if stages:
        return x_re, x_im, {"a": (a_re, a_im), "b": (b_re, b_im)}
    return x_re, x_im


# Energy and accumulation

def energy(x_re, x_im, mag_shift):
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    half = (1 << (mag_shift - 1)) if mag_shift > 0 else 0
    return np.minimum(ENERGY_MAX, (x_re * x_re + x_im * x_im + half) >> mag_shift)


def accumulate(cells, dwell_energy, first):
    """First dwell of a run writes E, later dwells write min(65535, old + E)."""
    if first:
        return np.array(dwell_energy, dtype=np.int64)
    return np.minimum(ENERGY_MAX, cells + dwell_energy)


# Peak list

def best_bins(cells, path_mode=False):
    """Per offset the largest bin (bin 0 only in path mode), ties to the lower bin."""
    cells = np.asarray(cells, dtype=np.int64)
    if path_mode:
        return cells[:, 0].copy(), np.zeros(cells.shape[0], dtype=np.int64)
    bins = np.argmax(cells, axis=1)
    return cells[np.arange(cells.shape[0]), bins], bins


def ranks_above(first, second):
    """True when entry first = (energy, offset) outranks second."""
    return first[0] > second[0] or (first[0] == second[0] and first[1] < second[1])


def peak_list(cells, path_mode=False, size=PEAKS, suppress=2):
    """Build the peak list offset by offset as the last dwell streams past.

    A new offset with the energy of an entry whose run of equal offsets ends
    just before it joins that run, and the entry moves to the centre of the run
    (the lower middle offset of an even run). Otherwise it is dropped when a
    listed entry whose run ends within `suppress` offsets outranks it, and else
    the listed entries within reach that it outranks leave, it is inserted by
    rank, and the list keeps its top `size` entries.
    Returns a list of (energy, offset, bin), best first.
    """
    energies, bins = best_bins(cells, path_mode)
    entries = []  # [energy, offset, bin, first, last]
    for offset in range(energies.size):
        energy = int(energies[offset])
        run = [e for e in entries if e[0] == energy and e[4] == offset - 1]
        if run:
            run[0][4] = offset
            run[0][1] = run[0][3] + (offset - run[0][3]) // 2
            continue
        new = [energy, offset, int(bins[offset]), offset, offset]
        near = [e for e in entries if offset - e[4] <= suppress]
        if any(ranks_above(e, new) for e in near):
            continue
        entries = [e for e in entries if e not in near]
        entries.append(new)
        entries.sort(key=lambda e: (-e[0], e[1]))
        del entries[size:]
    return [(e[0], e[1], e[2]) for e in entries]


def peak_list_greedy(cells, path_mode=False, size=PEAKS, suppress=2):
    """Alternative reading: global rank order with one-chip suppression."""
    energies, bins = best_bins(cells, path_mode)
    order = sorted(range(energies.size), key=lambda o: (-int(energies[o]), o))
    entries = []
    for offset in order:
        if any(abs(e[1] - offset) <= suppress for e in entries):
            continue
        entries.append((int(energies[offset]), offset, int(bins[offset])))
        if len(entries) == size:
            break
    return entries


def noise_sum(cells):
    return int(np.asarray(cells, dtype=np.int64).sum()) & NOISE_MASK


def verify_capture(cells, offset, bin_):
    """Largest cell with offset within +/-1 and bin within +/-1 (mod 16).

    Returns the energy and the list of (offset, bin) that hold it, because the
    tie rule is not given.
    """
    cells = np.asarray(cells, dtype=np.int64)
    best = -1
    holders = []
    for o in (offset - 1, offset, offset + 1):
        if not 0 <= o < cells.shape[0]:
            continue
        for b in ((bin_ - 1) % BINS, bin_ % BINS, (bin_ + 1) % BINS):
            value = int(cells[o, b])
            if value > best:
                best, holders = value, [(o, b)]
            elif value == best:
                holders.append((o, b))
    return best, holders


# Acquisition run

class AcqRun:
    """One acquisition run: K dwells of N offsets over an M-chip reference."""

    def __init__(self, code, segments, window, mag_shift, path_mode=False, sf=None, whole=False):
        self.code = np.asarray(code, dtype=np.int64)
        self.length = SEGMENT_CHIPS * segments
        self.window = window
        self.mag_shift = mag_shift
        self.path_mode = path_mode
        self.live = path_live_chips(sf, self.length) if path_mode and sf and not whole else self.length
        self.sf = sf
        # A preamble run (whole) correlates the whole reference in one dwell at any SF
        self.slots = path_slots(sf, window) if path_mode and sf and not whole else 0
        if self.slots:
            self.live = self.length

    def dwell_fft(self, buffer, newest, ref_phase, number=0):
        """FFT of dwell `number` of its run, which picks the symbol slot."""
        slot = number % self.slots if self.slots else None
        weights = reference_weights(self.code, ref_phase, self.length, live=self.live, slot=slot,
                                    sf=self.sf)
        p_re, p_im = segment_sums(buffer, newest, weights)
        return fft16(p_re, p_im)

    def run(self, buffer, dwells):
        """dwells: list of (start sample index, ref_phase). Returns the final cells."""
        cells = None
        for number, (start, ref_phase) in enumerate(dwells):
            newest = start + np.arange(self.window, dtype=np.int64)
            x_re, x_im = self.dwell_fft(buffer, newest, ref_phase, number)
            cells = accumulate(cells, energy(x_re, x_im, self.mag_shift), number == 0)
        return cells

    def list_cells(self, cells):
        """Cells as the peak list and noise sum see them."""
        return path_mean_cells(cells) if self.slots else cells


# CORDIC

def cordic_atan_table():
    return [int(round(math.atan(2.0 ** -i) * 65536.0 / (2.0 * math.pi))) for i in range(CORDIC_STAGES)]


CORDIC_ATAN = cordic_atan_table()


def cordic(re, im, trace=False):
    """Vectoring CORDIC. Returns (mag, phase): mag 16-bit, phase 12-bit (4096 = 2 pi)."""
    re = np.atleast_1d(np.asarray(re, dtype=np.int64))
    im = np.atleast_1d(np.asarray(im, dtype=np.int64))

    # Rotate the left half-plane by pi
    negative = re < 0
    x = wrap_signed(np.where(negative, -re, re), CORDIC_XY_BITS)
    y = wrap_signed(np.where(negative, -im, im), CORDIC_XY_BITS)
    z = np.where(negative, 32768, 0).astype(np.int64)
    peak = np.maximum(np.abs(x), np.abs(y))

    # Run the vectoring stages
    for i, step in enumerate(CORDIC_ATAN):
        up = y >= 0
        dx = y >> i
        dy = x >> i
        x, y = (wrap_signed(np.where(up, x + dx, x - dx), CORDIC_XY_BITS),
                wrap_signed(np.where(up, y - dy, y + dy), CORDIC_XY_BITS))
        z = np.where(up, z + step, z - step) & 0xFFFF
        peak = np.maximum(peak, np.maximum(np.abs(x), np.abs(y)))

    mag = np.minimum(65535, x >> 1)
    phase = ((z + 8) >> 4) % 4096
    if trace:
        return mag, phase, {"x": x, "y": y, "z": z, "peak": peak}
    return mag, phase


# Decisions

def wrap12(value):
    return wrap_signed(value, 12)


def soft_values(mag, phase, afc_phase, dqpsk, soft_shift):
    """Soft values from the CORDIC outputs: DBPSK (n,) or DQPSK (n, 2), first bit first."""
    mag = np.asarray(mag, dtype=np.int64)
    phi = (np.asarray(phase, dtype=np.int64) - afc_phase) % 4096
    if dqpsk:
        phi = (phi + 512) % 4096
    phi = wrap12(phi)
    c_re = 1024 - np.abs(phi)
    c_im = 1024 - np.abs(wrap12(phi - 1024))

    def scale(c):
        # 0 is kept for erasures, so a small positive value gives +1
        value = np.clip((c * mag) >> (10 + soft_shift), -31, 31)
        return np.where(value == 0, 1, value)

    if dqpsk:
        return np.stack([scale(c_im), scale(c_re)], axis=-1)
    return scale(c_re)


def hard_bits(soft):
    """1 for a negative value, 0 for a positive one, -1 for an erasure."""
    soft = np.asarray(soft, dtype=np.int64)
    return np.where(soft < 0, 1, np.where(soft > 0, 0, -1))
