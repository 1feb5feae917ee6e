#!/usr/bin/env python3
# Boundary bank replay: bank.txt of a tb_top test against the model

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from check_fine import check_bank  # noqa: E402

SHOW = 10


def main(argv):
    if len(argv) != 2:
        print("usage: check_stamp_replay.py <test folder>")
        return 2
    folder = Path(argv[1])
    print(f"check_stamp_replay: replaying {folder / 'bank.txt'}")
    errors = check_bank(folder, require_sum=False)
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
