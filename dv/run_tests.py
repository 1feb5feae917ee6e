#!/usr/bin/env python3
"""Sunfish-DSSS test runner (Python 3.11, standard library only).

Reads dv/tests.list (format in its header) and every dv/**/*.tests file in
the same format, builds each bench once with
Verilator into build/sim/<bench>/, runs the tests in parallel and closes with
'N passed, M failed'. Tests named in dv/known_failing.list ('name | reason')
still run; their failures do not count in M.

    python3 dv/run_tests.py [-k SUBSTRING ...] [--list] [-j N] [--save-times]

Run from anywhere; everything runs with the repository root as cwd.
"""

from __future__ import annotations

import argparse
import concurrent.futures as cf
import hashlib
import heapq
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
TESTS_LIST = DV / "tests.list"
KNOWN_FAILING_LIST = DV / "known_failing.list"
TIMES_LIST = DV / "test_times.tsv"
BUILD_KEY = "build:"  # a bench's build time in TIMES_LIST, e.g. build:tb_top
# SNF_BUILD moves the build and work folders, so two runs can share a tree
BUILD_DIR = Path(os.environ.get("SNF_BUILD", ROOT / "build")).resolve()
SIM_DIR = BUILD_DIR / "sim"
TEST_DIR = BUILD_DIR / "tests"

# One compiler cache for every build of the tree (tests, coverage, mutants),
# so a C++ file that Verilator writes again unchanged is not compiled again
CCACHE_DIR = ROOT / "build" / "ccache"

# Per step of a test (pre, simulation, post). The benches stop a hung run on
# their own cycle watchdogs, so this only catches a stuck process, and it leaves
# room for the longest tests on a loaded two-core machine.
TEST_TIMEOUT_S = 1200
BUILD_TIMEOUT_S = 1800
MAX_PARALLEL_BUILDS = 4
LOG_TAIL_LINES = 25

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-O2",
    # An elaboration-time $error (e.g. a RAM shape with no implementation) is
    # a USERERROR warning to Verilator; -Wno-fatal would let the build go on.
    "-Werror-USERERROR",
]
# SNF_VERILATOR_EXTRA adds flags to every build; each simulation then writes
# its coverage.dat in its work folder.
VERILATOR_EXTRA = shlex.split(os.environ.get("SNF_VERILATOR_EXTRA", ""))

# Coverage builds (--coverage). Line coverage takes tb_top over 20 minutes to
# compile, so tb_top gets user coverage alone, for its covergroups. tb_plant
# holds no RTL and is built as usual.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user",
                  "--output-split", "4000", "--output-split-cfuncs", "400"]
COVERAGE_TOP_FLAGS = ["--coverage-user"]
PLAIN_BENCHES = {"tb_plant"}
COVERAGE = False
STAMP_NAME = "coverage_run.json"

# A simulation log containing any of these fails the test.
FAIL_PATTERNS = [
    ("TEST FAILED", re.compile(r"TEST FAILED")),
    ("%Error", re.compile(r"%Error")),
    ("%Fatal", re.compile(r"%Fatal")),
    ("assertion failure", re.compile(r"Assertion failed|%Warning.*Assertion")),
    ("$fatal", re.compile(r"\$fatal")),
]
PASS_PATTERN = re.compile(r"TEST PASSED")

NAME_RE = re.compile(r"^[A-Za-z0-9_.+-]+$")
BENCH_RE = re.compile(r"^(tb_\w+|python)$")
# A test whose bench is 'python' runs its pre command only (a model self-test);
# its output must hold TEST PASSED like a simulation log.
SCRIPT_BENCH = "python"

_print_lock = threading.Lock()
_procs: set[subprocess.Popen] = set()
_procs_lock = threading.Lock()


def say(*lines: str) -> None:
    with _print_lock:
        for line in lines:
            print(line)
        sys.stdout.flush()


def rel(path: Path) -> str:
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


@dataclass
class Test:
    name: str
    bench: str
    seed: int
    plusargs: list[str]
    pre: str
    post: str
    where: str  # file:line


@dataclass
class Result:
    ok: bool
    reason: str = ""
    detail: list[str] | None = None
    seconds: float = 0.0


# --------------------------------------------------------------------------
# Lists


def split_columns(line: str) -> list[str]:
    """Split on '|' but not on an escaped '\\|'."""
    cols = re.split(r"(?<!\\)\|", line)
    return [c.strip().replace("\\|", "|") for c in cols]


def parse_tests(path: Path) -> tuple[list[Test], list[str]]:
    tests: list[Test] = []
    errors: list[str] = []
    if not path.is_file():
        return tests, [f"{rel(path)}: not found"]
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{rel(path)}:{num}"
        cols = split_columns(line)
        if len(cols) < 3 or len(cols) > 6:
            errors.append(f"{where}: expected 'name | bench | seed | plusargs | pre | post',"
                          f" got {len(cols)} column(s)")
            continue
        cols += [""] * (6 - len(cols))
        name, bench, seed_s, plusargs, pre, post = cols
        if not NAME_RE.match(name):
            errors.append(f"{where}: bad test name {name!r} (letters, digits, _ . + -)")
            continue
        if not BENCH_RE.match(bench):
            errors.append(f"{where}: bench {bench!r} is not a module name tb_<x>")
            continue
        try:
            seed = int(seed_s, 0)
        except ValueError:
            errors.append(f"{where}: seed {seed_s!r} is not an integer")
            continue
        if seed <= 0:
            # Verilator takes +verilator+seed+0 as 'pick a random seed'.
            errors.append(f"{where}: seed must be a positive integer (0 is a random seed)")
            continue
        try:
            args = shlex.split(plusargs)
        except ValueError as exc:
            errors.append(f"{where}: plusargs: {exc}")
            continue
        tests.append(Test(name, bench, seed, args, pre, post, where))
    return tests, errors


def parse_known_failing(path: Path) -> tuple[dict[str, str], list[str]]:
    known: dict[str, str] = {}
    errors: list[str] = []
    if not path.is_file():
        return known, errors
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        cols = [c.strip() for c in line.split("|", 1)]
        if len(cols) != 2 or not cols[0] or not cols[1]:
            errors.append(f"{rel(path)}:{num}: expected 'name | reason'")
            continue
        known[cols[0]] = cols[1]
    return known, errors


def test_lists() -> list[Path]:
    return [TESTS_LIST] + sorted(p for p in DV.rglob("*.tests") if p.is_file())


def parse_all() -> tuple[list[Test], list[str]]:
    tests: list[Test] = []
    errors: list[str] = []
    seen: set[str] = set()
    for path in test_lists():
        more, errs = parse_tests(path)
        errors += errs
        for t in more:
            if t.name in seen:
                errors.append(f"{t.where}: duplicate test name {t.name!r}")
                continue
            seen.add(t.name)
            tests.append(t)
    return tests, errors


def find_filelist(bench: str) -> tuple[Path | None, str]:
    hits = sorted(p for p in DV.rglob(f"{bench}.f") if p.is_file())
    if not hits:
        return None, f"no {bench}.f under dv/"
    if len(hits) > 1:
        return None, f"several {bench}.f under dv/: " + ", ".join(rel(h) for h in hits)
    return hits[0], ""


def source_bytes(filelist: Path, depth: int = 0) -> int:
    """Rough size of a bench: the bytes of the files its .f lists, following
    -f/-F. Used only to start the largest builds first."""
    total = 0
    try:
        lines = filelist.read_text(errors="replace").splitlines()
    except OSError:
        return 0
    tokens = [tok for line in lines for tok in line.split("//", 1)[0].split()]
    for i, tok in enumerate(tokens):
        prev = tokens[i - 1] if i else ""
        if prev in ("-f", "-F"):
            base = ROOT if prev == "-f" else filelist.parent
            if depth < 8:
                total += source_bytes(base / tok, depth + 1)
        elif not tok.startswith(("-", "+")) and (ROOT / tok).is_file():
            total += (ROOT / tok).stat().st_size
    return total


# --------------------------------------------------------------------------
# Processes


def child_env() -> dict[str, str]:
    env = dict(os.environ)
    # Keep an outer make's jobserver away from Verilator's own make.
    for var in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(var, None)
    return env


def build_env() -> dict[str, str]:
    """child_env with ccache behind Verilator's OBJCACHE, unless SNF_CCACHE=0."""
    env = child_env()
    if os.environ.get("SNF_CCACHE", "1") == "0" or shutil.which("ccache") is None:
        return env
    env["OBJCACHE"] = "ccache"
    env.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    env.setdefault("CCACHE_MAXSIZE", "8G")
    # Key on paths relative to the root, so copies of the tree share the cache.
    env["CCACHE_BASEDIR"] = str(ROOT)
    # Verilator compiles through a precompiled header (-include ...__pch.h.fast)
    # and writes every header just before the compile, so ccache must accept
    # both; it still hashes the contents of every file.
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env


def cache_note() -> str:
    if os.environ.get("SNF_CCACHE", "1") == "0":
        return "compiler cache off (SNF_CCACHE=0)"
    if shutil.which("ccache") is None:
        return "compiler cache off: ccache not found on PATH"
    return f"compiler cache {rel(Path(build_env()['CCACHE_DIR']))}"


def run_logged(cmd: list[str] | str, log: Path, timeout: float,
               shell: bool = False, env: dict[str, str] | None = None) -> tuple[int | None, float]:
    """Run cmd from the root, stdout+stderr to log. Returns (exit code, seconds);
    the exit code is None on a timeout (the whole process group is killed)."""
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"$ {cmd if shell else shlex.join(cmd)}\n")
        out.flush()
        proc = subprocess.Popen(cmd, shell=shell, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env or child_env(),
                                start_new_session=True)
        with _procs_lock:
            _procs.add(proc)
        try:
            rc: int | None = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_group(proc)
            proc.wait()
            rc = None
        finally:
            with _procs_lock:
                _procs.discard(proc)
    return rc, time.monotonic() - start


def kill_group(proc: subprocess.Popen) -> None:
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except (ProcessLookupError, PermissionError):
        pass


def tail(path: Path, n: int = LOG_TAIL_LINES) -> list[str]:
    try:
        lines = path.read_text(errors="replace").splitlines()
    except OSError:
        return [f"(no {rel(path)})"]
    return [f"    | {l}" for l in lines[-n:]] + [f"    (log: {rel(path)})"]


# --------------------------------------------------------------------------
# Coverage runs, test times and scheduling


def coverage_flags_for(bench: str) -> list[str]:
    """The flags a coverage run builds bench with."""
    if bench in PLAIN_BENCHES or bench == SCRIPT_BENCH:
        return []
    return COVERAGE_TOP_FLAGS if bench == "tb_top" else COVERAGE_FLAGS


def coverage_flags(bench: str) -> list[str]:
    return coverage_flags_for(bench) if COVERAGE else []


def source_digest() -> str:
    """SHA-256 of every file under rtl/ and dv/ and of the build flags."""
    digest = hashlib.sha256()
    digest.update(shlex.join(VERILATOR_FLAGS + VERILATOR_EXTRA + COVERAGE_FLAGS
                             + COVERAGE_TOP_FLAGS).encode())
    for top in ("rtl", "dv"):
        for path in sorted((ROOT / top).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts and path != TIMES_LIST:
                digest.update(rel(path).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def write_stamp(path: Path, digest: str, whole: bool, verdicts: dict[str, bool]) -> None:
    """Record a coverage run, so make coverage can use its data while the
    sources are unchanged."""
    path.write_text(json.dumps({"digest": digest, "whole": whole, "verdicts": verdicts},
                               indent=1, sort_keys=True) + "\n")


def read_stamp(path: Path) -> tuple[dict | None, str]:
    """The stamp of a whole coverage run of the present sources, or why not."""
    try:
        stamp = json.loads(path.read_text())
    except (OSError, ValueError):
        return None, f"no coverage run recorded in {rel(path)}"
    if not stamp.get("whole"):
        return None, "the recorded coverage run left tests out"
    if stamp.get("digest") != source_digest():
        return None, "rtl/, dv/ or the flags changed since the recorded coverage run"
    return stamp, ""


def read_times(path: Path) -> dict[str, float]:
    times: dict[str, float] = {}
    if not path.is_file():
        return times
    for raw in path.read_text().splitlines():
        cols = raw.split("\t")
        if raw.startswith("#") or len(cols) != 2:
            continue
        try:
            times[cols[0]] = float(cols[1])
        except ValueError:
            continue
    return times


def write_times(path: Path, times: dict[str, float], generated: bool = False) -> None:
    head = ("# Test and bench build times in seconds, written by\n"
            "# dv/run_tests.py --save-times. They only set the order of the runs,\n"
            "# longest first.\n") if generated else ""
    path.write_text(head + "".join(f"{name}\t{times[name]:.1f}\n" for name in sorted(times)))


def estimates(tests: list[Test], times: dict[str, float]) -> dict[str, float]:
    """Expected seconds per test. A test without a record is taken to be as
    long as the longest of its bench, so it starts early."""
    longest: dict[str, float] = {}
    for t in tests:
        if t.name in times:
            longest[t.bench] = max(longest.get(t.bench, 0.0), times[t.name])
    return {t.name: times.get(t.name, longest.get(t.bench, 60.0)) for t in tests}


class ReadyQueue:
    """Tests whose bench is built, handed out longest first."""

    def __init__(self, builds: int) -> None:
        self.heap: list[tuple[float, int, Test]] = []
        self.builds = builds
        self.count = 0
        self.closed = False
        self.cond = threading.Condition()

    def push(self, t: Test, seconds: float) -> None:
        with self.cond:
            self.count += 1
            heapq.heappush(self.heap, (-seconds, self.count, t))
            self.cond.notify()

    def build_done(self) -> None:
        with self.cond:
            self.builds -= 1
            self.cond.notify_all()

    def close(self) -> None:
        with self.cond:
            self.closed = True
            self.cond.notify_all()

    def pop(self) -> Test | None:
        with self.cond:
            while not self.heap and self.builds > 0 and not self.closed:
                self.cond.wait()
            if self.closed or not self.heap:
                return None
            return heapq.heappop(self.heap)[2]


# --------------------------------------------------------------------------
# Build and run


def build(bench: str, filelist: Path, jobs: int) -> Result:
    mdir = SIM_DIR / bench
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / f"V{bench}"
    binary.unlink(missing_ok=True)
    log = mdir / "build.log"
    if shutil.which("verilator") is None:
        return Result(False, "verilator not found on PATH")
    cmd = ["verilator", *VERILATOR_FLAGS, *VERILATOR_EXTRA, *coverage_flags(bench),
           "--top-module", bench,
           "-f", rel(filelist), "-j", str(jobs), "--Mdir", rel(mdir)]
    rc, secs = run_logged(cmd, log, BUILD_TIMEOUT_S, env=build_env())
    if rc is None:
        return Result(False, f"build timed out after {BUILD_TIMEOUT_S} s", tail(log), secs)
    if rc != 0:
        return Result(False, f"build failed (verilator exit {rc})", tail(log), secs)
    if not binary.is_file():
        return Result(False, f"build produced no {rel(binary)}", tail(log), secs)
    return Result(True, seconds=secs)


def judge_log(log: Path, rc: int) -> str:
    """Why a simulation (or model self-test) log fails, or '' if it passes.
    The first line, the command written by run_logged, is not judged."""
    text = log.read_text(errors="replace").split("\n", 1)[-1]
    found = [label for label, pat in FAIL_PATTERNS if pat.search(text)]
    if found:
        return "log has " + ", ".join(found)
    if rc != 0:
        return f"simulation exited {rc}"
    if not PASS_PATTERN.search(text):
        return "no TEST PASSED in the log"
    return ""


def run_test(t: Test) -> Result:
    start = time.monotonic()
    wd = TEST_DIR / t.name
    shutil.rmtree(wd, ignore_errors=True)
    wd.mkdir(parents=True)
    wdir = f"{wd}/"

    def subst(cmd: str) -> str:
        return cmd.replace("{dir}", wdir).replace("{seed}", str(t.seed))

    def done(ok: bool, reason: str = "", detail: list[str] | None = None) -> Result:
        return Result(ok, reason, detail, time.monotonic() - start)

    if t.pre:
        log = wd / "pre.log"
        rc, _ = run_logged(subst(t.pre), log, TEST_TIMEOUT_S, shell=True)
        if rc is None:
            return done(False, f"pre timed out after {TEST_TIMEOUT_S} s", tail(log))
        if rc != 0:
            return done(False, f"pre exited {rc}", tail(log))
    if t.bench == SCRIPT_BENCH:
        # A model self-test: its pre command is the test, judged like a log.
        if not t.pre:
            return done(False, "a python test needs a pre command")
        failure = judge_log(wd / "pre.log", 0)
        if failure:
            return done(False, failure, tail(wd / "pre.log"))
    else:
        binary = SIM_DIR / t.bench / f"V{t.bench}"
        cmd = [str(binary), f"+verilator+seed+{t.seed}", "+verilator+rand+reset+2",
               f"+seed={t.seed}", f"+dir={wdir}", *t.plusargs]
        if VERILATOR_EXTRA or coverage_flags(t.bench):
            cmd.append(f"+verilator+coverage+file+{wd}/coverage.dat")
        log = wd / "sim.log"
        rc, _ = run_logged(cmd, log, TEST_TIMEOUT_S)
        if rc is None:
            return done(False, f"simulation timed out after {TEST_TIMEOUT_S} s", tail(log))
        failure = judge_log(log, rc)
        if failure:
            return done(False, failure, tail(log))

    if t.post:
        log = wd / "post.log"
        rc, _ = run_logged(subst(t.post), log, TEST_TIMEOUT_S, shell=True)
        if rc is None:
            return done(False, f"post timed out after {TEST_TIMEOUT_S} s", tail(log))
        if rc != 0:
            return done(False, f"post exited {rc}", tail(log))
    return done(True)


def guarded(fn, *args) -> Result:
    """A runner bug must fail its test, not drop it from the count."""
    try:
        return fn(*args)
    except Exception as exc:  # noqa: BLE001
        return Result(False, f"runner error: {type(exc).__name__}: {exc}")


class Tally:
    def __init__(self, known: dict[str, str]) -> None:
        self.known = known
        self.passed = 0
        self.failed = 0
        self.known_failed = 0
        self.lock = threading.Lock()

    def report(self, t: Test, r: Result) -> None:
        with self.lock:
            if r.ok:
                self.passed += 1
                if t.name in self.known:
                    say(f"FIXED: {t.name}",
                        f"    ({r.seconds:.1f} s; it passes now: remove it from dv/known_failing.list)")
                else:
                    say(f"[pass] {t.name} ({r.seconds:.1f} s)")
            elif t.name in self.known:
                self.known_failed += 1
                say(f"KNOWN FAILING: {t.name} ({self.known[t.name]})", f"    got: {r.reason}")
            else:
                self.failed += 1
                say(f"[FAIL] {t.name}: {r.reason}", *(r.detail or []))


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-k", action="append", default=[], metavar="SUBSTRING",
                    help="run only tests whose name contains SUBSTRING (repeatable: any)")
    ap.add_argument("-x", action="append", default=[], metavar="SUBSTRING",
                    help="leave out tests whose name contains SUBSTRING (repeatable)")
    ap.add_argument("--list", action="store_true", help="list the selected tests and exit")
    ncpu = len(os.sched_getaffinity(0)) or 1
    ap.add_argument("-j", type=int, default=ncpu, metavar="N",
                    help=f"tests run in parallel (default: {ncpu})")
    ap.add_argument("--coverage", action="store_true",
                    help="build the benches with coverage and keep each test's coverage.dat")
    ap.add_argument("--save-times", action="store_true",
                    help=f"write the measured test times into {rel(TIMES_LIST)}")
    args = ap.parse_args()

    listed, errors = parse_all()
    tests = listed
    known, kerrors = parse_known_failing(KNOWN_FAILING_LIST)
    if args.k:
        tests = [t for t in tests if any(k in t.name for k in args.k)]
    if args.x:
        tests = [t for t in tests if not any(x in t.name for x in args.x)]

    if args.list:
        for t in tests:
            flag = "  (known failing)" if t.name in known else ""
            say(f"{t.name}  {t.bench}  seed={t.seed}  {shlex.join(t.plusargs)}{flag}")
        for e in errors + kerrors:
            say(f"error: {e}")
        say(f"{len(tests)} test(s)")
        return 1 if errors or kerrors else 0

    tally = Tally(known)
    for e in errors + kerrors:
        say(f"[FAIL] {e}")
        tally.failed += 1
    names = {t.name for t in listed}
    for name in sorted(set(known) - names):
        say(f"warning: dv/known_failing.list names {name}, which is in no test list")

    global COVERAGE
    COVERAGE = args.coverage
    digest = source_digest() if COVERAGE else ""
    stamp = TEST_DIR / STAMP_NAME
    stamp.unlink(missing_ok=True)

    estimate = estimates(tests, read_times(TIMES_LIST))
    scripts = [t for t in tests if t.bench == SCRIPT_BENCH]
    benches = sorted({t.bench for t in tests} - {SCRIPT_BENCH})
    by_bench = {b: [t for t in tests if t.bench == b] for b in benches}
    nbuild = max(1, min(MAX_PARALLEL_BUILDS, ncpu, len(benches)))
    jobs = max(1, args.j)
    say(f"{len(tests)} test(s) on {len(benches)} bench(es); "
        f"{nbuild} build(s) at a time, {jobs} test(s) at a time, longest first; {cache_note()}")
    if COVERAGE:
        say("coverage: unit benches with " + " ".join(COVERAGE_FLAGS) + ", tb_top with "
            + " ".join(COVERAGE_TOP_FLAGS))

    # Start first the benches whose build and tests take longest
    saved = read_times(TIMES_LIST)
    builds_known = [saved[BUILD_KEY + b] for b in benches if BUILD_KEY + b in saved]

    def bench_weight(b: str) -> float:
        times = [estimate[t.name] for t in by_bench[b]]
        build_time = saved.get(BUILD_KEY + b, max(builds_known, default=0.0))
        return build_time + max(max(times), sum(times) / jobs)

    TEST_DIR.mkdir(parents=True, exist_ok=True)
    ready = ReadyQueue(len(benches))
    for t in scripts:
        ready.push(t, estimate[t.name])
    seconds: dict[str, float] = {}
    verdicts: dict[str, bool] = {}

    def worker() -> None:
        while (t := ready.pop()) is not None:
            r = guarded(run_test, t)
            seconds[t.name] = r.seconds
            verdicts[t.name] = r.ok
            tally.report(t, r)

    def one_build(b: str) -> None:
        try:
            filelist, why = found[b]
            r = guarded(build, b, filelist, ncpu) if filelist else Result(False, why)
            if r.ok:
                say(f"[built] {b} ({r.seconds:.1f} s)")
                seconds[BUILD_KEY + b] = r.seconds
                for t in by_bench[b]:
                    ready.push(t, estimate[t.name])
                return
            if filelist is None:
                say(f"[FAIL] build {b}: {why}")
            else:
                say(f"[FAIL] build {b}: {r.reason}", *(r.detail or []))
            for t in by_bench[b]:
                verdicts[t.name] = False
                tally.report(t, Result(False, f"bench {b} failed to build"))
        finally:
            ready.build_done()

    found = {b: find_filelist(b) for b in benches}
    workers = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    try:
        for w in workers:
            w.start()
        with cf.ThreadPoolExecutor(nbuild) as builds:
            for b in sorted(benches, key=lambda b: (-bench_weight(b),
                                                    -source_bytes(found[b][0]) if found[b][0] else 0)):
                say(f"[build] {b} ({rel(found[b][0]) if found[b][0] else 'no file list'}) ...")
                builds.submit(one_build, b)
        for w in workers:
            while w.is_alive():
                w.join(0.5)
    except KeyboardInterrupt:
        ready.close()
        with _procs_lock:
            for p in list(_procs):
                kill_group(p)
        say("interrupted")
        return 130

    write_times(TEST_DIR / "times.tsv", seconds)
    if args.save_times:
        saved.update(seconds)
        write_times(TIMES_LIST, saved, generated=True)
        say(f"times of {len(seconds)} test(s) and build(s) saved in {rel(TIMES_LIST)}")
    if COVERAGE:
        whole = not (args.k or args.x) and len(verdicts) == len(tests)
        write_stamp(stamp, digest, whole, verdicts)

    ran = tally.passed + tally.failed + tally.known_failed
    if ran == 0:
        say("error: no test ran")
    if tally.known_failed:
        say(f"{tally.known_failed} known failing")
    say(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
