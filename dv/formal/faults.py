#!/usr/bin/env python3
"""Sunfish-DSSS formal fault check: each job must decide a planted fault.

    python3 dv/formal/faults.py [-j N] [FAULT ...]

The faults below are deliberate test bugs. Each is applied to a copy of the
job's sources under build/formal/faults/, never to rtl/. A fault counts as
found only when SymbiYosys returns FAIL with a counterexample trace. A pass,
an undecided proof, an error or a timeout is a miss, and fails the run.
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
BUILD = ROOT / "build" / "formal" / "faults"
FAULT_TIMEOUT_S = 900

sys.path.insert(0, str(FORMAL))
import run  # noqa: E402  pylint: disable=wrong-import-position

# Fault, job, file, text, replacement, effect
FAULTS = [
    ("F1", "snf_code_jump", "snf_code_jump.sv",
     "done_count_r    <= work_cfg_r + COUNT_W'(2);",
     "done_count_r    <= work_cfg_r + COUNT_W'(9);",
     "jump ends 7 cycles late, past the 99-cycle bound"),
    ("F2", "snf_out_axis", "snf_out_axis.sv",
     "        skid_nxt = i_valid ? incoming : '0;\n",
     "        skid_nxt = '0;\n",
     "word arriving while the skid entry moves to the head is lost"),
    ("F3", "snf_regs", "snf_regs.sv",
     "end else if (i_pwrite && kind == KIND_SHADOW && pending_r) begin",
     "end else if (i_pwrite && kind == KIND_SHADOW && 1'b0) begin",
     "shadow write accepted while an update is pending"),
    ("F4", "snf_regs", "snf_regs.sv",
     "      if (pending_r && boundary && !cancel) begin",
     "      if (pending_r && !cancel) begin",
     "active set loaded without a dwell boundary"),
    ("F5", "snf_out_data", "snf_out_write.sv",
     "if (i_soft.pair && FILL_W'(k) == pos_r + 1'b1) word_nxt[8*k+:8] = 8'(i_soft.soft1);",
     "if (i_soft.pair && FILL_W'(k) == pos_r + 1'b1) word_nxt[8*k+:8] = 8'(i_soft.soft0);",
     "second value of a DQPSK pair replaced by the first"),
    ("F6", "snf_out_data", "snf_out_read.sv",
     "fill_keep[k] = (FILL_W'(k) <= i_desc_fill);",
     "fill_keep[k] = (FILL_W'(k) < i_desc_fill);",
     "last data byte of a burst dropped from TKEEP"),
    ("F7", "snf_out_data", "snf_out_read.sv",
     "assign available = (read_ptr_r != i_commit);",
     "assign available = (read_ptr_r + 1'b1 != i_commit);",
     "closed-word check off by one, so an open word is read"),
    ("F8", "snf_out", "snf_out_read.sv",
     "assign o_raddr    = read_ptr_r[ADDR_W-1:0];",
     "assign o_raddr    = i_commit[ADDR_W-1:0];",
     "FIFO read at the commit pointer instead of the read pointer"),
    ("F9", "snf_acq_accum", "snf_acq_accum.sv",
     "  assign read_bank = i_offset[BANK_W-1:0];\n",
     "  assign read_bank = i_offset[BANK_W-1:0] + BANK_W'(5);\n",
     "read lands in the bank being written"),
    ("F10", "snf_out", "snf_out_read.sv",
     "assign fetch = room && (!need_ram || available);",
     "assign fetch = room && (!need_ram || available) && i_desc_valid;",
     "reads wait for the burst's descriptor, so closed words stall"),
    ("F11", "snf_regs", "snf_regs.sv",
     "  assign o_pready = i_rst_n && (i_pwrite || read_ready_r);",
     "  assign o_pready = i_rst_n;",
     "read answered with no wait state"),
    ("F12", "snf_regs", "snf_regs.sv",
     "  assign o_prdata = read_data_r;",
     "  assign o_prdata = read_access ? read_value : read_data_r;",
     "read data driven in the wait cycle"),
]

FAILED_RE = re.compile(r"summary:\s+failed assertion (\S+) at \S+ step (\d+)")
_print_lock = threading.Lock()


def say(line: str) -> None:
    with _print_lock:
        print(line, flush=True)


def plant(fault: tuple) -> Path:
    """Copy the job's sources, apply the fault and write the job file."""
    name, job, target, text, replacement, _ = fault
    work = BUILD / name
    shutil.rmtree(work, ignore_errors=True)
    (work / "src").mkdir(parents=True)

    lines = (FORMAL / f"{job}.sby").read_text().splitlines()
    out = []
    section = None
    planted = False
    for line in lines:
        if line.startswith("["):
            section = line.strip()
            out.append(line)
            continue
        parts = line.split()
        if section != "[files]" or not parts:
            out.append(line)
            continue
        dest, source = (parts[0], parts[1]) if len(parts) == 2 else (Path(parts[0]).name, parts[0])
        source_path = (FORMAL / source).resolve()
        if not source_path.exists():
            raise RuntimeError(f"{job}.sby lists {source}, which does not exist (run make formal first)")
        copy = work / "src" / dest
        body = source_path.read_text()
        if dest == target:
            if body.count(text) != 1:
                raise RuntimeError(f"{target}: the faulted text is not found exactly once")
            body = body.replace(text, replacement)
            planted = True
        copy.write_text(body)
        out.append(f"{dest} {copy}")
    if not planted:
        raise RuntimeError(f"{job}.sby does not read {target}")
    sby = work / f"{job}.sby"
    sby.write_text("\n".join(out) + "\n")
    return sby


def check(fault: tuple) -> tuple[bool, str]:
    name, job = fault[0], fault[1]
    sby = plant(fault)
    log = BUILD / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            subprocess.run(["sby", "-f", str(sby), "-d", str(BUILD / name / "run")],
                           cwd=sby.parent, stdout=out, stderr=subprocess.STDOUT,
                           timeout=FAULT_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return False, f"MISSED, timeout after {FAULT_TIMEOUT_S} s"
    secs = time.monotonic() - start
    text = log.read_text(errors="replace")
    done = run.DONE_RE.findall(text)
    status = done[-1][0] if done else "ERROR"
    failed = FAILED_RE.findall(text)
    if status == "FAIL" and failed:
        where = ", ".join(sorted({f"{a.split('.')[-1]} at step {s}" for a, s in failed}))
        return True, f"found ({where}, {secs:.0f} s)"
    return False, f"MISSED, sby {status} ({secs:.0f} s, log {log.relative_to(ROOT)})"


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-j", type=int, default=2, metavar="N", help="faults at a time (default 2)")
    ap.add_argument("faults", nargs="*", help="faults to run (default: all)")
    args = ap.parse_args()

    known = {f[0]: f for f in FAULTS}
    names = args.faults or list(known)
    unknown = [n for n in names if n not in known]
    if unknown:
        say(f"[faults] unknown fault(s): {' '.join(unknown)}")
        return 1
    if shutil.which("sby") is None:
        say("[faults] FAIL: sby not found on PATH")
        return 1
    run.write_small_package()

    # Run the faults
    results: dict[str, tuple[bool, str]] = {}
    with cf.ThreadPoolExecutor(max(1, args.j)) as pool:
        futures = {pool.submit(check, known[n]): n for n in names}
        for name in names:
            fault = known[name]
            say(f"[faults] {name} in {fault[1]} ({fault[2]}): {fault[5]} ...")
        for fut in cf.as_completed(futures):
            name = futures[fut]
            try:
                results[name] = fut.result()
            except Exception as exc:  # noqa: BLE001
                results[name] = (False, f"MISSED, runner error {type(exc).__name__}: {exc}")
            say(f"[faults] {name}: {results[name][1]}")

    # Summary
    missed = [n for n in names if not results[n][0]]
    say(f"[faults] {len(names) - len(missed)} found, {len(missed)} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
