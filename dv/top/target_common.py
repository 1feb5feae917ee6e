# Shared steps of the target runs

import concurrent.futures as futures
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
                   "-Wno-fatal", "-O2"]
SUMMARY = re.compile(r"scoreboard: (\d+) reports, (\d+) complete, (\d+) truncated, (\d+) UW misses, "
                     r"(\d+) lost, (\d+) false alarms, (\d+) bit errors in (\d+) bits, (\d+) erased bits, "
                     r"(\d+) undelivered bits")
MATCHED = re.compile(r"burst seq \d+: burst (\d+) path \d+, status (\d+)")
BOUNDARY = re.compile(r"burst seq \d+: boundary K (\S+) rho (\S+) K rho (\S+), bound (-?\d+) chips, "
                      r"code phase (-?\d+) chips off, stamp (\S+) samples off, (\d) fingers"
                      r"(?:, named chips (\S+) samples apart)?")
BURSTS = re.compile(r"\] (\d+) bursts over (\d+) samples")
NOISE = re.compile(r"noise: (\d+) search rounds, (\d+) cells, (\d+) level-1 crossings")
ASSERTION = re.compile(r"^.*Assertion failed.*$", re.M)

# Parallel simulations and compile jobs on the shared machine
DEFAULT_JOBS = 3
BUILD_JOBS = 4


def commit():
    """Commit of the tree being measured, marked when it has uncommitted changes."""
    head = subprocess.run(["git", "rev-parse", "--short=12", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip() or "unknown"
    dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    return head + (" with uncommitted changes" if dirty else "")


def build(folder):
    """Build tb_top into folder and return the binary."""
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "Vtb_top"
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", "tb_top", "-f", "dv/top/tb_top.f",
               "-j", str(BUILD_JOBS), "--Mdir", str(folder)]
    print("build:", shlex.join(command), flush=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not binary.is_file():
        print(result.stdout[-3000:], result.stderr[-3000:])
        raise SystemExit("build failed: the target cannot be measured")
    return binary


def run_one(binary, folder, seed, plusargs, reuse=False):
    # Take a finished run of the same command from an earlier, interrupted measurement
    log = folder / "sim.log"
    if reuse and log.is_file() and (folder / "command.txt").is_file():
        if (folder / "command.txt").read_text() == " ".join(plusargs):
            old = parse(log.read_text(), 0)
            if old["ok"] or old["assertion"]:
                return old
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "command.txt").write_text(" ".join(plusargs))
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+seed={seed}",
               f"+dir={folder}/", *plusargs]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (folder / "sim.log").write_text(result.stdout + result.stderr)
    return parse(result.stdout, result.returncode)


def parse(text, returncode):
    summary = SUMMARY.search(text)
    bursts = BURSTS.search(text)
    noise = NOISE.search(text)
    status = {int(b): int(s) for b, s in MATCHED.findall(text)}
    boundaries = [{"k": float(k), "rho": float(r), "k_rho": float(x), "bound": int(b), "phase": int(p),
                   "stamp": float(t), "fingers": int(f), "apart": float(a) if a else None}
                  for k, r, x, b, p, t, f, a in BOUNDARY.findall(text)]
    out = {"ok": (summary is not None or noise is not None) and bursts is not None,
           "returncode": returncode, "passed": "TEST PASSED" in text, "matched": set(status),
           "status": status, "boundaries": boundaries}
    assertion = ASSERTION.search(text)
    out["assertion"] = assertion.group(0).strip() if assertion else ""
    if summary:
        fields = [int(v) for v in summary.groups()]
        keys = ("reports", "complete", "truncated", "uw_misses", "lost", "false_alarms", "wrong_bits",
                "delivered_bits", "erased_bits", "undelivered_bits")
        out.update(dict(zip(keys, fields)))

        # Score every bit of an erased symbol, and every carried bit that no report delivered, as an
        # error, because neither carries a decision
        out["errors"] = out["wrong_bits"] + out["erased_bits"] + out["undelivered_bits"]
        out["bits"] = out["delivered_bits"] + out["undelivered_bits"]
    if noise:
        out.update(dict(zip(("rounds", "cells", "crossings"), (int(v) for v in noise.groups()))))
    if bursts:
        out["bursts"] = int(bursts.group(1))
        out["samples"] = int(bursts.group(2))
    return out


def run_many(binary, folder, name, seeds, plusargs, jobs=None, keep_assertions=False, reuse=False):
    """Run one point over several seeds in parallel; a run without a summary stops the measurement,
    unless it ended on an RTL assertion and the caller counts those itself."""
    jobs = jobs or DEFAULT_JOBS
    with futures.ThreadPoolExecutor(jobs) as pool:
        runs = list(pool.map(lambda s: run_one(binary, folder / name / str(s), s, plusargs, reuse), seeds))
    broken = [s for s, r in zip(seeds, runs) if not r["ok"] and not (keep_assertions and r["assertion"])]
    if broken:
        raise SystemExit(f"{name}: runs for seeds {broken} ended without a scoreboard summary "
                         f"(see {folder / name}/<seed>/sim.log)")
    return runs


def within_bound(boundary):
    """A report's code phase and time stamp inside its burst's bound, or no bound given."""
    chips = boundary["bound"]
    return chips < 0 or (abs(boundary["phase"]) <= chips and abs(boundary["stamp"]) <= 2 * chips + 2)


def same_chip(boundary):
    """A report's time stamp and code phase naming one chip, within 2 samples modulo the period;
    False for a log from before the scoreboard printed the distance."""
    return boundary["apart"] is not None and abs(boundary["apart"]) <= 2.0


def total(runs, key):
    return sum(r[key] for r in runs)
