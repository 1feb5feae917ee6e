#!/usr/bin/env python3
# Acquisition checker

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fixed  # noqa: E402

MODES = ("periodic", "triggered", "path")
SHOW = 10


class Tally:
    def __init__(self):
        self.compared = {}
        self.mismatches = []
        self.errors = []
        self.notes = []

    def count(self, item, matched, detail=""):
        self.compared[item] = self.compared.get(item, 0) + 1
        if not matched:
            self.mismatches.append(f"{item}: {detail}")

    def error(self, text):
        self.errors.append(text)

    def total(self):
        return sum(self.compared.values())


def read_lines(path, tally):
    if not path.is_file():
        tally.error(f"{path.name} not found")
        return []
    out = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if line and not line.startswith("#"):
            out.append((f"{path.name}:{number}", line.split()))
    return out


def ints(words, where, tally, count=None):
    try:
        values = [int(w, 0) for w in words]
    except ValueError:
        tally.error(f"{where}: not an integer in {' '.join(words)}")
        return None
    if count is not None and len(values) != count:
        tally.error(f"{where}: expected {count} values, got {len(values)}")
        return None
    return values


def parse_stim(path, tally):
    cfg = None
    code = None
    samples = []
    verify = {}
    for where, words in read_lines(path, tally):
        kind = words[0]
        if kind == "cfg":
            pairs = words[1:]
            if len(pairs) % 2:
                tally.error(f"{where}: cfg needs key value pairs")
                continue
            cfg = dict(zip(pairs[0::2], pairs[1::2]))
        elif kind == "code" and len(words) == 2 and set(words[1]) <= {"0", "1"}:
            code = np.frombuffer(words[1].encode(), dtype=np.uint8) - ord("0")
        elif kind == "sample":
            values = ints(words[1:], where, tally, 3)
            if values:
                samples.append(values)
        elif kind == "verify":
            values = ints(words[1:], where, tally, 3)
            if values:
                verify[values[0]] = (values[1], values[2])
        else:
            tally.error(f"{where}: unknown line '{' '.join(words[:3])}'")
    return cfg, code, samples, verify


def parse_cfg(cfg, tally):
    if cfg is None:
        tally.error("acq_stim.txt has no cfg line")
        return None
    need = ("segments", "window", "in_shift", "mag_shift", "mode", "period", "dwells", "slip")
    missing = [k for k in need if k not in cfg]
    if missing:
        tally.error(f"cfg lacks {', '.join(missing)}")
        return None
    try:
        out = {k: int(cfg[k], 0) for k in need if k != "mode"}
    except ValueError as exc:
        tally.error(f"cfg: {exc}")
        return None
    out["mode"] = cfg["mode"]
    if out["mode"] not in MODES:
        tally.error(f"cfg mode {out['mode']} is not one of {', '.join(MODES)}")
        return None
    if not 1 <= out["segments"] <= 16:
        tally.error(f"cfg segments {out['segments']} outside 1..16")
        return None
    if not 0 <= out["in_shift"] <= 11 or out["window"] < 1 or out["dwells"] < 1:
        tally.error("cfg in_shift, window or dwells out of range")
        return None
    return out


def parse_rtl(path, tally):
    rtl = {"dwell": [], "fft": [], "cell": {}, "peak": {}, "noise": None, "capture": {}}
    for where, words in read_lines(path, tally):
        kind = words[0]
        if kind == "dwell" and len(words) == 6 and words[2] == "start" and words[4] == "ref":
            values = ints([words[1], words[3], words[5]], where, tally)
            if values:
                rtl["dwell"].append(values)
        elif kind == "fft":
            values = ints(words[1:], where, tally, 33)
            if values:
                rtl["fft"].append(values)
        elif kind == "cell":
            values = ints(words[1:], where, tally, 17)
            if values:
                if values[0] in rtl["cell"]:
                    tally.error(f"{where}: second cell line for offset {values[0]}")
                rtl["cell"][values[0]] = values[1:]
        elif kind in ("peak", "capture"):
            values = ints(words[1:], where, tally, 5)
            if values:
                rtl[kind][values[0]] = values[1:]
        elif kind == "noise":
            values = ints(words[1:], where, tally, 1)
            if values:
                rtl["noise"] = values[0]
        else:
            tally.error(f"{where}: unknown line '{' '.join(words[:3])}'")
    return rtl


def check_dwells(cfg, code_period, dwells, tally):
    window = cfg["window"]
    if len(dwells) != cfg["dwells"]:
        tally.error(f"{len(dwells)} dwell lines for a run of {cfg['dwells']} dwells")
    numbers = [d[0] for d in dwells]
    if numbers != list(range(len(dwells))):
        tally.error(f"dwell numbers {numbers[:8]} are not 0, 1, 2, ...")
    for previous, current in zip(dwells, dwells[1:]):
        step = current[1] - previous[1]
        if cfg["slip"] == 0:
            tally.count("dwell start", step == window,
                        f"dwell {current[0]} starts {step} samples after dwell {previous[0]}, expected {window}")
        else:
            tally.count("dwell start", abs(step - window) <= 1,
                        f"dwell {current[0]} starts {step} samples after dwell {previous[0]}, expected {window} +/- 1")
    if cfg["mode"] == "triggered":
        for d in dwells:
            tally.count("dwell ref", d[2] == 0, f"dwell {d[0]} ref {d[2]}, triggered mode expects 0")
    elif cfg["mode"] == "periodic" and cfg["slip"] == 0:
        for previous, current in zip(dwells, dwells[1:]):
            expect = (previous[2] + window // 2) % code_period
            tally.count("dwell ref", current[2] == expect,
                        f"dwell {current[0]} ref {current[2]}, expected {expect}")
    else:
        tally.notes.append(f"reference phases taken from acq_rtl.txt without a progression check "
                           f"(mode {cfg['mode']}, slip {cfg['slip']})")
    for d in dwells:
        tally.count("dwell ref range", 0 <= d[2] < code_period, f"dwell {d[0]} ref {d[2]} outside 0..P-1")


def check_fft(run, buffer, dwells, fft_lines, tally):
    if not fft_lines:
        tally.notes.append("no fft lines")
        return
    lines = np.array(fft_lines, dtype=np.int64)
    newest = lines[:, 0]
    got_re = lines[:, 1::2]
    got_im = lines[:, 2::2]
    matched = np.zeros(newest.size, dtype=bool)
    placed = np.zeros(newest.size, dtype=bool)
    first_miss = {}
    for number, start, ref_phase in dwells:
        inside = (newest >= start) & (newest < start + run.window)
        inside &= buffer.covered(newest, run.length)
        if not inside.any():
            continue
        x_re, x_im = run.dwell_fft(buffer, newest[inside], ref_phase)
        same = (x_re == got_re[inside]).all(axis=1) & (x_im == got_im[inside]).all(axis=1)
        rows = np.flatnonzero(inside)
        # A sample shared by two dwells after a slip may match either reference.
        matched[rows] |= same
        placed[rows] = True
        for row, ok, xr, xi in zip(rows, same, x_re, x_im):
            if not ok and row not in first_miss:
                first_miss[row] = (number, xr, xi)
    for row in np.flatnonzero(placed):
        detail = ""
        if not matched[row]:
            number, xr, xi = first_miss[row]
            bins = np.flatnonzero((xr != got_re[row]) | (xi != got_im[row]))
            k = bins[0]
            detail = (f"sample {newest[row]} (dwell {number}) bin {k}: rtl ({got_re[row, k]}, {got_im[row, k]}) "
                      f"model ({xr[k]}, {xi[k]}), {bins.size} bins differ")
        tally.count("fft", matched[row], detail)
    skipped = int((~placed).sum())
    if skipped:
        tally.notes.append(f"{skipped} fft lines not compared: their sample lies in no dwell "
                           f"or its filter window reaches samples not in acq_stim.txt")


def check_cells(cfg, run, buffer, dwells, rtl, verify, tally):
    window = cfg["window"]
    starts = [(start, ref) for _, start, ref in dwells]
    for start, _ in starts:
        newest = start + np.arange(window)
        if not buffer.covered(newest, run.length).all():
            tally.error(f"dwell at {start} needs samples not in acq_stim.txt")
            return
    cells = run.run(buffer, starts)

    # Final accumulator
    offsets = sorted(rtl["cell"])
    if offsets != list(range(window)):
        tally.error(f"cell lines cover {len(offsets)} offsets, expected 0..{window - 1}")
    for offset in offsets:
        if not 0 <= offset < window:
            continue
        got = np.array(rtl["cell"][offset])
        same = np.array_equal(got, cells[offset])
        detail = ""
        if not same:
            k = int(np.flatnonzero(got != cells[offset])[0])
            detail = f"offset {offset} bin {k}: rtl {got[k]} model {cells[offset, k]}"
        tally.count("cell", same, detail)

    # Noise sum
    if rtl["noise"] is None:
        tally.error("no noise line")
    else:
        expect = fixed.noise_sum(cells)
        tally.count("noise", rtl["noise"] == expect, f"rtl {rtl['noise']} model {expect}")

    # Peak list
    peaks = fixed.peak_list(cells, cfg["mode"] == "path")
    if sorted(rtl["peak"]) != list(range(fixed.PEAKS)):
        tally.error(f"peak lines for entries {sorted(rtl['peak'])}, expected 0..{fixed.PEAKS - 1}")
    wrong = 0
    for i in range(fixed.PEAKS):
        if i not in rtl["peak"]:
            continue
        valid, level, offset, bin_ = rtl["peak"][i]
        if i < len(peaks):
            expect = peaks[i]
            same = valid == 1 and (level, offset, bin_) == expect
            detail = f"entry {i}: rtl valid {valid} ({level}, {offset}, {bin_}) model valid 1 {expect}"
        else:
            same = valid == 0
            detail = f"entry {i}: rtl valid {valid}, model has only {len(peaks)} entries"
        wrong += not same
        tally.count("peak", same, detail)
    if wrong:
        greedy = fixed.peak_list_greedy(cells, cfg["mode"] == "path")
        rtl_list = [tuple(rtl["peak"][i][1:]) for i in sorted(rtl["peak"]) if rtl["peak"][i][0] == 1]
        if rtl_list == greedy:
            tally.notes.append("the RTL peak list equals the global-order suppression, not the streaming one")

    # Verify-mode capture
    for i, (valid, level, offset, bin_) in sorted(rtl["capture"].items()):
        if i not in verify:
            tally.error(f"capture {i} has no 'verify {i} <offset> <bin>' line in acq_stim.txt")
            continue
        expect, holders = fixed.verify_capture(cells, *verify[i])
        same = valid == 1 and level == expect and (offset, bin_) in holders
        tally.count("capture", same,
                    f"entry {i}: rtl valid {valid} ({level}, {offset}, {bin_}) model {expect} at {holders}")
    for i in sorted(set(verify) - set(rtl["capture"])):
        tally.error(f"verify location {i} has no capture line")


def main(argv):
    if len(argv) != 2:
        print("usage: check_acq.py <test folder>")
        return 2
    folder = Path(argv[1])
    tally = Tally()

    stim, code, samples, verify = parse_stim(folder / "acq_stim.txt", tally)
    cfg = parse_cfg(stim, tally) if (folder / "acq_stim.txt").is_file() else None
    rtl = parse_rtl(folder / "acq_rtl.txt", tally)
    if code is None:
        tally.error("acq_stim.txt has no code line")
    if not samples:
        tally.error("acq_stim.txt has no sample lines")

    if cfg and code is not None and samples and not tally.errors:
        if code.size != cfg["period"]:
            tally.error(f"code line has {code.size} chips for period {cfg['period']}")
        else:
            table = np.array(samples, dtype=np.int64)
            if np.any(np.diff(table[:, 0]) <= 0):
                tally.error("sample indices are not increasing")
            buffer = fixed.SampleBuffer.from_samples(table[:, 0], table[:, 1], table[:, 2], cfg["in_shift"])
            run = fixed.AcqRun(code, cfg["segments"], cfg["window"], cfg["mag_shift"], cfg["mode"] == "path")
            print(f"check_acq: M {run.length} N {cfg['window']} K {cfg['dwells']} mode {cfg['mode']} "
                  f"P {cfg['period']} in_shift {cfg['in_shift']} mag_shift {cfg['mag_shift']}, "
                  f"{len(samples)} samples {buffer.first}..{buffer.last}")
            check_dwells(cfg, cfg["period"], rtl["dwell"], tally)
            if rtl["dwell"] and not tally.errors:
                check_fft(run, buffer, rtl["dwell"], rtl["fft"], tally)
                check_cells(cfg, run, buffer, rtl["dwell"], rtl, verify, tally)

    for item, number in tally.compared.items():
        print(f"check_acq: compared {number} {item}")
    for note in tally.notes:
        print(f"check_acq: note: {note}")
    for text in tally.errors[:SHOW]:
        print(f"check_acq: ERROR {text}")
    for text in tally.mismatches[:SHOW]:
        print(f"check_acq: MISMATCH {text}")
    if len(tally.mismatches) > SHOW:
        print(f"check_acq: ... {len(tally.mismatches) - SHOW} more mismatches")
    ok = not tally.errors and not tally.mismatches and tally.total() > 0
    if tally.total() == 0:
        print("check_acq: nothing was compared")
    print(f"check_acq: {'PASS' if ok else 'FAIL'} ({tally.total()} compared, "
          f"{len(tally.mismatches)} mismatched, {len(tally.errors)} errors)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
