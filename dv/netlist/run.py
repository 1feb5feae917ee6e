#!/usr/bin/env python3
"""Sunfish-DSSS gate-level tests of the synthesized snf_top.

    python3 dv/netlist/run.py [--netlist FILE] [--top-test NAME [--top-only] [--unit UNIT]]

Icarus runs tb_netlist on the netlist that make synth wrote, with the ASAP7
RVT cell models and the project's RAM macro models, from an unknown state.
With --top-test, Verilator also runs that test of dv/top/top.tests on the
netlist, after dv/netlist/flatten_cells.py has replaced each cell instance by
the logic of its model.

--top-only leaves out the Icarus step, and the run then says so. With --unit,
the netlist is that of one unit and takes the place of its RTL in a tb_top
build of the RTL, which checks the flow on a small netlist. Each step passes
only when its log holds TEST PASSED and no failure line.
"""

from __future__ import annotations

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "netlist"
NETLIST = ROOT / "build" / "syn" / "snf_top" / "results" / "asap7" / "snf_top" / "base" / "1_2_yosys.v"
BENCH = ROOT / "dv" / "netlist" / "tb_netlist.sv"
MACROS = ROOT / "dv" / "unit" / "snf_asap7_macro_models.sv"
FLATTEN = ROOT / "dv" / "netlist" / "flatten_cells.py"
TOP_FILELIST = ROOT / "dv" / "top" / "tb_top.f"
TOP_TESTS = ROOT / "dv" / "top" / "top.tests"
RTL_FILELIST = ROOT / "rtl" / "snf.f"
COMPILE_TIMEOUT_S = 3600
RUN_TIMEOUT_S = 3600
# The C++ of the whole-top netlist takes hours to compile on two cores
TOP_BUILD_TIMEOUT_S = 8 * 3600
TOP_RUN_TIMEOUT_S = 4 * 3600

FAIL_RE = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed")


def cell_folder() -> Path:
    flow = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    return flow / "platforms" / "asap7" / "verilog" / "stdcell"


def cell_models() -> list[Path]:
    folder = cell_folder()
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [m for m in models if not m.exists()]
    if len(models) < 2 or missing:
        raise SystemExit(f"[netlist] FAIL: ASAP7 cell models not found in {folder}")
    return models


def passed(text: str) -> bool:
    return "TEST PASSED" in text and not FAIL_RE.search(text)


def top_test(name: str) -> list[str]:
    """Seed and plusargs of one test of dv/top/top.tests."""
    for line in TOP_TESTS.read_text().splitlines():
        cols = [c.strip() for c in line.split("|")]
        if len(cols) >= 4 and cols[0] == name:
            if cols[1] != "tb_top" or (len(cols) > 4 and any(cols[4:])):
                raise SystemExit(f"[netlist] FAIL: {name} is not a plain tb_top test")
            seed = int(cols[2], 0)
            return [f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+seed={seed}",
                    *cols[3].split()]
    raise SystemExit(f"[netlist] FAIL: {name} is not in {TOP_TESTS.relative_to(ROOT)}")


def run_top_test(name: str, netlist: Path, unit: str | None) -> bool:
    """Build tb_top on the netlist in Verilator and run one test."""
    plusargs = top_test(name)
    bench = [line.strip() for line in TOP_FILELIST.read_text().splitlines()
             if line.strip() and not line.strip().startswith(("-f", "//", "#"))]
    if unit:
        # Keep the RTL of every other unit
        rtl = [line.strip() for line in RTL_FILELIST.read_text().splitlines()
               if line.strip() and not line.strip().startswith(("//", "#"))]
        if f"rtl/{unit}.sv" not in rtl:
            raise SystemExit(f"[netlist] FAIL: rtl/{unit}.sv is not in rtl/snf.f")
        bench = [f for f in rtl if f != f"rtl/{unit}.sv"] + bench
    combinational = [m for m in sorted(cell_folder().glob("*RVT*.v")) if "_SEQ_" not in m.name]
    work = BUILD / (f"tb_top_{unit}" if unit else "tb_top")
    work.mkdir(parents=True, exist_ok=True)

    # Replace the cell instances by their logic
    flat = work / "netlist_flat.v"
    step("flatten cells", [sys.executable, str(FLATTEN), str(netlist), str(flat), "--models",
                           *map(str, combinational)], work / "flatten.log", TOP_BUILD_TIMEOUT_S)

    # Build the bench on the flat netlist
    # Verilator writes the C++ and exits before the compile, because it would
    # otherwise hold its 6.5 GB through the compiler runs.
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--x-initial",
               "unique", "--x-assign", "unique", "-Wno-fatal", "-O1", "--top-module", "tb_top",
               "--Mdir", str(work / "obj"),
               *[str(ROOT / b) if not b.startswith("+") else b.replace("+incdir+", f"+incdir+{ROOT}/")
                 for b in bench],
               str(flat), str(MACROS)]
    step("verilator tb_top", command, work / "verilator.log", TOP_BUILD_TIMEOUT_S)
    # Compile without optimization, because at the default -Os the C++ of the
    # whole-top netlist takes hours. A short test still runs in minutes.
    step("compile tb_top", ["make", "-C", str(work / "obj"), "-f", "Vtb_top.mk", "-j", "2",
                            "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"],
         work / "compile.log", TOP_BUILD_TIMEOUT_S)
    text = step(f"tb_top {name}", [str(work / "obj" / "Vtb_top"), *plusargs],
                work / f"{name}.log", TOP_RUN_TIMEOUT_S, check_rc=False)
    ok = passed(text)
    where = f"{unit} netlist in the RTL" if unit else "netlist"
    print(f"[netlist] {name} on the {where} in Verilator: {'PASS' if ok else 'FAIL'}")
    return ok


def shown(path: Path) -> str:
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def step(label: str, command: list[str], log: Path, timeout: int, check_rc: bool = True) -> str:
    print(f"[netlist] {label} (log {shown(log)})", flush=True)
    start = time.monotonic()
    with open(log, "w") as out:
        # Run in its own process group, so a timeout also ends the compilers
        # that a Verilator build starts.
        proc = subprocess.Popen(command, cwd=BUILD, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            raise SystemExit(f"[netlist] FAIL: {label} timed out after {timeout} s") from None
    text = log.read_text(errors="replace")
    print(f"[netlist] {label}: exit {rc} after {time.monotonic() - start:.0f} s", flush=True)
    if rc != 0 and check_rc:
        print("\n".join(text.splitlines()[-20:]))
        raise SystemExit(f"[netlist] FAIL: {label} exited with {rc}")
    return text


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--netlist", type=Path, default=NETLIST, help="gate-level netlist of snf_top")
    ap.add_argument("--top-test", metavar="NAME", help="also run this tb_top test in Verilator")
    ap.add_argument("--top-only", action="store_true",
                    help="run only the --top-test step, not the Icarus bench")
    ap.add_argument("--unit", help="the netlist is of this unit alone (needs --top-only)")
    args = ap.parse_args()
    if args.top_only and not args.top_test:
        ap.error("--top-only needs --top-test")
    if args.unit and not args.top_only:
        ap.error("--unit needs --top-only, because tb_netlist tests snf_top")

    netlist = args.netlist.resolve()
    if not netlist.exists():
        print(f"[netlist] FAIL: {netlist} not found, run make synth first")
        return 1
    tools = () if args.top_only else ("iverilog", "vvp")
    for tool in tools + (("verilator",) if args.top_test else ()):
        if shutil.which(tool) is None:
            print(f"[netlist] FAIL: {tool} not found on PATH")
            return 1
    BUILD.mkdir(parents=True, exist_ok=True)

    ok = True
    if args.top_only:
        print("[netlist] tb_netlist in Icarus: not run (--top-only)")
    else:
        # Compile the bench, the netlist and the models
        sources = [BENCH, netlist, MACROS] + cell_models()
        step("iverilog", ["iverilog", "-g2012", "-s", "tb_netlist", "-o", "tb_netlist.vvp",
                          *map(str, sources)], BUILD / "iverilog.log", COMPILE_TIMEOUT_S)

        # Run from an unknown state
        text = step("vvp", ["vvp", "-n", "tb_netlist.vvp"], BUILD / "vvp.log", RUN_TIMEOUT_S)
        for line in text.splitlines():
            if line.startswith(("netlist:", "ERROR")):
                print(f"    {line}")
        ok = passed(text)
        print(f"[netlist] tb_netlist on the netlist in Icarus: {'PASS' if ok else 'FAIL'}")

    # One top-level test in Verilator
    if args.top_test:
        ok = run_top_test(args.top_test, netlist, args.unit) and ok
    scope = " (top test only, Icarus not run)" if args.top_only else ""
    print(f"[netlist] {'PASS' if ok else 'FAIL'}{scope}: {shown(netlist)}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
