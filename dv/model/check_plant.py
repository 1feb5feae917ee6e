#!/usr/bin/env python3
# Plant checker: ideal receiver on the channel files

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import code as codes  # noqa: E402
from snf_model import floating  # noqa: E402

Z_SCORE = 4.0
# The plant tabulates the pulse and quantizes to 12 bits; both cost far less than this.
ALLOWANCE_DB = 0.1


def read_truth(path):
    truth = {"paths": {}, "bursts": {}}
    for raw in path.read_text().splitlines():
        words = raw.split()
        if not words:
            continue
        kind = words[0]
        if kind == "channel":
            pairs = dict(zip(words[1::2], words[2::2]))
            truth["channel"] = {k: float(v) for k, v in pairs.items()}
        elif kind == "path":
            truth["paths"][int(words[1])] = (float(words[3]), complex(float(words[5]), float(words[6])))
        elif kind == "code" and words[1] == "gold":
            degree, period = int(words[2]), int(words[7])
            polys = [int(w, 16) for w in words[3:7]]
            truth["code"] = codes.gold_code(degree, polys[0], polys[1], polys[2], polys[3], period)
        elif kind == "code" and words[1] == "stored":
            period = int(words[2])
            truth["code"] = codes.stored_code_from_words([int(w, 16) for w in words[3:]], period)
        elif kind == "burst":
            pairs = dict(zip(words[2::2], words[3::2]))
            burst = {k: float(v) if k == "start" else int(v) for k, v in pairs.items()}
            truth["bursts"][int(words[1])] = burst
        elif kind in ("uwbits", "databits"):
            bits = np.frombuffer(words[2].encode(), dtype=np.uint8) - ord("0") if len(words) > 2 else np.zeros(0)
            truth["bursts"][int(words[1])][kind] = bits.astype(np.int64)
        elif kind == "data0":
            truth["bursts"][int(words[1])].setdefault("data0", {})[int(words[2])] = float(words[3])
        else:
            raise ValueError(f"unknown truth line: {raw}")
    return truth


def matched_chips(samples, first_index, times, chip_samples, rolloff, span):
    """Matched-filter outputs at the given sample times, unit energy per chip."""
    reach = int(np.ceil(span * chip_samples)) + 1
    offsets = np.arange(-reach, reach + 1)
    taps = np.floor(times).astype(np.int64)[:, None] + offsets[None, :]
    inside = (taps >= first_index) & (taps < first_index + samples.size)
    values = samples[np.clip(taps - first_index, 0, samples.size - 1)] * inside
    weights = floating.rrc_pulse((taps - times[:, None]) / chip_samples, rolloff)
    weights[np.abs(taps - times[:, None]) > span * chip_samples] = 0.0
    # The channel builds each sample as A / sqrt(2) times the pulse sum.
    return (values * weights).sum(axis=1) / np.sqrt(2.0)


def demodulate(truth, samples, first_index, number):
    channel = truth["channel"]
    burst = truth["bursts"][number]
    delay, gain = truth["paths"][0]
    chip_samples = 2.0 / (1.0 + channel["ppm"] * 1e-6)
    chips = np.arange(burst["chips"])
    times = burst["start"] + chips * chip_samples + delay
    y = matched_chips(samples, first_index, times, chip_samples, channel["rolloff"], int(channel["span"]))

    # Remove carrier and gain, then despread
    y = y * np.exp(-1j * (2 * np.pi * channel["carrier"] * times + channel["phase"])) * np.conj(gain) / abs(gain) ** 2
    y = y * codes.to_signs(codes.chips_at(truth["code"], chips))
    lead, sf = burst["lead"], burst["sf"]
    symbols = y[lead:].reshape(-1, sf).sum(axis=1) / (channel["amplitude"] * sf)

    # Decide the unique word and the data differentially
    dqpsk = bool(burst["dqpsk"])
    preamble, uw_length = burst["preamble"], burst["uw"]
    reference = symbols[preamble - 1]
    uw = floating.differential_decide(symbols[preamble:preamble + uw_length], dqpsk, reference)
    data = floating.differential_decide(symbols[preamble + uw_length:], dqpsk, symbols[preamble + uw_length - 1])
    return uw, data, abs(gain)


def main(argv):
    if len(argv) != 2:
        print("usage: check_plant.py <test folder>")
        return 2
    folder = Path(argv[1])
    for name in ("chan_truth.txt", "chan_samples.txt"):
        if not (folder / name).is_file():
            print(f"check_plant: ERROR {name} not found")
            print("check_plant: FAIL")
            return 1
    truth = read_truth(folder / "chan_truth.txt")
    table = np.loadtxt(folder / "chan_samples.txt", dtype=np.int64, ndmin=2)
    if table.size == 0 or np.any(np.diff(table[:, 0]) != 1):
        print("check_plant: ERROR samples are missing or out of order")
        print("check_plant: FAIL")
        return 1
    samples = table[:, 1] + 1j * table[:, 2]
    first_index = int(table[0, 0])
    print(f"check_plant: {samples.size} samples, {len(truth['bursts'])} bursts, "
          f"{truth['channel']['ppm']:.1f} ppm, carrier {truth['channel']['carrier']:.3e} cycles per sample")

    # Score every burst
    errors = bits = uw_errors = uw_bits = 0
    gain = 1.0
    burst = None
    for number in sorted(truth["bursts"]):
        burst = truth["bursts"][number]
        uw, data, gain = demodulate(truth, samples, first_index, number)
        burst_errors = int(np.count_nonzero(data != burst["databits"]))
        errors += burst_errors
        bits += data.size
        uw_errors += int(np.count_nonzero(uw != burst["uwbits"]))
        uw_bits += uw.size
        print(f"check_plant: burst {number}: {burst_errors} errors in {data.size} data bits")
    if burst is None or bits == 0:
        print("check_plant: nothing was compared")
        print("check_plant: FAIL")
        return 1

    # Compare with differential detection theory
    dqpsk = bool(burst["dqpsk"])
    snr = truth["channel"]["snr"] + 20 * np.log10(gain)
    ebn0 = float(floating.ebn0_from_chip_snr(snr, burst["sf"], dqpsk))
    theory = float(floating.ber(ebn0, dqpsk))
    best = float(floating.ber(ebn0 + ALLOWANCE_DB, dqpsk))
    worst = float(floating.ber(ebn0 - ALLOWANCE_DB, dqpsk))
    low, high = floating.ber_interval(errors, bits, Z_SCORE)
    print(f"check_plant: {'DQPSK' if dqpsk else 'DBPSK'} SF {burst['sf']} chip SNR {snr:.2f} dB, "
          f"Eb/N0 {ebn0:.2f} dB")
    print(f"check_plant: BER {errors / bits:.3e} ({errors} of {bits}), interval {low:.3e}..{high:.3e}, "
          f"theory {theory:.3e} (+/-{ALLOWANCE_DB} dB: {best:.3e}..{worst:.3e})")
    print(f"check_plant: unique word {uw_errors} errors in {uw_bits} bits")
    ok = low <= worst and high >= best
    print(f"check_plant: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
