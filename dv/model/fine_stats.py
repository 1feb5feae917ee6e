#!/usr/bin/env python3
# Fine timing statistics: estimate rules against the chip SNR

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fine  # noqa: E402
from snf_model.fine import BANK_W, estimate  # noqa: E402

# Turn of the new symbol against the old one, per term of the fine timing
TURNS = {0: -1.0, 1: 1j, 2: -1j}


def window_curve(rng, sf, snr_db, alt, where):
    """Log-likelihood of a boundary after each chip of one window of SF/8
    chips, with the true boundary `where` chips into it and the direction
    taken from the rest of the old symbol."""
    length = 2 * (sf // 16)
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    partial = sf - length
    direction = partial + sigma * np.sqrt(partial) * (rng.normal() + 1j * rng.normal())
    direction /= abs(direction)
    chips = np.where(np.arange(length) < where, 1.0 + 0j, TURNS[alt])
    chips = chips + sigma * (rng.normal(size=length) + 1j * rng.normal(size=length))
    product = chips * np.conj(direction)
    a, b = product.real, product.imag
    terms = {0: 2 * a, 1: a - b, 2: a + b}[alt]
    return np.concatenate([[0.0], np.cumsum(terms)])


def bank_curve(rng, sf, snr_db, alt, where, width):
    """Log-likelihood of each candidate of the boundary bank for one data
    transition, the true boundary `where` chips into the 2W kept chips and the
    direction taken from the whole old symbol."""
    length = 2 * width
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    direction = sf + sigma * np.sqrt(sf) * (rng.normal() + 1j * rng.normal())
    direction /= abs(direction)
    chips = np.where(np.arange(length) < where, 1.0 + 0j, TURNS[alt])
    chips = chips + sigma * (rng.normal(size=length) + 1j * rng.normal(size=length))
    product = chips * np.conj(direction)
    a, b = product.real, product.imag
    terms = {0: 2 * a, 1: a - b, 2: a + b}[alt]
    return np.concatenate([[0.0], np.cumsum(terms)])


# Unique word of the top testbench and the DQPSK turn of each dibit, in quarter turns
UNIQUE_WORD = "11100111000110100100000111111000"
DIBIT_TURNS = {"00": 0, "01": 1, "11": 2, "10": 3}

# Chips a decision follows its boundary in the replay, and the chip amplitude
DECISION_LAG = 8
AMPLITUDE = 200.0


def search_error(rng, sf, snr_db, preamble):
    """Chip error of the design's alignment on one burst: the hypotheses and window engines of
    the model run on noisy chips of an unmodulated preamble and the unique word, and the step
    search takes the boundary from the estimates of every hypothesis at the end of the word."""
    model = fine.FineTiming(sf, True, 0)
    offsets = fine.offsets(sf)
    winner = int(rng.integers(len(offsets)))
    start = offsets[winner]
    turns = [0] * preamble + [DIBIT_TURNS[UNIQUE_WORD[k:k + 2]]
                              for k in range(0, len(UNIQUE_WORD), 2)]
    turns += [int(t) for t in rng.integers(4, size=2)]
    phases = np.cumsum(turns) % 4
    carrier = rng.random() * 2 * np.pi
    sigma = AMPLITUDE * np.sqrt(10 ** (-snr_db / 10) / 2)
    queue = []
    seen = 0
    for chip in range((len(phases) + 1) * sf + start):
        symbol = (chip - start) // sf
        value = 0j
        if symbol >= 0:
            value = AMPLITUDE * np.exp(1j * (carrier + np.pi / 2 * phases[min(symbol,
                                                                            len(phases) - 1)]))
        value += sigma * (rng.normal() + 1j * rng.normal())
        model.chip(chip % sf, chip // sf, int(round(value.real)), int(round(value.imag)), chip)

        # Decide every product a few chips after its boundary, once its window is closed
        keys = list(model.products)
        queue += [(chip + DECISION_LAG, key) for key in keys[seen:]]
        seen = len(keys)
        while queue and queue[0][0] <= chip:
            hyp, index = queue.pop(0)[1]
            model.decide(hyp, index, 0)
    estimates = [estimate(model.history[h][:fine.HISTORY]) for h in range(fine.NUM_HYPS)]
    measured = [bool(model.history[h]) for h in range(fine.NUM_HYPS)]
    _, raw = model.search(winner, estimates, measured)
    return raw - start


def search(rng, args):
    """Share of bursts whose alignment by the step search is k chips off."""
    print(f"fine_stats: DQPSK SF {args.sf}, step search over every hypothesis, "
          f"{args.preamble}-symbol preamble and the 16-symbol unique word")
    for snr in args.snr:
        errors = np.array([search_error(rng, args.sf, snr, args.preamble)
                           for _ in range(args.trials)])
        print(f"fine_stats: {snr:6.2f} dB: true chip {np.mean(errors == 0):.3f}, one chip early "
              f"{np.mean(errors == -1):.3f}, one chip late {np.mean(errors == 1):.3f}, further "
              f"{np.mean(abs(errors) > 1):.3f} ({args.trials} bursts)")
        cells = " ".join(f"{k}:{np.mean(abs(errors) > k):.4f}" for k in args.beyond)
        print(f"fine_stats: {snr:6.2f} dB: more than k chips off {cells}, largest "
              f"{int(abs(errors).max())}")
        sys.stdout.flush()
    print("fine_stats: done")
    return 0


def describe(args):
    if args.dbpsk:
        return "fine_stats: DBPSK, every change 180 degrees"
    return "fine_stats: DQPSK, changes of 180, +90 and -90 degrees equally likely"


def change(rng, args):
    """Term of the next change: a half turn in DBPSK, else any of the three."""
    return 0 if args.dbpsk else int(rng.integers(3))


def median(history):
    ordered = sorted(history)
    count = len(ordered)
    return (ordered[(count - 1) // 2] + ordered[count // 2] + 1) >> 1


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sf", type=int, default=1000)
    parser.add_argument("--snr", type=float, nargs="+", default=[-6.0, -3.0])
    parser.add_argument("--counts", type=int, nargs="+", default=[4, 7, 8, 16])
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--data", type=int, default=16,
                        help="data symbols of the burst, for the boundary bank")
    parser.add_argument("--tail", action="store_true",
                        help="print the tail of the design's alignment error instead")
    parser.add_argument("--beyond", type=int, nargs="+", default=[4, 8, 12, 16, 20, 24],
                        help="chip errors k of the tail, for --tail and --search")
    parser.add_argument("--dbpsk", action="store_true",
                        help="every change a half turn, as in DBPSK")
    parser.add_argument("--search", action="store_true",
                        help="print the chip error of the step search on whole bursts instead")
    parser.add_argument("--preamble", type=int, default=8,
                        help="unmodulated preamble symbols before the unique word, for --search")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    if args.search:
        return search(rng, args)
    where = args.sf // 16
    if args.tail:
        return tail(rng, args, where)
    # The bank sums the changes at data boundaries 1 to L - 2
    boundaries = max(0, args.data - 3)

    print(describe(args))
    print("fine_stats: share of estimates on the true chip (within one chip)")
    print(f"fine_stats: bank after the design's alignment, {args.data} data symbols, "
          f"W = {BANK_W}")
    print(f"fine_stats: {'SF':>6} {'SNR':>6} {'count':>5} {'design':>12} {'median':>12} "
          f"{'joint':>12} {'bank':>12}")
    for snr in args.snr:
        for count in args.counts:
            hits = {"design": [0, 0], "median": [0, 0], "joint": [0, 0], "bank": [0, 0]}
            for _ in range(args.trials):
                history = []
                total = None
                for _ in range(count):
                    curve = window_curve(rng, args.sf, snr, change(rng, args), where)
                    history.insert(0, int(np.argmax(curve)) - where)
                    total = curve if total is None else total + curve
                aligned = estimate(history[:8])
                bank = np.zeros(2 * BANK_W + 1)
                summed = 0
                for _ in range(boundaries):
                    if rng.integers(4) == 0:
                        continue
                    summed += 1
                    bank += bank_curve(rng, args.sf, snr, change(rng, args),
                                       min(max(BANK_W - aligned, 0), 2 * BANK_W), BANK_W)
                bank_error = aligned + int(np.argmax(bank)) - BANK_W if summed else aligned
                errors = {"design": aligned,
                          "median": median(history),
                          "joint": int(np.argmax(total)) - where,
                          "bank": bank_error}
                for name, error in errors.items():
                    hits[name][0] += error == 0
                    hits[name][1] += abs(error) <= 1
            cells = [f"{hits[n][0] / args.trials:5.2f} ({hits[n][1] / args.trials:4.2f})"
                     for n in ("design", "median", "joint", "bank")]
            print(f"fine_stats: {args.sf:>6} {snr:>6.1f} {count:>5} " + " ".join(
                f"{c:>12}" for c in cells))
            sys.stdout.flush()
    print("fine_stats: done")
    return 0


def tail(rng, args, where):
    """Share of bursts whose alignment (the design's rule on `count`
    measurements) is more than k chips off."""
    print(describe(args))
    print(f"fine_stats: SF {args.sf}, share of alignments more than k chips off")
    for snr in args.snr:
        for count in args.counts:
            errors = []
            for _ in range(args.trials):
                history = []
                for _ in range(count):
                    curve = window_curve(rng, args.sf, snr, change(rng, args), where)
                    history.insert(0, int(np.argmax(curve)) - where)
                errors.append(abs(estimate(history[:8])))
            errors = np.array(errors)
            cells = " ".join(f"{k}:{np.mean(errors > k):.1e}" for k in args.beyond)
            print(f"fine_stats: {snr:6.1f} dB, {count} measurements: {cells}")
            sys.stdout.flush()
    print("fine_stats: done")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
