# Fine symbol timing model, bit-exact with snf_symbol_hyp and snf_symbol_fine

from dataclasses import dataclass, field

from . import fixed

NUM_HYPS = 16
ACC_W = 29
HISTORY = 8
DIR_W = 8
METRIC_MAX = (1 << 31) - 1
# Cycles from a jump chip on the hypothesis input to the drop of the waiting
# windows, less the one cycle from a decision on o_hyp to its measurement
JUMP_LATENCY = 12


def ceil_log2(value):
    return (value - 1).bit_length()


def symbol_shift(sf):
    return ceil_log2(sf) - 4


def term_shift(sf):
    return max(0, symbol_shift(sf) - 10)


def offsets(sf):
    if sf >= NUM_HYPS:
        return [h * sf // NUM_HYPS for h in range(NUM_HYPS)]
    return list(range(sf))


def chips_before(sf):
    """Chips from the previous hypothesis offset to each offset."""
    off = offsets(sf)
    return [sf - off[-1] if h == 0 else off[h] - off[h - 1] for h in range(len(off))]


def side_count(hyps):
    """Estimates summed on each side of a step: four, or fewer on a ring of
    fewer than 8 hypotheses, so that the two sides never share one."""
    return min(4, hyps // 2)


def norm16(value, shift):
    """Scaling of an integral to 16 bits, as snf_symbol_norm."""
    value = int(value)
    shifted = value << -shift if shift < 0 else value >> shift
    return max(-32767, min(32767, shifted))


def direction_shift(re16, im16):
    """Right shift that reduces a 16-bit vector to DIR_W bits a rail, from the
    leading one of the ones' complement magnitudes."""
    magnitude = ((re16 ^ (re16 >> 15)) | (im16 ^ (im16 >> 15))) & 0x7FFF
    lead = magnitude.bit_length() - 1 if magnitude else 0
    return lead - (DIR_W - 2) if lead > DIR_W - 2 else 0


def direction(re16, im16):
    """8-bit direction of a 16-bit vector."""
    shift = direction_shift(re16, im16)
    return re16 >> shift, im16 >> shift


def toward_zero(value, drop):
    """Right shift of an 8-bit direction rail that rounds toward zero."""
    if drop >= DIR_W:
        return 0
    return -((-value) >> drop) if value < 0 else value >> drop


SINE = [0, 12, 25, 37, 49, 60, 71, 81, 90, 98, 106, 112, 117, 122, 125, 126, 127]


def sine_of(step):
    """127 sin(step pi / 32) from the quarter-wave table, step 0 to 63."""
    quarter = (step >> 4) & 3
    k = step & 15
    value = SINE[16 - k] if quarter & 1 else SINE[k]
    return -value if quarter & 2 else value


def turn_direction(dir_re, dir_im, afc_phase):
    """Turn the direction on by 17/32 of the AFC phase, in 64ths of a turn."""
    angle = ((afc_phase >> 1) + (afc_phase >> 5)) % 4096
    step = ((angle + 32) % 4096) >> 6
    s = sine_of(step)
    c = sine_of((step + 16) % 64)
    return (dir_re * c - dir_im * s) >> 8, (dir_re * s + dir_im * c) >> 8


def window_terms(chip_re, chip_im, dir_re, dir_im, shift):
    """Per-chip terms of the 180, +90 and -90 degree changes."""
    a = chip_re * dir_re + chip_im * dir_im
    b = chip_im * dir_re - chip_re * dir_im
    return [(2 * a) >> shift, (a - b) >> shift, (a + b) >> shift]


def best_boundaries(chips, dir_re, dir_im, start, shift):
    """Boundary of the largest log-likelihood for each change, relative to
    the centre offset. The window start (no chip before the boundary)
    counts with metric 0, and the first of equal maxima wins."""
    metric = [0, 0, 0]
    best = [0, 0, 0]
    where = [start, start, start]
    for index, (re, im) in enumerate(chips):
        terms = window_terms(re, im, dir_re, dir_im, shift)
        for k in range(3):
            metric[k] += terms[k]
            if abs(metric[k]) > METRIC_MAX:
                raise OverflowError("window metric beyond 32 bits")
            if metric[k] > best[k]:
                best[k] = metric[k]
                where[k] = start + index + 1
    return where


def turn_of(dq_re, dq_im, afc_phase, dqpsk):
    """Nearest phase change of a differential product: quarter turns for
    DQPSK (0 to 3), 0 or 2 for DBPSK."""
    _, phase = fixed.cordic(dq_re, dq_im)
    phi = (int(phase[0]) - afc_phase) % 4096
    if dqpsk:
        return ((phi + 512) % 4096) >> 10
    return (((phi + 1024) % 4096) >> 11) << 1


def turn_alternative(turn):
    return {2: 0, 1: 1, 3: 2}[turn]


def is_change(turn, dqpsk):
    return turn != 0 if dqpsk else turn == 2


def middle_sum(group):
    ordered = sorted(group)
    return ordered[1] + ordered[2]


def estimate(history):
    """Winner's estimate from its measurements, newest first: the mean of the
    middle two of the newest four and of the four before them, else of the
    newest four, else the median of three, else the mean of the two, else
    the newest. Means round to the nearest, halves up."""
    if len(history) >= 8:
        return (middle_sum(history[:4]) + middle_sum(history[4:8]) + 2) >> 2
    if len(history) >= 4:
        return (middle_sum(history[:4]) + 1) >> 1
    if len(history) == 3:
        return sorted(history)[1]
    if len(history) == 2:
        return (history[0] + history[1] + 1) >> 1
    if len(history) == 1:
        return history[0]
    return 0


@dataclass
class Window:
    hyp: int
    ok: bool
    tag: int
    dir_re: int
    dir_im: int
    start: int
    broken: bool = False
    chips: list = field(default_factory=list)


class FineTiming:
    """Runs the hypotheses and the two window engines over the main finger's
    chips from the burst start."""

    def __init__(self, sf, dqpsk, afc_phase=0):
        self.sf = sf
        self.dqpsk = dqpsk
        self.afc_phase = afc_phase
        self.shift = symbol_shift(sf)
        self.tshift = term_shift(sf)
        self.offsets = offsets(sf)
        self.hyps = len(self.offsets)
        self.before = chips_before(sf)
        self.total_re = 0
        self.total_im = 0
        self.last = [None] * NUM_HYPS
        self.base = [None] * NUM_HYPS
        self.prev = [None] * NUM_HYPS
        self.engines = [None, None]
        self.pending = {}
        self.pending_before_jump = {}
        self.jump_cycle = None
        self.expect = None
        self.jumped = [False] * NUM_HYPS
        self.products = {}
        self.history = [[] for _ in range(NUM_HYPS)]
        self.measures = []

    def chip(self, cis, gs, re, im, cycle=0):
        # A chip whose flags do not follow the previous one ends a gap
        jump = self.expect is not None and (cis, gs) != self.expect
        self.expect = (0, (gs + 1) & 0xFFFFF) if cis + 1 >= self.sf else (cis + 1, gs)
        hyp = self.offsets.index(cis) if cis in self.offsets else None
        if jump:
            # Decisions up to JUMP_LATENCY cycles later still see the old windows
            self.pending_before_jump = dict(self.pending)
            self.jump_cycle = cycle
        if hyp is not None:
            self._boundary(hyp, gs, jump)
        if jump:
            self.pending = {}
            self.jumped = [h != hyp for h in range(self.hyps)]
        for window in self.engines:
            if window is not None:
                window.chips.append((re, im))
                window.broken |= jump
        self.total_re += re
        self.total_im += im

    def _wrap(self, value):
        return fixed.wrap_signed(value, ACC_W)

    def _boundary(self, hyp, gs, jump=False):
        # Close the window of the same engine and start the next one. The
        # engine follows the parity of the hypothesis on the chip, so on an odd
        # ring the window of hypothesis 0 ends when that of 1 starts.
        centre = (hyp + 1) % self.hyps
        engine = (hyp + 1) & 1
        if self.engines[engine] is not None:
            self._finish(self.engines[engine])
        # On an odd ring the one-chip window of hypothesis 0 measures nothing
        ok = self.base[centre] is not None and not self.jumped[centre] and not jump and \
            not (centre == 0 and self.hyps % 2 == 1)
        self.jumped[hyp] = False
        if self.base[centre] is not None:
            p_re = norm16(self._wrap(self.total_re - self.last[centre][0]), self.shift)
            p_im = norm16(self._wrap(self.total_im - self.last[centre][1]), self.shift)
            dir_re, dir_im = turn_direction(*direction(p_re, p_im), self.afc_phase)
            tag = (gs + (1 if centre == 0 else 0) - self.base[centre]) & 0xFFFFF
        else:
            dir_re, dir_im, tag = 0, 0, 0
        self.engines[engine] = Window(centre, ok, tag, dir_re, dir_im, -self.before[centre])

        # Symbol of this hypothesis and its decision
        if self.base[hyp] is None:
            self.base[hyp] = gs
        else:
            index = (gs - self.base[hyp] - 1) & 0xFFFFF
            y_re = norm16(self._wrap(self.total_re - self.last[hyp][0]), self.shift)
            y_im = norm16(self._wrap(self.total_im - self.last[hyp][1]), self.shift)
            if self.prev[hyp] is not None:
                p_re, p_im = self.prev[hyp]
                dq_re = (y_re * p_re + y_im * p_im) >> 16
                dq_im = (y_im * p_re - y_re * p_im) >> 16
                self.products[(hyp, index)] = (dq_re, dq_im)
            self.prev[hyp] = (y_re, y_im)
        self.last[hyp] = (self.total_re, self.total_im)

    def _finish(self, window):
        where = best_boundaries(window.chips, window.dir_re, window.dir_im, window.start,
                                self.tshift)
        # Keyed by the full index: the hardware's two slots per hypothesis
        # hold the same entries as long as its tag check never fails.
        self.pending[(window.hyp, window.tag)] = (window.ok and not window.broken, where)

    def decide(self, hyp, index, afc_phase, cycle=None):
        """Decision of product (hyp, index), on o_hyp in the given cycle.
        Returns (turn, measurement or None)."""
        if (hyp, index) not in self.products:
            raise KeyError(f"no product for hypothesis {hyp} symbol {index}")
        dq_re, dq_im = self.products[(hyp, index)]
        turn = turn_of(dq_re, dq_im, afc_phase, self.dqpsk)
        if not is_change(turn, self.dqpsk):
            return turn, None
        pending = self.pending
        if cycle is not None and self.jump_cycle is not None and \
                cycle < self.jump_cycle + JUMP_LATENCY:
            pending = self.pending_before_jump
        entry = pending.get((hyp, index))
        if entry is None:
            return turn, None
        ok, where = entry
        if not ok:
            return turn, None
        value = where[turn_alternative(turn)]
        self.history[hyp].insert(0, value)
        del self.history[hyp][HISTORY:]
        self.measures.append((hyp, value))
        return turn, value

    def search(self, winner, estimates, measured):
        """Boundary from the estimates of all hypotheses: the step from later
        to earlier with the largest score, on the side with the smaller
        estimate. Returns the hypothesis taken and the boundary relative to
        chip 0 of the winner's count."""
        n = self.hyps
        est = list(estimates)[:n]
        count = side_count(n)
        side = [sum(est[(h - k) % n] for k in range(count)) for h in range(n)]
        score = [side[h] - side[(h + count) % n] for h in range(n)]

        # Equal scores go to the step nearest the winner, then to the lower index
        def distance(h):
            return min((h - winner) % n, (winner - h) % n)

        step = min(range(n), key=lambda h: (-score[h], distance(h), h))
        after = (step + 1) % n
        if measured[step] != measured[after]:
            taken = step if measured[step] else after
        else:
            taken = after if abs(est[after]) < abs(est[step]) else step

        # Count the chips from the winner the short way round, up to half the ring later
        ahead = (taken - winner) % n
        wrap = 0
        if 0 < ahead <= n // 2 and taken < winner:
            wrap = self.sf
        elif ahead > n // 2 and taken > winner:
            wrap = -self.sf
        return taken, self.offsets[taken] + wrap + est[taken]

    def command_delta(self, raw):
        """Symbol phase command for a boundary raw chips after chip 0 of the
        winner's count, with the index correction (0 or -1) of a boundary
        past its end."""
        if raw >= self.sf:
            return raw - self.sf, -1
        return raw, 0


BANK_W = 24
BANK_HALVE = 1 << 30
BANK_QUEUE = 8
# Chips of symbol lead below which the frame point moves to an earlier symbol
BANK_LEAD_SF = 256
# Below this SF the bank also moves the frame by a chip at the early point,
# in data symbol BANK_EARLY_SYMBOL
BANK_EARLY_SF = 16
BANK_EARLY_SYMBOL = 32
SYM_INDEX_MASK = (1 << 20) - 1
STAMP_INDEX_BITS = 23


def bank_turn(dir_re, dir_im, afc_phase):
    """Turn the direction on by half the AFC phase, the carrier turn from the
    middle of a whole symbol to its end."""
    angle = (afc_phase >> 1) % 4096
    step = ((angle + 32) % 4096) >> 6
    s = sine_of(step)
    c = sine_of((step + 16) % 64)
    return (dir_re * c - dir_im * s) >> 8, (dir_re * s + dir_im * c) >> 8


def bank_last_symbol(sf, data_symbols):
    """Last data symbol whose start the time stamp uses."""
    limit = (1 << (STAMP_INDEX_BITS - (sf.bit_length() - 1))) - 1
    return min(data_symbols - 1, limit)


def bank_width(sf, width=BANK_W):
    """Candidates either side of the alignment, at most half a symbol."""
    return min(width, sf >> 1)


def bank_slots(width):
    """Windows kept, one per symbol index modulo the count."""
    if width <= 8:
        return 16
    if width <= 16:
        return 8
    return 4


def bank_lead(sf):
    """Whole symbols between the frame point's symbol and the last one."""
    log2 = sf.bit_length() - 1
    return max(0, (BANK_LEAD_SF >> log2) - 1) if log2 < 8 else 0


def bank_early(sf):
    """Data symbol of the early point, 0 where there is none."""
    return BANK_EARLY_SYMBOL if sf < BANK_EARLY_SF else 0


@dataclass
class BankWindow:
    tag: int
    steps: int
    chips: list
    count: int = 0
    broken: bool = False
    direction: tuple = None
    shift: int = 0


class BankFinger:
    """What the bank follows of one finger: its chip flags, the steps seen in
    them, the symbol integral for the direction and the boundary windows."""

    def __init__(self, slots):
        self.waiting = False
        self.armed = False
        self.previous = None
        self.steps_seen = 0
        self.integral = [0, 0]
        self.whole = False
        self.windows = [None] * slots
        self.dropped = False


class BoundaryBank:
    """Per-candidate sums of the data transitions around the aligned
    boundary, over every finger in lock at uw_found, fed with their chips
    and the combined data decisions. Every finger's direction is on the
    reference finger's scale, so its curve is weighted by its amplitude."""

    def __init__(self, sf, dqpsk, data_symbols, width=BANK_W):
        self.sf = sf
        self.dqpsk = dqpsk
        self.width = bank_width(sf, width)
        self.slots = bank_slots(self.width)
        self.shift = symbol_shift(sf)
        self.frame_symbol = bank_last_symbol(sf, data_symbols) - 1 - bank_lead(sf)
        self.enabled = self.frame_symbol >= 1
        self.frame_chip = sf >> 2
        self.early_symbol = bank_early(sf)
        self.early_on = self.early_symbol > 0 and self.frame_symbol >= 2 * self.early_symbol
        self.early_hit = False
        self.early_sent = False
        self.fingers = {}
        self.reference = 0
        self.done = False
        self.done_cycle = None
        self.sums = [0] * (2 * self.width + 1)
        self.missed = [False] * (2 * self.width + 1)
        self.halve = False
        self.transitions = 0
        self.best = None
        self.passes = []
        # Pass timing, from the cycles of the dump: push and last start cycles
        # of the queued decisions, the start of every pass, and the last cycle
        # at which each pass reads its finger's window
        self.overrun = False
        self.directions = 0
        self.queued = []
        self.starts = []
        self.reading = []

    def finger(self, number):
        if number not in self.fingers:
            self.fingers[number] = BankFinger(self.slots)
        return self.fingers[number]

    # The reference finger's state, which sets the frame point and the move
    @property
    def previous(self):
        return self.finger(self.reference).previous

    @previous.setter
    def previous(self, value):
        self.finger(self.reference).previous = value

    @property
    def windows(self):
        return self.finger(self.reference).windows

    @property
    def steps_seen(self):
        return self.finger(self.reference).steps_seen

    @property
    def armed(self):
        return self.finger(self.reference).armed

    def _successor(self, cis, index):
        return (0, (index + 1) & SYM_INDEX_MASK) if cis + 1 >= self.sf else (cis + 1, index)

    def uw_found(self, number=0, reference=True):
        """Finger number waits for its first break, the reference one sets
        the frame point."""
        if self.enabled and not self.finger(number).armed:
            self.finger(number).waiting = True
            if reference:
                self.reference = number

    def unlock(self, number):
        """A finger other than the reference that unlocks adds no chip after
        it, because it would miss the steps in its flags."""
        if number != self.reference:
            self.finger(number).dropped = True

    def chip(self, cis, index, re, im, afc_phase, cycle=None, number=0):
        """One chip of a finger. Returns True on the reference's frame point chip."""
        state = self.finger(number)
        if state.dropped:
            return False
        previous = state.previous
        state.previous = (cis, index)
        # The frame point stops the chips from the next cycle on
        done = self.done and not (cycle is not None and cycle == self.done_cycle)
        skipped = False
        arming = False
        if not state.armed:
            if state.waiting and previous is not None and (cis, index) != self._successor(*previous):
                state.armed = True
                arming = True
            else:
                return False
        else:
            # Steps still count after the frame point, until the move is sent
            successor = self._successor(*previous)
            if (cis, index) != successor:
                if (cis, index) == previous:
                    state.steps_seen += 1
                elif (cis, index) == self._successor(*successor):
                    state.steps_seen -= 1
                    skipped = cis == 1
                else:
                    state.whole = False
                for window in state.windows:
                    if window is not None and 0 < window.count < 2 * self.width:
                        window.broken = True
            if done:
                return False

        # Close the symbol before this boundary and start the next one, also
        # where a step one chip earlier skipped the start chip
        if cis == 0 or skipped:
            slot = state.windows[index % self.slots]
            if state.whole and slot is not None and slot.tag == index:
                y_re = norm16(fixed.wrap_signed(state.integral[0], ACC_W), self.shift)
                y_im = norm16(fixed.wrap_signed(state.integral[1], ACC_W), self.shift)
                slot.shift = direction_shift(y_re, y_im)
                slot.direction = bank_turn(*direction(y_re, y_im), afc_phase)
                self.directions += 1
            state.integral = [0, 0]
            state.whole = True
        elif arming:
            # The symbol of the arm gives a direction when a quarter of it remains
            state.integral = [0, 0]
            state.whole = cis <= self.sf - (self.sf >> 2)
        state.integral[0] += re
        state.integral[1] += im

        # Keep the chips around each boundary
        w = self.width
        if cis >= self.sf - w:
            tag = (index + 1) & SYM_INDEX_MASK
            if cis == self.sf - w:
                slot = tag % self.slots
                if cycle is not None and any(f == number and s == slot and cycle <= end
                                             for f, s, end in self.reading):
                    self.overrun = True
                state.windows[slot] = BankWindow(tag, state.steps_seen, [None] * (2 * w))
            window = state.windows[tag % self.slots]
            position = cis - (self.sf - w)
        elif cis < w:
            tag = index
            window = state.windows[tag % self.slots]
            position = w + cis
        else:
            window = None
        if window is not None and window.tag == tag and not window.broken:
            window.chips[position] = (re, im)
            window.count += 1

        if (number == self.reference and self.early_on and index == self.early_symbol
                and cis >= self.frame_chip):
            self.early_hit = True
        if number == self.reference and index == self.frame_symbol and cis >= self.frame_chip:
            self.done = True
            self.done_cycle = cycle
            return True
        return False

    def decide(self, index, phase, afc_phase, cycle=None):
        """Data decision of symbol index with its o_diff phase (None for an
        erasure), in the cycle it is given. Every finger whose window of the
        symbol is whole makes a pass, the lowest number first. Returns True
        when a pass was made."""
        if not self.armed or self.done or phase is None:
            return False
        # Decisions wait from the early point until its move is decided
        if self.early_hit and not self.early_sent:
            return False
        phi = (phase - afc_phase) % 4096
        if self.dqpsk:
            turn = ((phi + 512) % 4096) >> 10
        else:
            turn = (((phi + 1024) % 4096) >> 11) << 1
        if not is_change(turn, self.dqpsk):
            return False
        slot = index % self.slots
        # The other fingers take the reference's direction shift of the same
        # boundary, and without it no finger makes a pass
        reference = self.windows[slot]
        if reference is None or reference.tag != index or reference.direction is None:
            return False
        ready = []
        for number in sorted(self.fingers):
            window = self.fingers[number].windows[slot]
            if window is None or window.tag != index or window.broken:
                continue
            if window.count != 2 * self.width or window.direction is None:
                continue
            ready.append((number, window))
        if cycle is not None:
            ready = self._queue(cycle, slot, ready)
        if not ready:
            return False
        for number, window in ready:
            self._pass(window, turn_alternative(turn), number, reference.shift)
        return True

    def _queue(self, cycle, slot, ready):
        """Place a decision in the queue, as the RTL does one cycle after it,
        with a pass per finger 2W + 2 cycles apart. While a pass is queued or
        running only the reference's window is taken. Returns the fingers and
        windows queued, none when the queue is full."""
        decide = cycle + 1
        count = sum(1 for pushed, popped in self.queued if pushed < decide <= popped)
        running = any(start < decide <= start + 2 * self.width + 1 for start in self.starts)
        if count or running:
            ready = [(n, w) for n, w in ready if n == self.reference]
        if not ready:
            return []
        popping = any(popped == decide for _, popped in self.queued)
        if count == BANK_QUEUE and not popping:
            self.overrun = True
            return []
        start = decide + 1
        if self.queued:
            start = max(start, self.queued[-1][1] + 2 * self.width + 2)
        for number, _ in ready:
            self.reading.append((number, slot, start + 1 + 2 * self.width))
            self.starts.append(start)
            last = start
            start += 2 * self.width + 2
        self.queued.append((decide, last))
        return ready

    def _pass(self, window, alt, number=0, scale=0):
        w = self.width
        # Put the direction on the reference's scale, never above it
        drop = max(0, scale - window.shift)
        dir_re, dir_im = (toward_zero(v, drop) for v in window.direction)
        curve = [0]
        for re, im in window.chips:
            curve.append(curve[-1] + window_terms(re, im, dir_re, dir_im, 0)[alt])
        # A window captured after earlier steps starts its curve at entry 0, so the
        # pass takes 2W + 1 cycles. The same value leaves every entry it reaches.
        base = curve[min(max(0, -window.steps), 2 * w)]
        reach = False
        for k in range(2 * w + 1):
            value = self.sums[k] >> 1 if self.halve else self.sums[k]
            j = k - window.steps
            if 0 <= j <= 2 * w:
                value += curve[j] - base
            else:
                self.missed[k] = True
            if not -(1 << 31) <= value < (1 << 31):
                raise OverflowError("bank entry beyond 32 bits")
            self.sums[k] = value
            reach |= not -BANK_HALVE <= value < BANK_HALVE
        self.halve = reach
        self.transitions += 1
        self.best = None
        for k in range(2 * w + 1):
            if not self.missed[k] and (self.best is None or self.sums[k] > self.sums[self.best]):
                self.best = k
        self.passes.append((window.tag, alt, self.best, number))

    def early_command(self):
        """One-chip move toward the best candidate at the early point, or None.
        The sums go on, and the move shows in the flags as a step."""
        self.early_sent = True
        if self.transitions == 0 or self.best is None or self.overrun:
            return None
        delta = self.best - self.width - self.steps_seen
        return (delta > 0) - (delta < 0) if delta != 0 else None

    def command(self):
        """Boundary move at the frame point, later positive, or None."""
        if self.transitions == 0 or self.best is None or self.overrun:
            return None
        delta = self.best - self.width - self.steps_seen
        return delta if delta != 0 else None
