#!/usr/bin/env python3
# Combining weights of the symbol unit: model, replay check, study and test allowances

import argparse
import sys
from pathlib import Path

import numpy as np

WINDOW_LOG2 = 6
READY_LOG2 = 4
FRACTION_W = 8
SHIFT_MAX = 15
MASK32 = (1 << 32) - 1
TABLE_LENGTH = 64
SINR_FLOOR = -64
DROP_EIGHTHS = 20

# Agreement check: score steps, pass level and ceiling
SCORE_UP = 1
SCORE_DOWN = 2
SCORE_PASS = 32
SCORE_MAX = 48
AGREE_LATENCY = 4

# Implementation loss and tail bound of the bit-error allowances, as in tb_random.svh
BER_LOSS_DB = 1.5
MISS_TAIL = 1.0e-5


def sinr_table():
    """Eighths of log2 of the symbol SINR r for each step i of V / M^2 = 2^(-i/8).

    For a constant envelope in Gaussian interference V / M^2 = (2r + 1) / (r + 1)^2,
    whose root is r = (1 - x + sqrt(1 - x)) / x."""
    table = []
    for i in range(TABLE_LENGTH):
        x = 2.0 ** (-i / 8)
        r = (1 - x + np.sqrt(1 - x)) / x
        table.append(SINR_FLOOR if r <= 0 else max(SINR_FLOOR, int(np.floor(8 * np.log2(r) + 0.5))))
    return table


SINR_TABLE = sinr_table()


def sinr_eighths(spread):
    """Symbol SINR in eighths of log2 from l(V) - l(M^2); past the table r = 2 M^2 / V."""
    step = max(0, -spread)
    return SINR_TABLE[step] if step < TABLE_LENGTH else 8 + step


def log2_eighths(value):
    """Eighths of log2 from the leading one and the three bits below it."""
    position = value.bit_length() - 1
    return 8 * position + (((value << (31 - position)) & MASK32) >> 28) - 8


def ramp(n):
    return min(n.bit_length() - 1, WINDOW_LOG2) if n > 0 else 0


class Finger:
    """Running mean and variance of one finger's symbol power, bit-exact."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.count = 0
        self.mean = 0
        self.variance = 0
        self.ratio = 0
        self.sinr = 0
        self.ready = False
        self.last_take = None

    def update(self, power):
        count = self.count
        step = (power << FRACTION_W) - self.mean
        self.mean += step >> ramp(count + 1)
        deviation = min(abs(step >> FRACTION_W), 0xFFFF)
        whole_mean = self.mean >> FRACTION_W
        if count:
            self.variance += ((deviation * deviation) - self.variance) >> ramp(count)
        if count < (1 << WINDOW_LOG2):
            self.count = count + 1
        amplitude4 = whole_mean * whole_mean - self.variance
        amplitude4 = amplitude4 if amplitude4 > 0 else 1
        variance = self.variance if self.variance else 1
        self.ratio = (log2_eighths(amplitude4) >> 1) - log2_eighths(variance)
        mean_square = max(1, whole_mean * whole_mean)
        self.sinr = sinr_eighths(log2_eighths(variance) - log2_eighths(mean_square))
        self.ready = self.count >= (1 << READY_LOG2)


def shifts(fingers):
    """Shift of every finger below the best ready one, in whole octaves."""
    ready = [f for f in fingers if f.ready]
    if not ready:
        return [0] * len(fingers)
    best = max(f.ratio for f in ready)
    return [min(SHIFT_MAX, (best - f.ratio) >> 3) if f.ready else 0 for f in fingers]


def drops(fingers, drop_eighths=DROP_EIGHTHS, main=0, active=None):
    """Fingers other than the main one that are ready with a symbol SINR drop_eighths or
    more below the best one, or active and not ready while another finger is ready."""
    active = active or [True] * len(fingers)
    ready = [f for f in fingers if f.ready]
    if not ready:
        return [0] * len(fingers)
    best = max(f.sinr for f in ready)
    return [0 if k == main else int(best - f.sinr >= drop_eighths) if f.ready else int(active[k])
            for k, f in enumerate(fingers)]


def agrees(re, im, ref_re, ref_im):
    """Real part of a product times the conjugate of the reference's is positive."""
    return re * ref_re + im * ref_im > 0


def turned(ref_re, ref_im):
    """The reference product lies 45 degrees or more from no turn."""
    return ref_re <= abs(ref_im)


def score_step(score, agree):
    return min(SCORE_MAX, score + SCORE_UP) if agree else max(0, score - SCORE_DOWN)


class Agreement:
    """Agreement scores of the fingers against the main finger, edge by edge, bit-exact.

    A symbol taken at an edge updates the score AGREE_LATENCY edges later unless the finger
    is reset at an edge in between. A finger is taken in after an edge that sees its score
    at SCORE_PASS or above, and left out after an edge with a reset or a score of 0. With
    the check enabled every finger that is not in is dropped, the main finger never."""

    def __init__(self, fingers=4):
        self.fingers = fingers
        self.score = [0] * fingers
        self.kept = [0] * fingers
        self.pending = []

    def edge(self, main, reset, symbol, enable=True):
        """One clock edge with the main finger, reset mask and a (written, products) or None."""
        updates = [p for p in self.pending if p[0] == 1]
        self.pending = [(due - 1, f, agree) for due, f, agree in self.pending if due > 1]
        kept = []
        for f in range(self.fingers):
            if reset >> f & 1:
                kept.append(0)
            elif self.score[f] >= SCORE_PASS:
                kept.append(1)
            elif self.score[f] == 0:
                kept.append(0)
            else:
                kept.append(self.kept[f])
        for _, f, agree in updates:
            if not reset >> f & 1:
                self.score[f] = score_step(self.score[f], agree)
        for f in range(self.fingers):
            if reset >> f & 1:
                self.score[f] = 0
                self.pending = [p for p in self.pending if p[1] != f]
        if symbol is not None and enable:
            written, products = symbol
            ref_re, ref_im = products[main]
            for f in range(self.fingers):
                if f == main or reset >> f & 1 or not (written >> f & 1 and written >> main & 1):
                    continue
                if turned(ref_re, ref_im):
                    self.pending.append((AGREE_LATENCY - 1, f, agrees(*products[f], ref_re, ref_im)))
        self.kept = kept

    def drops(self, main, enable=True):
        return [int(enable and f != main and not self.kept[f]) for f in range(self.fingers)]


def replay_agree(lines, path, kept_finger=None, dropped_finger=None):
    """Replay the agree lines (cycle, enable, main, reset, valid, written, drops, products) edge
    by edge. Finger kept_finger must be in the sum on the last symbol combined with the check
    enabled, and finger dropped_finger out of it on every such symbol."""
    model = Agreement()
    errors = []
    checks = 0
    last = None
    symbols = 0
    last_kept = None
    for number, values in lines:
        cycle, enable, main, reset, valid, written, dropped = values[:7]
        products = [tuple(values[7 + 2 * f:9 + 2 * f]) for f in range(4)]
        if last is not None:
            # Edges without a line repeat the last main finger, resets and drops, with no symbol
            gap = cycle - last[0] - 1
            for _ in range(min(gap, AGREE_LATENCY + 2)):
                want = model.drops(last[1], last[4])
                checks += 1
                if want != last[3]:
                    errors.append(f"{path.name}:{number}: before cycle {cycle} drops "
                                  f"{last[3]}, model {want}")
                model.edge(last[1], last[2], None, last[4])
        want = model.drops(main, enable)
        got = [dropped >> f & 1 for f in range(4)]
        checks += 1
        if want != got:
            errors.append(f"{path.name}:{number}: cycle {cycle} drops {got}, model {want}")
        model.edge(main, reset, (written, products) if valid else None, enable)
        last = (cycle, main, reset, got, enable)
        if valid and enable and kept_finger is not None:
            last_kept = not got[kept_finger]
        if valid and enable and dropped_finger is not None:
            symbols += 1
            if not got[dropped_finger]:
                errors.append(f"{path.name}:{number}: cycle {cycle} finger {dropped_finger} in "
                              f"the sum")
    if kept_finger is not None and not last_kept:
        errors.append(f"{path.name}: finger {kept_finger} not in the sum on the last symbol "
                      f"combined with the check on")
    if dropped_finger is not None and symbols == 0:
        errors.append(f"{path.name}: no symbol combined with the check on")
    return checks, errors


def replay(path, kept=None, dropped=None):
    """Replay weight.txt of tb_symbol and compare every ratio, SINR, shift and drop."""
    fingers = [Finger() for _ in range(4)]
    active = [True] * 4
    main = 0
    errors = []
    checks = 0
    agree_lines = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words:
            continue
        try:
            kind, values = words[0], [int(w) for w in words[1:]]
        except ValueError:
            errors.append(f"{path.name}:{number}: cannot parse '{raw.strip()}'")
            continue
        if kind == "reset" and len(values) == 2:
            fingers[values[1]].reset()
            active[values[1]] = False
        elif kind == "active" and len(values) == 2:
            active[values[1]] = True
        elif kind == "take" and len(values) == 3:
            fingers[values[1]].update(values[2])
        elif kind == "ratio" and len(values) == 5:
            f = fingers[values[1]]
            checks += 1
            if (f.ratio, int(f.ready), f.sinr) != tuple(values[2:]):
                errors.append(f"{path.name}:{number}: finger {values[1]} ratio {values[2]} ready "
                              f"{values[3]} SINR {values[4]}, model {f.ratio} ready {int(f.ready)} "
                              f"SINR {f.sinr}")
        elif kind == "main" and len(values) == 2:
            main = values[1]
        elif kind == "agree" and len(values) == 15:
            agree_lines.append((number, values))
        elif kind == "shift" and len(values) == 9:
            checks += 1
            want = shifts(fingers) + drops(fingers, main=main, active=active)
            if want != values[1:]:
                errors.append(f"{path.name}:{number}: shifts and drops {values[1:]}, model {want}")
        else:
            errors.append(f"{path.name}:{number}: cannot parse '{raw.strip()}'")
    if not agree_lines:
        errors.append(f"{path.name}: no agreement check lines")
    agree_checks, agree_errors = replay_agree(agree_lines, path, kept, dropped)
    return checks, errors + agree_errors, agree_checks


def channel_products(sf, delay, snr_db, gain, symbols, rng, dqpsk=True, more=()):
    """Differential products and symbol powers of a finger on each path.

    The second path comes delay chips after the first at the given amplitude, so at
    a delay below SF it falls over the neighbouring symbols of the main finger. Each
    (delay, gain) of more adds a further path in the same way."""
    paths = [(0, 1.0), (delay, gain), *more]
    chips = (symbols + 8) * sf
    code = rng.choice([-1.0, 1.0], chips)
    turns = rng.integers(0, 4, symbols + 8) if dqpsk else 2 * rng.integers(0, 2, symbols + 8)
    data = np.exp(0.5j * np.pi * turns.cumsum())
    sent = np.repeat(data, sf) * code
    noise_rms = np.sqrt(0.5 * 10 ** (-snr_db / 10))
    base = max(0, -min(d for d, _ in paths))
    offsets = [base + d for d, _ in paths]
    received = np.roll(sent, offsets[0])
    for (_, g), offset in zip(paths[1:], offsets[1:]):
        received = received + g * np.roll(sent, offset)
    received = received + noise_rms * (rng.standard_normal(chips) + 1j * rng.standard_normal(chips))
    used = (chips - (max(offsets) - min(offsets)) - sf) // sf * sf
    scale = 2 ** 13
    products = []
    powers = []
    for offset in offsets:
        wiped = np.roll(received, -offset)[:used] * code[:used]
        integral = wiped.reshape(-1, sf).sum(axis=1) / sf * scale
        integral = np.round(integral.real) + 1j * np.round(integral.imag)
        products.append(integral[1:] * np.conj(integral[:-1]) / 2 ** 16)
        powers.append(np.minimum(np.floor(np.abs(integral[1:]) ** 2 / 2 ** 16), 0xFFFF).astype(int))
    want = (data[1:] * np.conj(data[:-1]))[:len(products[0])]
    return products, powers, want


def quarter(value):
    return np.round(np.angle(value) / (np.pi / 2)).astype(int) % 4


def bit_errors(decided, sent):
    """Gray-coded DQPSK bits in error for quarter turns decided and sent."""
    gray = np.array([0, 1, 3, 2])
    return np.array([0, 1, 1, 2])[gray[decided] ^ gray[sent]]


def half(value):
    return np.round(np.angle(value) / np.pi).astype(int) % 2


def study(sf, delay, snr_db, gain, symbols, seed, dqpsk=True, more=()):
    """Bit error rates of the main finger alone, the shifts alone and the shifts with the drop."""
    rng = np.random.default_rng(seed)
    products, powers, want = channel_products(sf, delay, snr_db, gain, symbols, rng, dqpsk, more)
    main, others = products[0], products[1:]
    fingers = [Finger() for _ in products]
    scale = np.zeros((len(others), len(want)))
    scale_drop = np.zeros((len(others), len(want)))
    scale_check = np.zeros((len(others), len(want)))
    score = [0] * len(others)
    inside = [False] * len(others)
    for m in range(len(want)):
        for f, power in zip(fingers, powers):
            f.update(int(power[m]))
        shift = shifts(fingers)
        dropped = drops(fingers)
        reference = main[m] * 2.0 ** -shift[0]
        for k in range(len(others)):
            scale[k, m] = 2.0 ** -shift[k + 1]
            scale_drop[k, m] = 0.0 if dropped[k + 1] else 2.0 ** -shift[k + 1]
            inside[k] = score[k] >= SCORE_PASS or (inside[k] and score[k] > 0)
            scale_check[k, m] = scale_drop[k, m] if inside[k] else 0.0
            if turned(reference.real, reference.imag):
                product = others[k][m] * scale[k, m]
                score[k] = score_step(score[k], agrees(product.real, product.imag, reference.real,
                                                       reference.imag))
    combined = main + sum(scale[k] * others[k] for k in range(len(others)))
    combined_drop = main + sum(scale_drop[k] * others[k] for k in range(len(others)))
    combined_check = main + sum(scale_check[k] * others[k] for k in range(len(others)))
    rules = (("main finger", main), ("shifts", combined), ("shifts and drop", combined_drop),
             ("shifts, drop and check", combined_check))
    if not dqpsk:
        sent = half(want)
        return {name: np.count_nonzero(half(value) != sent) / len(want) for name, value in rules}
    sent = quarter(want)
    bits = 2 * len(want)
    return {name: bit_errors(quarter(value), sent).sum() / bits for name, value in rules}


def poisson_allowance(mean, bound):
    """Smallest count whose Poisson tail above it is under the bound, as in tb_random."""
    if mean <= 0.0:
        return 0
    # Sum the terms from their logarithms, because exp(-mean) underflows beyond a mean of 745
    log_term = -mean
    below = np.exp(log_term)
    count = 0
    while 1.0 - below > bound:
        count += 1
        if count > 10 * mean + 1000:
            raise ValueError(f"no Poisson allowance found for mean {mean}")
        log_term += np.log(mean / count)
        below += np.exp(log_term)
    return count


def allowance(sf, delay, gain, snr_db, bits, symbols, seed, dqpsk=True, rule="shifts and drop",
              more=()):
    """Bit errors a top-level test may see on this channel: the model of the weight rule (or of
    the main finger alone) at the chip SNR less the BER loss, Poisson tail of MISS_TAIL."""
    rate = study(sf, delay, snr_db - BER_LOSS_DB, gain, symbols, seed, dqpsk, more)[rule]
    return rate, poisson_allowance(rate * bits, MISS_TAIL)


def check(symbols, seed):
    """The rule against the main finger alone: no worse than three standard deviations
    of its error count at SF 4, and a gain at SF 64 in noise."""
    failures = 0
    for sf, snr_db, delay in ((4, 10, 1), (4, 10, 3), (4, 10, 17), (64, -8, 3)):
        rates = study(sf, delay, snr_db, 0.5, symbols, seed)
        main = rates["main finger"] * 2 * symbols
        rule = rates["shifts and drop"] * 2 * symbols
        limit = main + 3 * np.sqrt(main + 1) if sf == 4 else main - 1
        verdict = "ok" if rule <= limit else "FAIL"
        failures += verdict != "ok"
        print(f"symbol_weight: SF {sf}, {snr_db} dB, delay {delay}: {rule:.0f} bit errors with the "
              f"rule, {main:.0f} with the main finger alone, limit {limit:.0f}, {verdict}", flush=True)
    return failures


def fold_study(sinr_ref, sinr_finger, wrong, bursts, data, preamble, seed, dqpsk=False):
    """The agreement rule on a finger and the main finger at the given symbol SINRs (linear).

    Each burst sends a preamble without turns and then random data. A finger of the wrong
    frame carries data independent of the main finger's, a finger of the right frame the
    same data with its own noise. Both fingers start at the first preamble symbol. Returns
    the data symbols to the first pass (median and 99th percentile, data when never) and
    the fraction of data symbols dropped after it, or for the wrong frame the fraction of
    data symbols passed and the bursts with any pass."""
    rng = np.random.default_rng(seed)
    order = 4 if dqpsk else 2
    symbols = preamble + data + 1
    first, dropped, passed, bursts_passed = [], [], [], 0
    for _ in range(bursts):
        def phases():
            turns = np.r_[np.zeros(preamble), rng.integers(0, order, data + 1)]
            return np.exp(2j * np.pi * np.cumsum(turns) / order)
        sent = phases()
        other = phases() if wrong else sent

        def noise():
            return (rng.standard_normal(symbols) + 1j * rng.standard_normal(symbols)) / np.sqrt(2)
        ref = np.sqrt(sinr_ref) * sent + noise()
        finger = np.sqrt(sinr_finger) * other + noise()
        ref_products = ref[1:] * np.conj(ref[:-1])
        finger_products = finger[1:] * np.conj(finger[:-1])
        score = 0
        inside = False
        kept = np.zeros(len(ref_products), bool)
        for m, (p, q) in enumerate(zip(finger_products, ref_products)):
            inside = score >= SCORE_PASS or (inside and score > 0)
            kept[m] = inside
            if turned(q.real, q.imag):
                score = score_step(score, agrees(p.real, p.imag, q.real, q.imag))
        kept = kept[preamble:]
        if wrong:
            passed.append(kept.mean())
            bursts_passed += kept.any()
        else:
            start = int(np.argmax(kept)) if kept.any() else data
            first.append(start)
            dropped.append(1.0 - kept[start:].mean() if start < data else 1.0)
    if wrong:
        return float(np.mean(passed)), bursts_passed
    return float(np.median(first)), float(np.percentile(first, 99)), float(np.mean(dropped))


# Symbol SINRs (linear) of the main finger and the finger in the agreement study: the
# lowest SINR of the rake target, two equal paths at SF 16 and -6 dB chip SNR, a finger at
# the lowest SINR the drop keeps beside a main finger at 6 dB, and a high SINR
FOLD_POINTS = ((5.0, 5.0), (2.0, 2.0), (4.0, 4.0 * 2 ** (-19 / 8)), (1000.0, 1000.0))


# Chip SNR of each SF in the study, where the main finger alone makes errors
STUDY_SNR = {4: (10, 12), 16: (-2, 2), 64: (-8, -4)}


def main():
    parser = argparse.ArgumentParser(description="Combining weight model of the symbol unit")
    parser.add_argument("folder", nargs="?", help="test folder with weight.txt to replay")
    parser.add_argument("--study", type=int, default=0, help="symbols per point of the study")
    parser.add_argument("--symbols", type=int, default=200000, help="symbols behind an allowance")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gain", type=float, default=0.5, help="amplitude of the second path")
    parser.add_argument("--table", action="store_true", help="print the SINR table of the RTL")
    parser.add_argument("--check", action="store_true",
                        help="check the rule against the main finger alone")
    parser.add_argument("--allowance", nargs=5, type=float, metavar=("SF", "DELAY", "GAIN", "SNR", "BITS"),
                        help="bit errors allowed for a top-level test on two paths")
    parser.add_argument("--dbpsk", action="store_true", help="DBPSK instead of DQPSK for --allowance")
    parser.add_argument("--more", nargs="*", default=[], metavar="DELAY:GAIN",
                        help="further paths for --allowance, each with its finger")
    parser.add_argument("--kept", type=int, metavar="FINGER",
                        help="with a folder, the finger must end in the sum with the check on")
    parser.add_argument("--dropped", type=int, metavar="FINGER",
                        help="with a folder, the finger must stay out of every symbol checked")
    parser.add_argument("--fold", type=int, default=0, metavar="BURSTS",
                        help="study the agreement rule over this many bursts a point")
    parser.add_argument("--main-only", action="store_true",
                        help="allowance of the main finger alone, for a path that gets no finger")
    args = parser.parse_args()
    if args.allowance:
        sf, delay, gain, snr_db, bits = args.allowance
        symbols = args.symbols
        modulation = "DBPSK" if args.dbpsk else "DQPSK"
        print(f"symbol_weight: {modulation} SF {sf:.0f}, second path {delay:+.0f} chips at {gain}, "
              f"{snr_db} dB less {BER_LOSS_DB} dB, {symbols} symbols", flush=True)
        rule = "main finger" if args.main_only else "shifts and drop"
        more = [(int(item.split(":")[0]), float(item.split(":")[1])) for item in args.more]
        for d, g in more:
            print(f"symbol_weight: further path {d:+d} chips at {g}", flush=True)
        rate, count = allowance(int(sf), int(delay), gain, snr_db, int(bits), symbols, args.seed,
                                not args.dbpsk, rule, more)
        print(f"symbol_weight: combining by {rule}")
        print(f"symbol_weight: BER {rate:.3e}, {rate * bits:.1f} bit errors expected in {bits:.0f}, "
              f"{count} allowed")
        return 0
    if args.fold:
        for dqpsk in (False, True):
            modulation = "DQPSK" if dqpsk else "DBPSK"
            print(f"symbol_weight: agreement rule, {modulation}, {args.fold} bursts of a 64-symbol "
                  f"preamble and 1,000 data symbols a point", flush=True)
            for sinr_ref, sinr_finger in FOLD_POINTS:
                middle, tail, lost = fold_study(sinr_ref, sinr_finger, False, args.fold, 1000, 64,
                                                args.seed, dqpsk)
                rate, count = fold_study(sinr_ref, sinr_finger, True, args.fold, 1000, 64,
                                         args.seed + 1, dqpsk)
                print(f"symbol_weight: SINR {10 * np.log10(sinr_ref):.1f} and "
                      f"{10 * np.log10(sinr_finger):.1f} dB: right frame first kept after "
                      f"{middle:.0f} data symbols (99% by {tail:.0f}), then {lost:.2e} dropped; "
                      f"wrong frame {rate:.2e} kept, {count} bursts with any", flush=True)
    if args.table:
        print(", ".join(str(v) for v in SINR_TABLE))
    if args.check:
        failures = check(args.study or 20000, args.seed)
        print(f"symbol_weight: {failures} points over their limit")
        print("TEST FAILED" if failures else "TEST PASSED")
        if failures:
            return 1
    if args.study:
        print(f"symbol_weight: study over {args.study} symbols a point, second path at {args.gain}",
              flush=True)
        for sf, levels in STUDY_SNR.items():
            for snr_db in levels:
                for delay in (1, 3, 17):
                    rates = study(sf, delay, snr_db, args.gain, args.study, args.seed)
                    print(f"symbol_weight: SF {sf:2d}, {snr_db:3d} dB, delay {delay:2d}: BER " +
                          ", ".join(f"{name} {rate:.2e}" for name, rate in rates.items()), flush=True)
    if args.folder:
        path = Path(args.folder) / "weight.txt"
        if not path.is_file():
            print(f"symbol_weight: FAIL, no {path.name} in the test folder")
            return 1
        checks, errors, agree_checks = replay(path, args.kept, args.dropped)
        for line in errors[:10]:
            print(f"symbol_weight: {line}")
        if errors or checks == 0 or agree_checks == 0:
            print(f"symbol_weight: FAIL, {len(errors)} mismatches in {checks} weight and "
                  f"{agree_checks} agreement checks")
            return 1
        print(f"symbol_weight: PASS, {checks} ratios, SINRs, shifts and drops and {agree_checks} "
              f"agreement drops match the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
