#!/usr/bin/env python3
# Level thresholds of a random tb_top seed against the model of overlapping dwells

import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import floating  # noqa: E402

SIZE = re.compile(r"^random: M (\d+) N (\d+) L (\d+) K")
LEVELS = re.compile(r"^random: thresholds for (\S+) per cell")
LEVEL = re.compile(r"level (\d+) K (\d+) T 0x([0-9a-fA-F]+)")


def main(argv):
    if len(argv) != 2:
        print("usage: check_thresh.py <test folder>")
        return 2
    log = Path(argv[1]) / "sim.log"
    print(f"check_thresh: reading {log}")
    if not log.is_file():
        print("check_thresh: FAIL, no sim.log")
        return 1
    size = None
    levels = None
    for line in log.read_text(errors="replace").splitlines():
        if size is None and SIZE.match(line):
            size = SIZE.match(line)
        if levels is None and LEVELS.match(line):
            levels = line
    if size is None or levels is None:
        print("check_thresh: FAIL, the random: lines with the sizes and the thresholds are missing")
        return 1
    length, window, count = (int(x) for x in size.groups())
    pfa = float(LEVELS.match(levels).group(1))
    found = LEVEL.findall(levels)
    if len(found) != count:
        print(f"check_thresh: FAIL, {len(found)} thresholds for L = {count}")
        return 1

    # Compare every level with the model
    errors = 0
    for level, dwells, value in found:
        expected = floating.acq_round_threshold_register(int(dwells), pfa, length // 64, window)
        written = int(value, 16)
        verdict = "ok" if written == expected else "MISMATCH"
        print(f"check_thresh: level {level}, M {length} N {window} K {dwells}: "
              f"written 0x{written:04x}, model 0x{expected:04x} {verdict}")
        errors += written != expected
    if errors:
        print("check_thresh: FAIL")
        return 1
    print("check_thresh: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
