#!/usr/bin/env python3
"""Constrained-random regression of tb_top over many seeds (make regress).

    python3 dv/top/regress.py [--seeds N] [--first S] [-j J]

Builds tb_top into build/regress/ with the flags of dv/run_tests.py, runs
+test=random for seeds S to S+N-1 (the test named top_random_s<seed>), and
prints one line per seed and a summary. Seeds named in dv/known_failing.list
are reported as known failing. Exits 1 on any other failure.
"""

from __future__ import annotations

import argparse
import concurrent.futures as cf
import os
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
os.environ.setdefault("SNF_BUILD", str(ROOT / "build" / "regress"))
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402


def first_line(path: Path, prefix: str) -> str:
    try:
        for line in path.read_text(errors="replace").splitlines():
            if line.startswith(prefix):
                return line
    except OSError:
        pass
    return ""


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--seeds", type=int, default=200, help="number of seeds (default 200)")
    ap.add_argument("--first", type=int, default=1, help="first seed (default 1)")
    ap.add_argument("-j", type=int, default=3, help="seeds run in parallel (default 3)")
    ap.add_argument("--no-build", action="store_true",
                    help="run the tb_top already built in the build folder")
    args = ap.parse_args()

    known, errors = run_tests.parse_known_failing(run_tests.KNOWN_FAILING_LIST)
    for e in errors:
        print(f"[regress] {e}")
    filelist, why = run_tests.find_filelist("tb_top")
    if filelist is None:
        print(f"[regress] FAILED: {why}")
        return 1

    # Build once
    if args.no_build:
        if not (run_tests.SIM_DIR / "tb_top" / "Vtb_top").is_file():
            print(f"[regress] FAILED: no tb_top in {run_tests.rel(run_tests.SIM_DIR)}")
            return 1
    else:
        print(f"[regress] building tb_top into {run_tests.rel(run_tests.SIM_DIR)}", flush=True)
        built = run_tests.build("tb_top", filelist, max(1, args.j))
        if not built.ok:
            print(f"[regress] FAILED: build: {built.reason}", *(built.detail or []), sep="\n")
            return 1
        print(f"[regress] built in {built.seconds:.0f} s", flush=True)

    seeds = range(args.first, args.first + args.seeds)
    # Replay every burst's boundary bank and check the thresholds against the model, as the seeds
    # of make test do
    replay = "python3 dv/model/check_stamp_replay.py {dir} && python3 dv/model/check_thresh.py {dir}"
    tests = [run_tests.Test(f"top_random_s{s}", "tb_top", s, ["+test=random", "+bank_dump=1"], "",
                            replay, "regress")
             for s in seeds]
    run_tests.TEST_DIR.mkdir(parents=True, exist_ok=True)
    passed, failed, known_failed = [], [], []
    start = time.monotonic()

    # Run the seeds and report each as it ends
    with cf.ThreadPoolExecutor(max(1, args.j)) as pool:
        futures = {pool.submit(run_tests.guarded, run_tests.run_test, t): t for t in tests}
        for fut in cf.as_completed(futures):
            t = futures[fut]
            r = fut.result()
            log = run_tests.TEST_DIR / t.name / "sim.log"
            if r.ok:
                passed.append(t.name)
                tag = "FIXED" if t.name in known else "pass"
                print(f"[{tag}] {t.name} ({r.seconds:.1f} s)", flush=True)
                continue
            reason = first_line(log, "TEST FAILED") or r.reason
            if t.name in known:
                known_failed.append(t.name)
                print(f"[known] {t.name}: {reason}", flush=True)
            else:
                failed.append(t.name)
                print(f"[FAIL] {t.name}: {reason} ({run_tests.rel(log)})", flush=True)

    minutes = (time.monotonic() - start) / 60.0
    print(f"[regress] {len(tests)} seeds in {minutes:.1f} min: {len(passed)} passed, "
          f"{len(known_failed)} known failing, {len(failed)} failed")
    if failed:
        print("[regress] failing seeds: " + " ".join(sorted(failed, key=lambda n: int(n.rsplit('_s', 1)[1]))))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
