#!/usr/bin/env python3
"""Sunfish-DSSS coverage report from a coverage run of dv/run_tests.py.

    python3 dv/coverage/report.py [--top PREFIX ...] BUILD_DIR
    python3 dv/coverage/report.py --check BUILD_DIR

Merges the tests/*/coverage.dat files of BUILD_DIR with verilator_coverage:
every unit bench test (line, branch and user coverage) and the tb_top tests
whose names start with a --top prefix (user coverage only). It then prints
line and branch coverage of rtl/ per unit and in total, the excluded points
with their reasons, the cover properties, the bins of the top-level
testbench's covergroups and the test plan rows. The run must be a whole
`run_tests.py --coverage` run of the present sources. Exits 1 when nothing can
be measured, when line or branch coverage of rtl/ is under 90% or when a
covergroup bin is missed. --check only exits 0 when BUILD_DIR holds such a
run. --partial takes a run that left tests out, prints the same report and
verdict, and exits 1 whatever the figures, because such a run measures
nothing. --self-test checks the verdict on made-up figures.
"""

from __future__ import annotations

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TARGET = 90.0
PLAN = ROOT / "doc" / "verification.rst"

# Excluded source regions: (regex opening the region, reason). A region runs
# from its opening line to the matching `endif.
EXCLUDED_REGIONS = [
    (re.compile(r"^\s*`ifndef\s+SYNTHESIS\b"),
     "assertion and checker code under `ifndef SYNTHESIS, not in the netlist"),
]

RECORD_RE = re.compile(r"^C '(.*)' (\d+)$")


def fail(msg: str) -> int:
    print(f"[coverage] FAILED: {msg}", flush=True)
    return 1


def parse_dat(path: Path) -> list[tuple[dict[str, str], int]]:
    points = []
    for num, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        m = RECORD_RE.match(line)
        if not m:
            raise ValueError(f"{path}:{num}: unparsed line")
        fields = {}
        for item in m.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(m.group(2))))
    return points


def excluded_lines(path: Path) -> dict[int, str]:
    """Line number -> reason, for every line inside an excluded region."""
    lines = path.read_text(errors="replace").splitlines()
    out: dict[int, str] = {}
    for pattern, reason in EXCLUDED_REGIONS:
        depth = 0
        for num, text in enumerate(lines, 1):
            if depth == 0 and pattern.match(text):
                depth = 1
                out[num] = reason
                continue
            if depth:
                out[num] = reason
                if re.match(r"^\s*`(ifdef|ifndef)\b", text):
                    depth += 1
                elif re.match(r"^\s*`endif\b", text):
                    depth -= 1
    return out


def covergroup_bin(fields: dict[str, str]) -> tuple[str, str, str]:
    """(covergroup, coverpoint, bin) of a covergroup point; Verilator names a
    covergroup declared in a class __vlAnonCG_<name>."""
    parts = fields.get("h", "").split(".")
    if len(parts) < 3:
        raise ValueError(f"covergroup point without a full name: {fields}")
    group = parts[0].removeprefix("__vlAnonCG_")
    return group, parts[1], ".".join(parts[2:])


def pct(hit: int, total: int) -> str:
    return f"{100.0 * hit / total:5.1f}%" if total else "  n/a "


def plan_rows() -> list[tuple[str, list[str]]]:
    """(feature, names in the test column) of the test plan table."""
    text = PLAN.read_text()
    start = text.find("Test plan\n---------")
    if start < 0:
        return []
    heading = re.compile(r"\n[^\n]+\n[-=~^]{3,}\n")
    following = heading.search(text, start + 1)
    section = text[start:following.start()] if following else text[start:]
    rows = []
    for chunk in re.split(r"\n   \* - ", section)[1:]:
        cells = re.split(r"\n     - ", chunk)
        if len(cells) < 2:
            continue
        feature = " ".join(cells[0].split())
        if feature == "Feature or corner case":
            continue
        rows.append((feature, re.findall(r"``([A-Za-z0-9_.+-]+)``", cells[1])))
    return rows


def target_misses(line: tuple[int, int], branch: tuple[int, int],
                  bins: dict[tuple[str, str, str], int]) -> list[str]:
    """Why the run misses the target, empty when it is met. line and branch are
    (hit, total) of rtl/ after the exclusions; bins maps every covergroup bin to
    its hit count."""
    misses = []
    for name, (hit, total) in (("line", line), ("branch", branch)):
        if total == 0:
            misses.append(f"no {name} point of rtl/ measured")
        elif 100.0 * hit / total < TARGET:
            misses.append(f"{name} coverage {100.0 * hit / total:.1f}% is under {TARGET:.0f}%")
    if not bins:
        misses.append("no covergroup bin measured")
    missed = sorted(".".join(key) for key, count in bins.items() if not count)
    if missed:
        misses.append(f"{len(missed)} covergroup bin(s) missed: " + ", ".join(missed))
    return misses


def self_test() -> int:
    """Check target_misses on made-up figures."""
    hit_bins = {("cg", "cp", "a"): 3, ("cg", "cp", "b"): 1}
    cases = [
        ("every figure met", (95, 100), (90, 100), hit_bins, 0),
        ("line under target", (89, 100), (95, 100), hit_bins, 1),
        ("branch under target", (95, 100), (899, 1000), hit_bins, 1),
        ("one bin missed", (95, 100), (95, 100), {**hit_bins, ("cg", "cp", "c"): 0}, 1),
        ("no bins", (95, 100), (95, 100), {}, 1),
        ("no branch points", (95, 100), (0, 0), hit_bins, 1),
        ("all three missed", (10, 100), (10, 100), {("cg", "cp", "a"): 0}, 3),
    ]
    failed = 0
    for name, line, branch, bins, expected in cases:
        got = target_misses(line, branch, bins)
        ok = len(got) == expected
        failed += not ok
        print(f"[coverage] self-test {'pass' if ok else 'FAIL'}: {name}: "
              f"{len(got)} miss(es), expected {expected}" + (f" ({'; '.join(got)})" if got else ""))
    print(f"[coverage] self-test: {len(cases) - failed} of {len(cases)} cases passed")
    return 1 if failed else 0


def load_runner(build: Path):
    """dv/run_tests.py, reading and writing under build."""
    os.environ["SNF_BUILD"] = str(build)
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests
    return run_tests


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--check", action="store_true",
                    help="exit 0 only when BUILD_DIR holds a whole coverage run of these sources")
    ap.add_argument("--top", action="append", default=[], metavar="PREFIX",
                    help="take the covergroups of the tb_top tests named PREFIX... (repeatable)")
    ap.add_argument("--partial", action="store_true",
                    help="take a run that left tests out; the verdict is printed and the exit is 1")
    ap.add_argument("--self-test", action="store_true",
                    help="check the target verdict on made-up figures and exit")
    ap.add_argument("build", metavar="BUILD_DIR", nargs="?")
    args = ap.parse_args()
    if args.self_test:
        return self_test()
    if not args.build:
        ap.error("BUILD_DIR is required")
    build = Path(args.build).resolve()
    runner = load_runner(build)

    # Check that the data comes from a whole run of the present sources
    stamp, why = runner.read_stamp(runner.TEST_DIR / runner.STAMP_NAME)
    if args.check:
        print(f"[coverage] {why}" if why else
              f"[coverage] {runner.rel(runner.TEST_DIR)} holds a whole coverage run of these sources")
        return 0 if stamp else 1
    if stamp is None and args.partial and why == "the recorded coverage run left tests out":
        stamp = json.loads((runner.TEST_DIR / runner.STAMP_NAME).read_text())
        print("[coverage] partial run: the report below is not a coverage result")
    elif stamp is None:
        return fail(why)
    results: dict[str, bool] = stamp["verdicts"]

    # Take every unit bench test and the chosen tb_top tests
    listed, errors = runner.parse_all()
    if errors:
        return fail("test lists: " + "; ".join(errors))
    benches = defaultdict(list)
    dats, top_dats = [], []
    for t in listed:
        benches[t.bench].append(t.name)
        if args.partial and t.name not in results:
            continue
        dat = runner.TEST_DIR / t.name / "coverage.dat"
        if t.bench == "tb_top":
            if any(t.name.startswith(prefix) for prefix in args.top):
                top_dats.append(dat)
        elif runner.coverage_flags_for(t.bench):
            dats.append(dat)
    # A failed test may stop before its data is written; a passed one may not
    missing = [d for d in dats + top_dats if not d.is_file()]
    lost = [d for d in missing if results.get(d.parent.name)]
    if lost:
        return fail(f"{len(lost)} passed test(s) left no coverage.dat, first {runner.rel(lost[0])}")
    if missing:
        print(f"[coverage] {len(missing)} failed test(s) left no coverage.dat: "
              + ", ".join(d.parent.name for d in missing))
    dats = [d for d in dats if d.is_file()]
    top_dats = [d for d in top_dats if d.is_file()]
    if not dats:
        return fail(f"no unit bench coverage.dat under {runner.rel(runner.TEST_DIR)}")
    if args.top and not top_dats:
        return fail(f"no tb_top test starts with {' or '.join(args.top)}")
    top_build = bool(top_dats)
    dats += top_dats
    print(f"[coverage] merging {len(dats)} coverage.dat files ({len(top_dats)} from tb_top)",
          flush=True)

    # Merge the runs
    out_dir = build / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    try:
        proc = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, dats)],
                              capture_output=True, text=True)
    except OSError as exc:
        return fail(f"verilator_coverage: {exc}")
    if proc.returncode != 0 or not merged.is_file():
        return fail(f"verilator_coverage --write exited {proc.returncode}: {proc.stderr.strip()}")
    try:
        points = parse_dat(merged)
    except ValueError as exc:
        return fail(str(exc))

    # Fold instances: a point of the source is hit when any instance hits it
    folded: dict[tuple, int] = defaultdict(int)
    users: dict[str, int] = defaultdict(int)
    bins: dict[tuple[str, str, str], int] = defaultdict(int)
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "covergroup":
            try:
                bins[covergroup_bin(fields)] += count
            except ValueError as exc:
                return fail(str(exc))
            continue
        if kind not in ("line", "branch", "user") or not path:
            continue
        if kind == "user":
            if path.startswith("rtl/"):
                users[f"{path}:{fields.get('l')} {fields.get('o', '')}".strip()] += count
            continue
        if not path.startswith("rtl/"):
            continue
        key = (path, kind, int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""),
               fields.get("S", ""))
        folded[key] += count
    if not folded:
        return fail("no line or branch point of rtl/ in the merged data")

    # Apply the exclusions
    exclusions: dict[str, dict[int, str]] = {}
    counts: dict[str, dict[str, list[int]]] = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    dropped: dict[tuple[str, str], int] = defaultdict(int)
    missed: list[str] = []
    for (path, kind, line, _col, comment, _span), count in sorted(folded.items()):
        if path not in exclusions:
            source = ROOT / path
            if not source.is_file():
                return fail(f"{path} named in the data but not found")
            exclusions[path] = excluded_lines(source)
        reason = exclusions[path].get(line)
        if reason:
            dropped[(path, reason)] += 1
            continue
        counts[path][kind][1] += 1
        if count:
            counts[path][kind][0] += 1
        else:
            missed.append(f"{path}:{line} {kind} {comment}")

    # Per unit and total
    print("\n[coverage] rtl/ line and branch coverage, instances folded per source point")
    print(f"  {'file':32} {'line':>16} {'branch':>16}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(counts):
        row = counts[path]
        for kind in total:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        print(f"  {Path(path).name:32} {pct(*row['line'])} {row['line'][0]:4}/{row['line'][1]:<4}"
              f" {pct(*row['branch'])} {row['branch'][0]:4}/{row['branch'][1]:<4}")
    both = [total["line"][0] + total["branch"][0], total["line"][1] + total["branch"][1]]
    print(f"  {'total':32} {pct(*total['line'])} {total['line'][0]:4}/{total['line'][1]:<4}"
          f" {pct(*total['branch'])} {total['branch'][0]:4}/{total['branch'][1]:<4}")
    print(f"  line and branch points together: {pct(*both)} ({both[0]}/{both[1]})")

    # Exclusions
    print("\n[coverage] excluded points")
    if not dropped:
        print("  none")
    for (path, reason), n in sorted(dropped.items()):
        print(f"  {path}: {n} point(s): {reason}")

    # Points never hit
    missed_log = out_dir / "missed.txt"
    missed_log.write_text("\n".join(missed) + "\n")
    print(f"\n[coverage] {len(missed)} point(s) never hit, listed in {runner.rel(missed_log)}")

    # Cover properties
    print("\n[coverage] cover properties in rtl/")
    if not users:
        print("  none recorded (build without --coverage-user?)")
    for name, count in sorted(users.items()):
        print(f"  {'HIT ' if count else 'MISS'} {count:8} {name}")

    # Covergroups of the top-level testbench
    bins_hit = sum(1 for n in bins.values() if n)
    print("\n[coverage] covergroup bins of the top-level testbench (dv/top/tb_coverage.svh)")
    if top_build and not bins:
        return fail("tb_top coverage data holds no covergroup bin")
    if not bins:
        print("  not measured (no --top tests given)")
    for (group, point, name), count in sorted(bins.items()):
        print(f"  {'HIT ' if count else 'MISS'} {count:8} {group}.{point}.{name}")
    if bins:
        print(f"  {bins_hit}/{len(bins)} bins hit ({pct(bins_hit, len(bins)).strip()}), "
              f"missed bins are listed as MISS above")

    # Test plan cover points
    print("\n[coverage] test plan cover points (doc/verification.rst), hit when every listed test passed")
    rows = plan_rows()
    if not rows:
        return fail("no test plan table in doc/verification.rst")
    plan_hit = 0
    for feature, names in rows:
        tests = [t for n in names for t in (benches[n] if n in benches else [n])]
        state = [results.get(t) for t in tests]
        hit = bool(tests) and all(s is True for s in state)
        plan_hit += hit
        bad = [t for t, s in zip(tests, state) if s is not True]
        if not tests:
            note = "  (no test named)"
        elif len(bad) > 3:
            note = f"  ({len(bad)} of {len(tests)} tests not run or failed)"
        else:
            note = "" if hit else "  (" + ", ".join(
                f"{t}: {'not run' if results.get(t) is None else 'failed'}" for t in bad) + ")"
        print(f"  {'HIT ' if hit else 'MISS'} {feature[:70]}{note}")
    print(f"  {plan_hit}/{len(rows)} test plan cover points hit")

    # Targets
    line_pct = 100.0 * total["line"][0] / total["line"][1] if total["line"][1] else 0.0
    branch_pct = 100.0 * total["branch"][0] / total["branch"][1] if total["branch"][1] else 0.0
    print(f"\n[coverage] target: {TARGET:.0f}% of rtl/ lines and of rtl/ branches, every covergroup bin")
    print(f"[coverage] measured: line {line_pct:.1f}%, branch {branch_pct:.1f}%, "
          f"covergroup bins {bins_hit} of {len(bins)}")
    misses = target_misses(tuple(total["line"]), tuple(total["branch"]), bins)
    for miss in misses:
        print(f"[coverage] TARGET NOT MET: {miss}")
    if args.partial:
        return fail("partial run, the target is not judged on it")
    if misses:
        return fail(f"{len(misses)} target(s) not met")
    print("[coverage] target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
