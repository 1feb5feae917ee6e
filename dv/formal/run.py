#!/usr/bin/env python3
"""Sunfish-DSSS formal proofs: runs every SymbiYosys job in dv/formal/.

    python3 dv/formal/run.py [-j N] [JOB ...]

Each job prints PASS or FAIL. Anything but a pass (a failed assertion, an
error, a timeout or an undecided proof) fails the run.
"""

from __future__ import annotations

import argparse
import concurrent.futures as cf
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
JOB_TIMEOUT_S = 540

# Job, what it shows
JOBS = [
    ("snf_out_axis", "stream buffer: no word lost, duplicated or reordered; word held under backpressure"),
    ("snf_out", "FIFO at FIFO_DEPTH 16: no unread word overwritten, reads in order, report room kept, "
                "word held, a closed word read within 6 cycles while TREADY is high"),
    ("snf_out_data", "FIFO at FIFO_DEPTH 16: every data byte from symbol to stream once, in order and "
                     "unchanged, before its frame ends"),
    ("snf_regs", "shadow set frozen while pending, active set only after an apply, PREADY low in reset, "
                 "one wait state on reads, PSLVERR and read data only with PREADY"),
    ("snf_code_jump", "jump busy for at most 99 cycles"),
    ("snf_acq_accum", "at most one access per accumulator bank per cycle, any step timing"),
]

DONE_RE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
FAILED_RE = re.compile(r"summary:\s+failed assertion (\S+) at (\S+)(?: step (\d+))?")
_print_lock = threading.Lock()


def say(line: str) -> None:
    with _print_lock:
        print(line, flush=True)


def option(sby: Path, name: str) -> str:
    for line in sby.read_text().splitlines():
        parts = line.split()
        if len(parts) >= 2 and parts[0] == name:
            return " ".join(parts[1:])
    return "?"


def method(sby: Path) -> str:
    """How the job decides, as the documents state it."""
    mode, depth = option(sby, "mode"), option(sby, "depth")
    if mode == "prove" and option(sby, "abc") == "pdr":
        return "unbounded proof, PDR"
    if mode == "prove":
        return f"k-induction, depth {depth}"
    if mode == "bmc":
        return f"bounded, depth {depth}"
    raise SystemExit(f"formal: {sby.name}: mode '{mode}' is not handled")


def write_small_package() -> None:
    """The snf_out jobs read the package with a 16-word FIFO."""
    text = (ROOT / "rtl" / "snf_pkg.sv").read_text()
    small, count = re.subn(r"localparam int FIFO_DEPTH = \d+;",
                           "localparam int FIFO_DEPTH = 16;", text)
    if count != 1:
        raise SystemExit("formal: FIFO_DEPTH not found in rtl/snf_pkg.sv")
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "snf_pkg_fifo16.sv").write_text(small)


def run_job(name: str) -> tuple[bool, str, list[str]]:
    sby = FORMAL / f"{name}.sby"
    workdir = BUILD / name
    shutil.rmtree(workdir, ignore_errors=True)
    log = BUILD / f"{name}.log"
    how = method(sby)
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            rc = subprocess.run(["sby", "-f", sby.name, "-d", str(workdir)], cwd=FORMAL,
                                stdout=out, stderr=subprocess.STDOUT,
                                timeout=JOB_TIMEOUT_S).returncode
        except subprocess.TimeoutExpired:
            return False, f"FAIL, timeout after {JOB_TIMEOUT_S} s ({how})", []
        except FileNotFoundError:
            return False, "FAIL, sby not found on PATH", []
    secs = time.monotonic() - start
    text = log.read_text(errors="replace")
    done = DONE_RE.findall(text)
    failed = sorted({f"{m[0]} at {m[1]}" + (f", step {m[2]}" if m[2] else "")
                     for m in FAILED_RE.findall(text)})
    status = done[-1][0] if done else "ERROR"
    ok = status == "PASS" and rc == 0
    if ok:
        verdict = "PASS"
    elif status == "UNKNOWN":
        verdict = "FAIL, undecided (no counterexample in the base case, induction not closed)"
    else:
        verdict = f"FAIL, sby {status}"
    return ok, f"{verdict} ({how}, {secs:.0f} s, log {log.relative_to(ROOT)})", failed


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-j", type=int, default=4, metavar="N", help="jobs at a time (default 4)")
    ap.add_argument("jobs", nargs="*", help="jobs to run (default: all)")
    args = ap.parse_args()

    known = dict(JOBS)
    names = args.jobs or [name for name, _ in JOBS]
    unknown = [n for n in names if n not in known]
    if unknown:
        say(f"[formal] unknown job(s): {' '.join(unknown)}")
        return 1
    if shutil.which("sby") is None:
        say("[formal] FAIL: sby not found on PATH")
        return 1
    write_small_package()

    # Run the jobs
    results: dict[str, tuple[bool, str, list[str]]] = {}
    with cf.ThreadPoolExecutor(max(1, args.j)) as pool:
        futures = {pool.submit(run_job, n): n for n in names}
        for name in names:
            say(f"[formal] {name}: {known[name]} ...")
        for fut in cf.as_completed(futures):
            name = futures[fut]
            try:
                results[name] = fut.result()
            except Exception as exc:  # noqa: BLE001
                results[name] = (False, f"FAIL, runner error {type(exc).__name__}: {exc}", [])
            ok, detail, failed = results[name]
            say(f"[formal] {name}: {detail}")
            for item in failed:
                say(f"    failed assertion {item}")

    # Summary
    bad = [n for n in names if not results[n][0]]
    say(f"[formal] {len(names) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
