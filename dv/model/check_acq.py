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
            values = ints(words[1:], where, tally, 4)
            if values:
                verify.setdefault(values[0], {})[values[1]] = (values[2], values[3])
        else:
            tally.error(f"{where}: unknown line '{' '.join(words[:3])}'")
    return cfg, code, samples, verify


def parse_cfg(cfg, tally):
    if cfg is None:
        tally.error("acq_stim.txt has no cfg line")
        return None
    need = ("segments", "window", "in_shift", "mag_shift", "mode", "period", "dwells", "slip", "sf")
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
    try:
        out["whole"] = int(cfg.get("whole", "0"), 0)
    except ValueError as exc:
        tally.error(f"cfg: {exc}")
        return None
    if out["whole"] and (out["mode"] != "path" or out["dwells"] != 1):
        tally.error("cfg whole needs a path run of one dwell")
        return None
    if out["mode"] not in MODES:
        tally.error(f"cfg mode {out['mode']} is not one of {', '.join(MODES)}")
        return None
    if not 1 <= out["segments"] <= 16:
        tally.error(f"cfg segments {out['segments']} outside 1..16")
        return None
    if not 0 <= out["in_shift"] <= 11 or out["window"] < 1 or out["dwells"] < 1 or out["sf"] < 1:
        tally.error("cfg in_shift, window, dwells or sf out of range")
        return None
    return out


HOWS = {0: "idle", 1: "hold", 2: "advance", 3: "extra"}


def parse_rtl(path, tally):
    rtl = {"run": {}, "dwell": [], "fft": [], "cell": {}, "peak": {}, "noise": {}, "capture": {},
           "result": [], "shift": []}
    for where, words in read_lines(path, tally):
        kind = words[0]
        if kind == "run" and len(words) == 8 and words[2::2] == ["mode", "how", "dwells"]:
            values = ints([words[1], words[5], words[7]], where, tally)
            if values:
                if values[1] not in HOWS:
                    tally.error(f"{where}: unknown takeover {values[1]}")
                    continue
                rtl["run"][values[0]] = {"mode": words[3], "how": HOWS[values[1]], "dwells": values[2]}
        elif kind == "dwell" and len(words) == 7 and words[3] == "start" and words[5] == "ref":
            values = ints([words[1], words[2], words[4], words[6]], where, tally)
            if values:
                rtl["dwell"].append(values)
        elif kind == "shift":
            # Requantization shift of the filter input from this sample index on
            values = ints(words[1:], where, tally, 2)
            if values:
                rtl["shift"].append(values)
        elif kind == "fft":
            values = ints(words[1:], where, tally, 33)
            if values:
                rtl["fft"].append(values)
        elif kind == "result":
            values = ints([words[1], words[3]], where, tally) if len(words) == 4 else None
            if values:
                rtl["result"].append(values)
            elif len(words) != 4:
                tally.error(f"{where}: result line needs 'result <k> run <r>'")
        elif kind == "cell":
            values = ints(words[1:], where, tally, 18)
            if values:
                cells = rtl["cell"].setdefault(values[0], {})
                if values[1] in cells:
                    tally.error(f"{where}: second cell line for run {values[0]} offset {values[1]}")
                cells[values[1]] = values[2:]
        elif kind in ("peak", "capture"):
            values = ints(words[1:], where, tally, 6)
            if values:
                rtl[kind].setdefault(values[0], {})[values[1]] = values[2:]
        elif kind == "noise":
            values = ints(words[1:], where, tally, 2)
            if values:
                rtl["noise"][values[0]] = values[1]
        else:
            tally.error(f"{where}: unknown line '{' '.join(words[:3])}'")
    return rtl


def check_shifts(cfg, rtl, tally):
    """Requantization shift of every stretch of samples, and the path shift once a path run ran."""
    path_shift = fixed.path_in_shift(cfg["in_shift"], bool(cfg["whole"]))
    allowed = {cfg["in_shift"], path_shift}
    for index, value in rtl["shift"]:
        tally.count("shifts", value in allowed,
                    f"shift {value} from sample {index}, expected one of {sorted(allowed)}")
    path_runs = any(info["mode"] == "ACQ_RUN_PATH" for info in rtl["run"].values())
    if path_runs:
        seen = [value for _, value in rtl["shift"]]
        tally.count("path shifts", path_shift in seen,
                    f"path runs without shift {path_shift} (in_shift {cfg['in_shift']}, "
                    f"whole {cfg['whole']}), recorded {seen}")


def check_dwells(cfg, run, rtl, tally):
    """Spacing and reference of every dwell, within a run and across a takeover."""
    window = cfg["window"]
    period = cfg["period"]
    dwells = rtl["dwell"]
    runs = rtl["run"]
    step_chips = window // 2
    spacing = window
    if cfg["mode"] == "path":
        step_chips = fixed.path_anchor_step(cfg["sf"], window, run.length)
        spacing = 2 * step_chips
    elif cfg["mode"] == "triggered":
        step_chips = 0
    counts = {}
    for number, dwell in enumerate(dwells):
        r, d, start, ref = dwell
        if r not in runs:
            tally.error(f"dwell of run {r}, which has no run line")
            return
        tally.count("dwell ref range", 0 <= ref < period, f"run {r} dwell {d} ref {ref} outside 0..P-1")
        expect_d = counts.get(r, 0)
        counts[r] = expect_d + 1
        tally.count("dwell number", d == expect_d, f"run {r} dwell {d}, expected {expect_d}")
        how = runs[r]["how"]
        if number == 0 or (d == 0 and how == "idle"):
            continue
        _, _, previous_start, previous_ref = dwells[number - 1]
        if d == 0 and cfg["mode"] == "periodic":
            expect_ref = fixed.takeover_reference(previous_ref, how, window, period)
        else:
            expect_ref = (previous_ref + step_chips) % period
        tally.count("dwell ref", ref == expect_ref,
                    f"run {r} dwell {d} ref {ref} after {previous_ref} ({how}), expected {expect_ref}")
        step = start - previous_start
        tolerance = 0 if cfg["slip"] == 0 else 1
        tally.count("dwell start", abs(step - spacing) <= tolerance,
                    f"run {r} dwell {d} starts {step} samples after the dwell before, expected {spacing}"
                    + (" +/- 1" if tolerance else ""))
    for r, info in runs.items():
        seen = counts.get(r, 0)
        if seen > info["dwells"]:
            tally.error(f"run {r} has {seen} dwells for a command of {info['dwells']}")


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
    for r, number, start, ref_phase in dwells:
        inside = (newest >= start) & (newest < start + run.window)
        inside &= buffer.covered(newest, run.length)
        if not inside.any():
            continue
        x_re, x_im = run.dwell_fft(buffer, newest[inside], ref_phase, number)
        same = (x_re == got_re[inside]).all(axis=1) & (x_im == got_im[inside]).all(axis=1)
        rows = np.flatnonzero(inside)
        # A sample shared by two dwells after a slip may match either reference.
        matched[rows] |= same
        placed[rows] = True
        for row, ok, xr, xi in zip(rows, same, x_re, x_im):
            if not ok and row not in first_miss:
                first_miss[row] = (r, number, xr, xi)
    for row in np.flatnonzero(placed):
        detail = ""
        if not matched[row]:
            r, number, xr, xi = first_miss[row]
            bins = np.flatnonzero((xr != got_re[row]) | (xi != got_im[row]))
            k = bins[0]
            detail = (f"sample {newest[row]} (run {r} dwell {number}) bin {k}: rtl ({got_re[row, k]}, "
                      f"{got_im[row, k]}) model ({xr[k]}, {xi[k]}), {bins.size} bins differ")
        tally.count("fft", matched[row], detail)
    skipped = int((~placed).sum())
    if skipped:
        tally.notes.append(f"{skipped} fft lines not compared: their sample lies in no dwell "
                           f"or its filter window reaches samples not in acq_stim.txt")


def check_run_cells(cfg, run, buffer, r, dwells, rtl, verify, tally):
    window = cfg["window"]
    starts = [(start, ref) for _, _, start, ref in dwells]
    for start, _ in starts:
        newest = start + np.arange(window)
        if not buffer.covered(newest, run.length).all():
            tally.error(f"run {r}: dwell at {start} needs samples not in acq_stim.txt")
            return
    cells = run.run(buffer, starts)
    got_cells = rtl["cell"].get(r, {})

    # Final accumulator
    offsets = sorted(got_cells)
    if offsets != list(range(window)):
        tally.error(f"run {r}: cell lines cover {len(offsets)} offsets, expected 0..{window - 1}")
    for offset in offsets:
        if not 0 <= offset < window:
            continue
        got = np.array(got_cells[offset])
        same = np.array_equal(got, cells[offset])
        detail = ""
        if not same:
            k = int(np.flatnonzero(got != cells[offset])[0])
            detail = f"run {r} offset {offset} bin {k}: rtl {got[k]} model {cells[offset, k]}"
        tally.count("cell", same, detail)

    # Noise sum
    if r not in rtl["noise"]:
        tally.error(f"run {r}: no noise line")
    else:
        expect = fixed.noise_sum(run.list_cells(cells))
        tally.count("noise", rtl["noise"][r] == expect, f"run {r}: rtl {rtl['noise'][r]} model {expect}")

    # Peak list
    path_mode = cfg["mode"] == "path"
    peaks = fixed.peak_list(run.list_cells(cells), path_mode)
    got_peaks = rtl["peak"].get(r, {})
    if sorted(got_peaks) != list(range(fixed.PEAKS)):
        tally.error(f"run {r}: peak lines for entries {sorted(got_peaks)}, expected 0..{fixed.PEAKS - 1}")
    wrong = 0
    for i in range(fixed.PEAKS):
        if i not in got_peaks:
            continue
        valid, level, offset, bin_ = got_peaks[i]
        if i < len(peaks):
            expect = peaks[i]
            same = valid == 1 and (level, offset, bin_) == expect
            detail = f"run {r} entry {i}: rtl valid {valid} ({level}, {offset}, {bin_}) model valid 1 {expect}"
        else:
            same = valid == 0
            detail = f"run {r} entry {i}: rtl valid {valid}, model has only {len(peaks)} entries"
        wrong += not same
        tally.count("peak", same, detail)
    if wrong:
        greedy = fixed.peak_list_greedy(run.list_cells(cells), path_mode)
        rtl_list = [tuple(got_peaks[i][1:]) for i in sorted(got_peaks) if got_peaks[i][0] == 1]
        if rtl_list == greedy:
            tally.notes.append("the RTL peak list equals the global-order suppression, not the streaming one")

    # Verify-mode capture
    got_captures = rtl["capture"].get(r, {})
    wanted = verify.get(r, {})
    for i, (valid, level, offset, bin_) in sorted(got_captures.items()):
        if i not in wanted:
            tally.error(f"run {r}: capture {i} has no 'verify {r} {i} <offset> <bin>' line in acq_stim.txt")
            continue
        expect, holders = fixed.verify_capture(cells, *wanted[i])
        same = valid == 1 and level == expect and (offset, bin_) in holders
        tally.count("capture", same,
                    f"run {r} entry {i}: rtl valid {valid} ({level}, {offset}, {bin_}) model {expect} at {holders}")
    for i in sorted(set(wanted) - set(got_captures)):
        tally.error(f"run {r}: verify location {i} has no capture line")


def check_results(cfg, run, buffer, rtl, verify, tally):
    if not rtl["result"]:
        tally.error("no result lines")
        return
    for k, r in rtl["result"]:
        info = rtl["run"].get(r)
        if info is None:
            tally.error(f"result {k} of run {r}, which has no run line")
            continue
        dwells = [d for d in rtl["dwell"] if d[0] == r]
        if len(dwells) != info["dwells"]:
            tally.error(f"result {k}: run {r} has {len(dwells)} dwells for a command of {info['dwells']}")
            continue
        check_run_cells(cfg, run, buffer, r, dwells, rtl, verify, tally)
    for r in set(rtl["cell"]) - {r for _, r in rtl["result"]}:
        tally.error(f"cell lines of run {r} without a result line")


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
            shifts = np.full(table.shape[0], cfg["in_shift"], dtype=np.int64)
            for index, value in sorted(rtl["shift"]):
                shifts[table[:, 0] >= index] = value
            buffer = fixed.SampleBuffer.from_samples(table[:, 0], table[:, 1], table[:, 2], shifts)
            run = fixed.AcqRun(code, cfg["segments"], cfg["window"], cfg["mag_shift"], cfg["mode"] == "path",
                               cfg["sf"], whole=bool(cfg["whole"]))
            print(f"check_acq: M {run.length} N {cfg['window']} K {cfg['dwells']} mode {cfg['mode']}"
                  f"{' whole' if cfg['whole'] else ''} "
                  f"P {cfg['period']} SF {cfg['sf']} in_shift {cfg['in_shift']} mag_shift {cfg['mag_shift']}, "
                  f"{len(samples)} samples {buffer.first}..{buffer.last}, {len(rtl['run'])} runs, "
                  f"{len(rtl['result'])} results")
            check_shifts(cfg, rtl, tally)
            check_dwells(cfg, run, rtl, tally)
            if rtl["dwell"] and not tally.errors:
                check_fft(run, buffer, rtl["dwell"], rtl["fft"], tally)
                check_results(cfg, run, buffer, rtl, verify, tally)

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
