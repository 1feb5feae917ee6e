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
KILLERS = HERE / "killers.tsv"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "seed", "tests", "old", "new"]
MAX_JOBS = len(os.sched_getaffinity(0)) or 1
MAX_WAIVERS = 2
KILLS = ("check", "assertion", "watchdog")
PROOFS = ("eqy", "none")
PROOF_TIMEOUT_S = 1800
MACROS = ["fakeram7_256x256", "fakeregfile_128x64", "fakeregfile_64x64"]

# Split the C++ into small files, so that a fault changes few of them and the
# rest come from the compiler cache. The testbench's initial process is one
# coroutine that Verilator cannot split, and this keeps it in a file of its own.
SPLIT_FLAGS = ["--output-split", "500"]

# A mutant's test gets this many times its clean run time before it is
# stopped as a timeout. A timeout never counts as a kill, so a tight limit
# only costs undecided rows.
SLOW_FACTOR = 20
MIN_TIMEOUT_S = 60

_procs: set[subprocess.Popen] = set()
_lock = threading.Lock()
_stop = threading.Event()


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
               shell: bool = False, env: dict[str, str] | None = None) -> int | None:
    """Exit code, or None after a wall-clock timeout."""
    if _stop.is_set():
        return None
    with open(log, "w") as out:
        out.write(f"$ {cmd if shell else shlex.join(cmd)}\n")
        out.flush()
        proc = subprocess.Popen(cmd, shell=shell, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env or runner.child_env(),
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
    cmd = ["verilator", *runner.VERILATOR_FLAGS, *SPLIT_FLAGS, "--top-module", bench,
           "-f", runner.rel(filelist), "-j", "1", "--Mdir", f"sim/{bench}"]
    rc = run_logged(cmd, dest, mdir / "build.log", runner.BUILD_TIMEOUT_S, env=runner.build_env())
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


class Baseline:
    """Each test's outcome on an unchanged copy of rtl/ and dv/, run once on
    first use. Its bench is built once, and that build fills the compiler
    cache for the mutants of the bench."""

    def __init__(self, keep: bool = False) -> None:
        self.dest = WORK / "base"
        self.keep = keep
        copy_sources(self.dest)
        self.seconds: dict[str, float] = {}
        self.failed: dict[str, str] = {}
        self.builds: dict[str, str] = {}
        self.locks: dict[str, threading.Lock] = {}
        self.lock = threading.Lock()

    def _lock(self, key: str) -> threading.Lock:
        with self.lock:
            return self.locks.setdefault(key, threading.Lock())

    def build(self, bench: str) -> str:
        """'' once the clean bench is built, else why not."""
        with self._lock("build " + bench):
            if bench not in self.builds:
                start = time.monotonic()
                self.builds[bench] = build(self.dest, bench)
                note = f" ({self.builds[bench]})" if self.builds[bench] else ""
                say(f"[base] built {bench} in {time.monotonic() - start:.1f} s{note}")
            return self.builds[bench]

    def outcome(self, test: runner.Test) -> tuple[str, float]:
        """The test's outcome and seconds on the clean copy."""
        with self._lock("test " + test.name):
            if test.name not in self.seconds:
                why = self.build(test.bench)
                kind, secs = (why, 0.0) if why else run_test(self.dest, test,
                                                              runner.TEST_TIMEOUT_S)
                self.seconds[test.name] = secs
                if kind != "pass":
                    self.failed[test.name] = kind
                    say(f"[base] FAIL {test.name}: {kind}")
                else:
                    say(f"[base] pass {test.name} ({secs:.1f} s)")
            return self.failed.get(test.name, "pass"), self.seconds[test.name]

    def clean_up(self) -> None:
        if not self.keep:
            shutil.rmtree(self.dest / "sim", ignore_errors=True)


def run_baseline(tests: list[runner.Test], jobs: int, keep: bool = False) -> Baseline:
    """Run every test once on an unchanged copy of rtl/ and dv/."""
    base = Baseline(keep)
    benches = sorted({t.bench for t in tests})
    say(f"[base] {len(tests)} test(s) on {len(benches)} bench(es) in {runner.rel(base.dest)}")
    with cf.ThreadPoolExecutor(max(1, min(jobs, len(tests)))) as pool:
        for fut in [pool.submit(base.outcome, t) for t in tests]:
            fut.result()
    base.clean_up()
    return base


# --------------------------------------------------------------------------
# Mutants


@dataclass
class Outcome:
    status: str
    detail: str = ""
    outcomes: dict[str, str] = field(default_factory=dict)
    killer: str = ""


def read_killers(path: Path | None = None) -> dict[str, str]:
    """Row id: the test that killed it in the last recorded run."""
    path = path or KILLERS
    killers: dict[str, str] = {}
    if not path.is_file():
        return killers
    for raw in path.read_text().splitlines():
        cols = raw.split("\t")
        if raw.startswith("#") or len(cols) != 2 or cols[0] == "id":
            continue
        killers[cols[0]] = cols[1]
    return killers


def write_killers(killers: dict[str, str], path: Path | None = None) -> None:
    path = path or KILLERS
    head = ("# Sunfish-DSSS mutant killers, written by dv/mutants/run.py --record-killers\n"
            "#\n"
            "# The test that killed each row in the last recorded run. run.py runs it\n"
            "# first and stops at the first test that kills the mutant.\n"
            "id\ttest\n")
    rows = sorted(killers, key=lambda i: (len(i), i))
    path.write_text(head + "".join(f"{i}\t{killers[i]}\n" for i in rows))


def test_order(tests: list[runner.Test], killer: str, times: dict[str, float]) -> list[runner.Test]:
    """The recorded killer first, then the others, shortest first."""
    first = [t for t in tests if t.name == killer]
    rest = sorted((t for t in tests if t.name != killer), key=lambda t: times.get(t.name, 0.0))
    return first + rest


def run_mutant(row: dict, tests: list[runner.Test], base: Baseline, keep: bool) -> Outcome:
    """Run the row's tests in the given order and stop at the first kill."""
    dest = WORK / row["id"]
    copy_sources(dest)
    why = apply_fault(row, dest)
    if why:
        return Outcome("line gone", why)

    result = Outcome("")
    built: set[str] = set()
    usable = 0
    for t in tests:
        # Build the clean bench first, so the mutant's build finds its unchanged files cached
        why = base.build(t.bench)
        if not why and t.bench not in built:
            why = build(dest, t.bench)
            if why:
                log = runner.rel(dest / "sim" / t.bench / "build.log")
                return Outcome(why, f"{t.bench} ({log})", result.outcomes)
            built.add(t.bench)
        clean, secs = base.outcome(t)
        if clean != "pass":
            continue
        usable += 1
        limit = max(MIN_TIMEOUT_S, SLOW_FACTOR * secs)
        kind, _ = run_test(dest, t, limit)
        result.outcomes[t.name] = kind
        if kind in KILLS:
            result.status = "killed"
            result.killer = t.name
            result.detail = f"by {t.name} ({kind}), test {usable} of {len(tests)}"
            break
    if not keep:
        shutil.rmtree(dest / "sim", ignore_errors=True)
    if result.status:
        return result

    kinds = result.outcomes
    if not usable:
        result.status = "no test"
        result.detail = "every named test fails on the clean copy"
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


def mutant_order(rows: list[dict], row_tests: dict[str, list[runner.Test]],
                 times: dict[str, float]) -> list[dict]:
    """Rows taken one bench at a time, the largest benches first, so the clean
    build of each bench starts early and its other rows follow once it is
    cached. Within a bench the longest first test goes first."""
    def bench(r: dict) -> str:
        tests = row_tests[r["id"]]
        return tests[0].bench if tests else ""

    sizes: dict[str, int] = {}
    for r in rows:
        b = bench(r)
        if b and b not in sizes:
            filelist, _ = runner.find_filelist(b)
            sizes[b] = runner.source_bytes(filelist) if filelist else 0
    queues: dict[str, list[dict]] = {}
    for r in rows:
        queues.setdefault(bench(r), []).append(r)
    for b in queues:
        queues[b].sort(key=lambda r: -times.get(row_tests[r["id"]][0].name, 0.0)
                       if row_tests[r["id"]] else 0.0)
    order: list[dict] = []
    benches = sorted(queues, key=lambda b: -sizes.get(b, 0))
    while any(queues.values()):
        for b in benches:
            if queues[b]:
                order.append(queues[b].pop(0))
    return order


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
    ap.add_argument("--record-killers", action="store_true",
                    help=f"write each killed row's killing test into {runner.rel(KILLERS)}")
    ap.add_argument("-j", type=int, default=MAX_JOBS, metavar="N",
                    help=f"jobs at once (default: {MAX_JOBS}, the cores this process may use)")
    args = ap.parse_args()
    jobs = max(1, args.j)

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

    # Order the tests and the rows
    killers = read_killers()
    times = runner.read_times(runner.TIMES_LIST)
    for r in rows:
        row_tests[r["id"]] = test_order(row_tests[r["id"]], killers.get(r["id"], ""), times)
    order = mutant_order(rows, row_tests, times)
    order.sort(key=lambda r: r["id"] not in waivers)

    proofs: dict[str, cf.Future] = {}

    def one_row(r: dict) -> Outcome:
        out = run_mutant(r, row_tests[r["id"]], base, args.keep)
        if out.status != "survived" or r["id"] not in waivers:
            return out

        # Waive a survivor only while its proof holds
        proof, reason = waivers[r["id"]]
        if proof == "none":
            out.status = "waived"
            out.detail += f"; waiver: {reason}"
            return out
        check = proofs[r["id"]].result()
        say(f"{r['id']:<4} proof     {check.status}: {check.detail}")
        if check.status != "proved":
            out.detail += f"; waiver not honoured, eqy: {check.status}"
            if check.status in ("timeout", "error"):
                out.status = check.status
            return out
        out.status = "equivalent"
        out.detail += f"; {check.detail}"
        return out

    pool: cf.ThreadPoolExecutor | None = None
    try:
        base = Baseline(args.keep)
        say(f"[mutants] {len(rows)} row(s), {jobs} job(s) at once, each row's recorded killer "
            f"first, stopping at the first kill; {runner.cache_note()}")
        results: dict[str, Outcome] = {}
        pool = cf.ThreadPoolExecutor(jobs)

        # Start the eqy proofs first, because a waived row waits for its proof
        # after running every one of its tests, and they are the longest rows
        for r in order:
            if waivers.get(r["id"], ("",))[0] == "eqy":
                proofs[r["id"]] = pool.submit(prove, r, row_tests[r["id"]], jobs, args.keep)
        futures = {pool.submit(one_row, r): r for r in order}
        for fut in cf.as_completed(futures):
            r = futures[fut]
            try:
                out = fut.result()
            except Exception as exc:  # noqa: BLE001
                out = Outcome("error", f"runner error: {type(exc).__name__}: {exc}")
            results[r["id"]] = out
            say(f"{r['id']:<4} {out.status:<9} {r['file']}:{r['line']} {r['operator']}: "
                f"{out.detail}")
        pool.shutdown()
        base.clean_up()
    except KeyboardInterrupt:
        # Start nothing more, then stop what runs
        _stop.set()
        if pool:
            pool.shutdown(wait=False, cancel_futures=True)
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
    moved = [r["id"] for r in rows if results[r["id"]].killer
             and results[r["id"]].killer != killers.get(r["id"])]
    if args.record_killers:
        killers.update({r["id"]: results[r["id"]].killer for r in rows if results[r["id"]].killer})
        write_killers(killers)
        say(f"killers of {len(rows)} row(s) written to {runner.rel(KILLERS)}")
    elif moved:
        say(f"note: {' '.join(moved)} killed by another test than the recorded one; "
            f"run with --record-killers to update {runner.rel(KILLERS)}")
    counts: dict[str, int] = {}
    for res in results.values():
        counts[res.status] = counts.get(res.status, 0) + 1
    statuses = ["killed", "equivalent", "survived", "waived", "no build", "line gone", "timeout", "error",
             "no test"]
    say("", "mutants: " + ", ".join(f"{counts.get(s, 0)} {s}" for s in statuses),
        f"(results: {runner.rel(RESULTS)})")
    undecided = sum(counts.get(s, 0) for s in statuses[4:])
    bad = counts.get("survived", 0) + undecided + len(errors)
    say("mutants: FAILED" if bad else "mutants: OK")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
