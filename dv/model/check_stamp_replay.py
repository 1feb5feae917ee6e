#!/usr/bin/env python3
# Boundary bank replay: bank.txt of a tb_top test against the model

import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from check_fine import check_bank  # noqa: E402

SHOW = 10


def no_handoff(folder):
    """True when sim.log shows that the channel handed off no burst and reported none."""
    log = folder / "sim.log"
    if not log.is_file():
        return False
    text = log.read_text()
    reports = re.search(r"scoreboard: (\d+) reports,", text)
    return (reports is not None and int(reports.group(1)) == 0 and
            re.search(r"hand-off \d+: finger 0 starts", text) is None)


def check_moved_exact(folder):
    """Every matched report on the true chip, and at least one frame move of the bank."""
    errors = []
    log = folder / "sim.log"
    if not log.is_file():
        return [f"{log.name} not found"]
    phases = [int(v) for v in re.findall(r"boundary K .* code phase (-?\d+) chips off", log.read_text())]
    moves = re.findall(r"^command \d+ (-?\d+)$", (folder / "bank.txt").read_text(), re.M)
    print(f"check_stamp_replay: {len(phases)} report(s), code phase off by {phases}, "
          f"bank moves {moves}")
    if not phases:
        errors.append("no matched report in sim.log")
    errors += [f"report {n}: code phase {v} chips off" for n, v in enumerate(phases) if v != 0]
    if not any(int(m) != 0 for m in moves):
        errors.append("the bank moved no boundary, so the test shows nothing")
    return errors


def main(argv):
    if len(argv) not in (2, 3) or (len(argv) == 3 and argv[2] != "--moved-exact"):
        print("usage: check_stamp_replay.py <test folder> [--moved-exact]")
        return 2
    folder = Path(argv[1])
    print(f"check_stamp_replay: replaying {folder / 'bank.txt'}")
    errors = check_bank(folder, require_sum=False)
    if errors == ["no config line in bank.txt"] and no_handoff(folder):
        print("check_stamp_replay: no hand-off and no report in sim.log, so no burst to replay")
        return 0
    if len(argv) == 3 and not errors:
        errors = check_moved_exact(folder)
    for e in errors[:SHOW]:
        print(f"check_stamp_replay: ERROR {e}")
    if len(errors) > SHOW:
        print(f"check_stamp_replay: ... {len(errors) - SHOW} more")
    if errors:
        print("check_stamp_replay: FAIL")
        return 1
    print("check_stamp_replay: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
