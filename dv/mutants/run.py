#!/usr/bin/env python3
# Sunfish-DSSS mutant runner

from __future__ import annotations

import argparse
import concurrent.futures as cf
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests as runner  # noqa: E402

HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "table.tsv"
WAIVERS = HERE / "waivers.tsv"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "seed", "tests", "old", "new"]
MAX_JOBS = 4
MAX_WAIVERS = 2
KILLS = ("check", "assertion", "watchdog")
PROOFS = ("eqy", "none")
PROOF_TIMEOUT_S = 1800
MACROS = ["fakeram7_256x256", "fakeregfile_128x64", "fakeregfile_64x64"]

# A mutant's test gets this many times its clean run time before it is
# stopped as a timeout. A timeout never counts as a kill, so a tight limit
# only costs undecided rows.
SLOW_FACTOR = 20
MIN_TIMEOUT_S = 60

_procs: set[subprocess.Popen] = set()
_lock = threading.Lock()


def say(*lines: str) -> None:
    with _lock:
        for line in lines:
            print(line)
        sys.stdout.flush()


# --------------------------------------------------------------------------
# Table and waivers


def read_rows(path: Path | None = None) -> list[dict]:
    path = path or TABLE
    rows: list[dict] = []
    header = False
    seen: set[str] = set()
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        cols = raw.split("\t")
        where = f"{runner.rel(path)}:{num}"
        if not header:
            if cols != COLUMNS:
                raise SystemExit(f"{where}: header must be {' '.join(COLUMNS)}")
            header = True
            continue
        if len(cols) != len(COLUMNS):
            raise SystemExit(f"{where}: {len(cols)} columns, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, cols))
        if row["id"] in seen:
            raise SystemExit(f"{where}: duplicate id {row['id']}")
        if not row["line"].isdigit() or not row["tests"] or not row["old"] or not row["new"]:
            raise SystemExit(f"{where}: line, tests, old and new must be filled in")
        seen.add(row["id"])
        rows.append(row)
    if not header:
        raise SystemExit(f"{runner.rel(path)}: no header line")
    return rows


def read_waivers(path: Path | None = None) -> tuple[dict[str, tuple[str, str]], list[str]]:
    """Waivers as id: (proof, reason)."""
    path = path or WAIVERS
    waivers: dict[str, tuple[str, str]] = {}
    errors: list[str] = []
    if not path.is_file():
        return waivers, [f"{runner.rel(path)}: not found"]
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#") or raw.startswith("id\t"):
            continue
        cols = [c.strip() for c in raw.split("\t")]
        if len(cols) != 3 or not all(cols) or cols[1] not in PROOFS:
            errors.append(f"{runner.rel(path)}:{num}: expected 'id<TAB>eqy or none<TAB>reason'")
            continue
        waivers[cols[0]] = (cols[1], cols[2])
    # Rows proved equivalent by eqy are not waivers; only rows that rest on a reason count
    reasons_only = sum(proof == "none" for proof, _ in waivers.values())
    if reasons_only > MAX_WAIVERS:
        errors.append(f"{runner.rel(path)}: {reasons_only} waivers without a proof, at most "
                      f"{MAX_WAIVERS} allowed")
    return waivers, errors


# --------------------------------------------------------------------------
# Processes


def run_logged(cmd: list[str] | str, cwd: Path, log: Path, timeout: float,
               shell: bool = False) -> int | None:
    """Exit code, or None after a wall-clock timeout."""
    with open(log, "w") as out:
        out.write(f"$ {cmd if shell else shlex.join(cmd)}\n")
        out.flush()
        proc = subprocess.Popen(cmd, shell=shell, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=runner.child_env(),
                                start_new_session=True)
        with _lock:
            _procs.add(proc)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            runner.kill_group(proc)
            proc.wait()
            return None
        finally:
            with _lock:
                _procs.discard(proc)


def copy_sources(dest: Path) -> None:
    shutil.rmtree(dest, ignore_errors=True)
    dest.mkdir(parents=True)
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, dest / name, ignore=shutil.ignore_patterns("__pycache__"))


def apply_fault(row: dict, dest: Path) -> str:
    """Put the row's new text on its line in the copy at dest; '' or why not."""
    path = dest / row["file"]
    if not path.is_file():
        return f"{row['file']} not found"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not 1 <= number <= len(lines) or lines[number - 1].strip() != row["old"]:
        return f"line {number} no longer reads as the old text"
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return ""


def filelist_sources(filelist: Path, seen: set[Path] | None = None) -> list[str]:
    """Source files of a Verilator file list in order, nested lists included."""
    seen = set() if seen is None else seen
    if filelist in seen:
        return []
    seen.add(filelist)
    files: list[str] = []
    for raw in filelist.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line.startswith("-f "):
            files += filelist_sources(ROOT / line[3:].strip(), seen)
        elif line and not line.startswith(("+", "-", "#")):
            files.append(line)
    return files


def build(dest: Path, bench: str) -> str:
    """'' when the bench was built in dest, else 'no build' or 'timeout'."""
    filelist, why = runner.find_filelist(bench)
    if filelist is None:
        return "no build"
    mdir = dest / "sim" / bench
    mdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *runner.VERILATOR_FLAGS, "--top-module", bench,
           "-f", runner.rel(filelist), "-j", "1", "--Mdir", f"sim/{bench}"]
    rc = run_logged(cmd, dest, mdir / "build.log", runner.BUILD_TIMEOUT_S)
    if rc is None:
        return "timeout"
    if rc != 0 or not (mdir / f"V{bench}").is_file():
        return "no build"
    return ""


def judge(text: str, rc: int) -> str:
    if "TEST FAILED: watchdog" in text:
        return "watchdog"
    if "Assertion failed" in text:
        return "assertion"
    if "TEST FAILED" in text:
        return "check"
    if rc != 0 or re.search(r"%Error|%Fatal", text) or "TEST PASSED" not in text:
        return "error"
    return "pass"


def run_test(dest: Path, test: runner.Test, timeout: float) -> tuple[str, float]:
    """Outcome (pass, check, assertion, watchdog, timeout or error) and seconds."""
    start = time.monotonic()
    work = dest / "tests" / test.name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    def subst(cmd: str) -> str:
        return cmd.replace("{dir}", f"{work}/").replace("{seed}", str(test.seed))

    def done(kind: str) -> tuple[str, float]:
        return kind, time.monotonic() - start

    if test.bench == runner.SCRIPT_BENCH:
        return done("error")
    if test.pre:
        rc = run_logged(subst(test.pre), dest, work / "pre.log", timeout, shell=True)
        if rc is None:
            return done("timeout")
        if rc != 0:
            return done("error")
    binary = dest / "sim" / test.bench / f"V{test.bench}"
    cmd = [str(binary), f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2",
           f"+seed={test.seed}", f"+dir={work}/", *test.plusargs]
    log = work / "sim.log"
    rc = run_logged(cmd, dest, log, timeout)
    if rc is None:
        return done("timeout")
    kind = judge(log.read_text(errors="replace"), rc)
    if kind != "pass" or not test.post:
        return done(kind)

    # Fail a post checker as a check, because it compares the outputs
    rc = run_logged(subst(test.post), dest, work / "post.log", timeout, shell=True)
    if rc is None:
        return done("timeout")
    return done("pass" if rc == 0 else "check")


# --------------------------------------------------------------------------
# Clean copy


@dataclass
class Baseline:
    seconds: dict[str, float] = field(default_factory=dict)
    failed: dict[str, str] = field(default_factory=dict)


def run_baseline(tests: list[runner.Test], jobs: int, keep: bool = False) -> Baseline:
    """Run the tests once on an unchanged copy of rtl/ and dv/."""
    base = Baseline()
    dest = WORK / "base"
    copy_sources(dest)
    benches = sorted({t.bench for t in tests})
    say(f"[base] {len(tests)} test(s) on {len(benches)} bench(es) in {runner.rel(dest)}")

    def one_bench(bench: str) -> None:
        why = build(dest, bench)
        for t in (t for t in tests if t.bench == bench):
            if why:
                kind, secs = why, 0.0
            else:
                kind, secs = run_test(dest, t, runner.TEST_TIMEOUT_S)
            base.seconds[t.name] = secs
            if kind != "pass":
                base.failed[t.name] = kind
                say(f"[base] FAIL {t.name}: {kind}")
            else:
                say(f"[base] pass {t.name} ({secs:.1f} s)")
        if not keep:
            shutil.rmtree(dest / "sim" / bench, ignore_errors=True)

    with cf.ThreadPoolExecutor(max(1, min(jobs, len(benches)))) as pool:
        for fut in [pool.submit(one_bench, b) for b in benches]:
            fut.result()
    return base


# --------------------------------------------------------------------------
# Mutants


@dataclass
class Outcome:
    status: str
    detail: str = ""
    outcomes: dict[str, str] = field(default_factory=dict)


def run_mutant(row: dict, tests: list[runner.Test], base: Baseline, keep: bool) -> Outcome:
    dest = WORK / row["id"]
    copy_sources(dest)
    why = apply_fault(row, dest)
    if why:
        return Outcome("line gone", why)

    usable = [t for t in tests if t.name not in base.failed]
    if not usable:
        return Outcome("no test", "every named test fails on the clean copy")
    result = Outcome("")
    for bench in sorted({t.bench for t in usable}):
        why = build(dest, bench)
        if why:
            log = runner.rel(dest / "sim" / bench / "build.log")
            return Outcome(why, f"{bench} ({log})")
        for t in (t for t in usable if t.bench == bench):
            limit = max(MIN_TIMEOUT_S, SLOW_FACTOR * base.seconds.get(t.name, 0.0))
            result.outcomes[t.name], _ = run_test(dest, t, limit)
        if not keep:
            shutil.rmtree(dest / "sim" / bench, ignore_errors=True)

    kinds = result.outcomes
    killers = [name for name in kinds if kinds[name] in KILLS]
    if killers:
        result.status = "killed"
        result.detail = (f"by {killers[0]} ({kinds[killers[0]]}), "
                         f"{len(killers)} of {len(kinds)} test(s) fail")
    elif "timeout" in kinds.values():
        result.status = "timeout"
        result.detail = ", ".join(n for n in kinds if kinds[n] == "timeout")
    elif "error" in kinds.values():
        result.status = "error"
        result.detail = "simulator error in " + ", ".join(n for n in kinds if kinds[n] == "error")
    else:
        result.status = "survived"
        result.detail = f"{len(kinds)} test(s) pass"
    return result


def prove(row: dict, tests: list[runner.Test], jobs: int, keep: bool = False) -> Outcome:
    """Equivalence of the unit with and without the fault, by eqy."""
    dest = WORK / f"{row['id']}-eqy"
    copy_sources(dest)
    why = apply_fault(row, dest)
    if why:
        return Outcome("line gone", why)
    if shutil.which("eqy") is None:
        return Outcome("error", "eqy not found on PATH")
    filelist, why = runner.find_filelist(tests[0].bench) if tests else (None, "no test named")
    if filelist is None:
        return Outcome("error", why)
    sources = [f for f in filelist_sources(filelist) if f.startswith("rtl/")]
    libdir = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"
    libs = [libdir / f"{m}.lib" for m in MACROS]
    missing = [str(lib) for lib in libs if not lib.is_file()]
    if missing:
        return Outcome("error", "no " + ", ".join(missing) + " (set FLOW_HOME)")

    # Write the eqy job, both sides read as the elab check reads them
    top = row["unit"]
    sides = []
    for name, root in (("gold", ROOT), ("gate", dest)):
        reads = [f"read_liberty -lib {lib}" for lib in libs]
        reads.append("read_slang " + " ".join(str(root / f) for f in sources) + f" --top {top}")
        sides.append(f"[{name}]\n" + "\n".join(reads) + f"\nprep -top {top}\nflatten\n")

    # Cut the partitions at registers, ports and RAM macros only, because a
    # cut at every named net gives thousands of partitions.
    matches = "".join(f"[match {m}]\ngold-match *\n\n" for m in MACROS)
    matches += (f"[match {top}]\nnodefault\ngold-match *_r\ngold-match i_*\n"
                "gold-match o_*\ngold-match *g_macro*\n")
    strategy = "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"
    config = dest / "prove.eqy"
    config.write_text("\n".join(sides) + "\n" + matches + "\n" + strategy)
    log = dest / "eqy.log"
    say(f"[prove] {row['id']}: eqy on {top} ({runner.rel(log)})")
    rc = run_logged(["eqy", "-f", "-j", str(jobs), "-d", "work", config.name], dest, log,
                    PROOF_TIMEOUT_S)
    text = log.read_text(errors="replace")
    if rc is None:
        return Outcome("timeout", f"eqy after {PROOF_TIMEOUT_S} s")
    if rc == 0 and "DONE (PASS" in text:
        if not keep:
            shutil.rmtree(dest / "work", ignore_errors=True)
        return Outcome("proved", f"eqy proves {top} equivalent "
                       f"({text.count('Proved equivalence')} partitions)")
    if "DONE (FAIL" in text:
        return Outcome("not proved", f"eqy finds {text.count('Could not prove')} partition(s) "
                       f"not equivalent")
    return Outcome("error", f"eqy exited {rc} ({runner.rel(log)})")


def main() -> int:
    ap = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    ap.add_argument("--id", nargs="+", default=[], help="run only these rows")
    ap.add_argument("--unit", nargs="+", default=[], help="run only the rows of these units")
    ap.add_argument("--list", action="store_true", help="list the selected rows and exit")
    ap.add_argument("--keep", action="store_true",
                    help="keep each mutant's Verilator build and eqy work folder")
    ap.add_argument("--prove", action="store_true",
                    help="only run the eqy proof of each selected row")
    ap.add_argument("-j", type=int, default=MAX_JOBS, metavar="N",
                    help=f"jobs at once, at most {MAX_JOBS}")
    args = ap.parse_args()
    jobs = max(1, min(args.j, MAX_JOBS))

    rows = read_rows()
    waivers, errors = read_waivers()
    ids = {r["id"] for r in rows}
    errors += [f"{runner.rel(WAIVERS)}: {w} is not in the table" for w in waivers if w not in ids]
    if args.prove and errors:
        raise SystemExit("\n".join(errors))
    unknown = [i for i in args.id if i not in ids]
    if unknown:
        raise SystemExit(f"no such row: {' '.join(unknown)}")
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if args.unit:
        rows = [r for r in rows if r["unit"] in args.unit]
    if not rows:
        raise SystemExit("no row selected")
    if args.list:
        for r in rows:
            say(f"{r['id']}  {r['unit']}  {r['file']}:{r['line']}  {r['class']}  {r['operator']}",
                f"    - {r['old']}", f"    + {r['new']}", f"    tests: {r['tests']}")
        return 0

    # Find the named tests
    known, list_errors = runner.parse_all()
    by_name = {t.name: t for t in known}
    errors += list_errors
    row_tests: dict[str, list[runner.Test]] = {}
    for r in rows:
        names = [n.strip() for n in r["tests"].split(",") if n.strip()]
        missing = [n for n in names if n not in by_name]
        errors += [f"{r['id']}: test {n} is in no test list" for n in missing]
        row_tests[r["id"]] = [by_name[n] for n in names if n in by_name]
    for e in errors:
        say(f"error: {e}")

    WORK.mkdir(parents=True, exist_ok=True)
    if args.prove:
        proved = 0
        for r in rows:
            out = prove(r, row_tests[r["id"]], jobs, args.keep)
            proved += out.status == "proved"
            say(f"{r['id']:<4} {out.status}: {out.detail}")
        return 0 if proved == len(rows) else 1

    needed = {t.name: t for ts in row_tests.values() for t in ts}
    try:
        base = run_baseline(list(needed.values()), jobs, args.keep)
        say(f"[mutants] {len(rows)} row(s), {jobs} job(s) at once")
        results: dict[str, Outcome] = {}
        with cf.ThreadPoolExecutor(jobs) as pool:
            futures = {pool.submit(run_mutant, r, row_tests[r["id"]], base, args.keep): r
                       for r in rows}
            for fut in cf.as_completed(futures):
                r = futures[fut]
                try:
                    out = fut.result()
                except Exception as exc:  # noqa: BLE001
                    out = Outcome("error", f"runner error: {type(exc).__name__}: {exc}")
                results[r["id"]] = out
                say(f"{r['id']:<4} {out.status:<9} {r['file']}:{r['line']} {r['operator']}: "
                    f"{out.detail}")

        # Waive a survivor only while its proof holds
        for r in rows:
            out = results[r["id"]]
            if out.status != "survived" or r["id"] not in waivers:
                continue
            proof, reason = waivers[r["id"]]
            if proof == "eqy":
                check = prove(r, row_tests[r["id"]], jobs, args.keep)
                say(f"{r['id']:<4} proof     {check.status}: {check.detail}")
                if check.status != "proved":
                    out.detail += f"; waiver not honoured, eqy: {check.status}"
                    if check.status in ("timeout", "error"):
                        out.status = check.status
                    continue
                out.status = "equivalent"
                out.detail += f"; {check.detail}"
                continue
            out.status = "waived"
            out.detail += f"; waiver: {reason}"
    except KeyboardInterrupt:
        with _lock:
            for p in list(_procs):
                runner.kill_group(p)
        say("interrupted")
        return 130

    # Write the results and the summary
    with open(RESULTS, "w") as out:
        out.write("id\tunit\tclass\tstatus\tdetail\ttests\n")
        for r in rows:
            res = results[r["id"]]
            per_test = " ".join(f"{n}={k}" for n, k in res.outcomes.items())
            out.write(f"{r['id']}\t{r['unit']}\t{r['class']}\t{res.status}\t{res.detail}\t"
                      f"{per_test}\n")
    for r in rows:
        if r["id"] in waivers and results[r["id"]].status == "killed":
            say(f"note: {r['id']} is killed, so its waiver is no longer needed")
    counts: dict[str, int] = {}
    for res in results.values():
        counts[res.status] = counts.get(res.status, 0) + 1
    order = ["killed", "equivalent", "survived", "waived", "no build", "line gone", "timeout", "error",
             "no test"]
    say("", "mutants: " + ", ".join(f"{counts.get(s, 0)} {s}" for s in order),
        f"(results: {runner.rel(RESULTS)})")
    undecided = sum(counts.get(s, 0) for s in order[4:])
    bad = counts.get("survived", 0) + undecided + len(errors)
    say("mutants: FAILED" if bad else "mutants: OK")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
