#!/usr/bin/env python3
"""Sunfish-DSSS flow report summary."""

import argparse
import re
import sys

SUMMARY_ROW = re.compile(
    r"^(\S+)(?: \([^)]*\))?\s+(\S+)(?: \([^)]*\))?\s+(-?\d+(?:\.\d+)?)(?:\s+\(VIOLATED\))?\s*$")


NO_PATH_PS = 1e9


class ReportError(Exception):
    pass


def read_sections(path):
    sections = {}
    name = None
    try:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                line = line.rstrip("\n")
                if line.startswith("== "):
                    name = line[3:].strip()
                    sections[name] = []
                elif name is not None:
                    sections[name].append(line)
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from error
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"section '{name}' is missing")
    return sections[name]


def value(sections, name, key):
    for line in section(sections, name):
        fields = line.split()
        if len(fields) == 2 and fields[0] == key:
            try:
                return float(fields[1])
            except ValueError as error:
                raise ReportError(f"'{name}' {key}: cannot parse '{fields[1]}'") from error
    raise ReportError(f"'{name}' has no {key} line")


def worst_endpoints(sections, corner):
    name = f"worst endpoints {corner}"
    rows = []
    for line in section(sections, name):
        match = SUMMARY_ROW.match(line.strip())
        if match and match.group(1) != "Startpoint":
            rows.append((match.group(1), match.group(2), float(match.group(3))))
    if not rows:
        raise ReportError(f"'{name}' lists no path")
    return rows[:5]


def slack_line(sections, check, corner):
    worst = value(sections, f"{check} {corner}", "worst_slack_ps")

    # Treat an unbounded slack as a failure, because OpenSTA reports one when
    # no path of that check is timed.
    if not abs(worst) < NO_PATH_PS:
        raise ReportError(f"'{check} {corner}' times no path (worst slack {worst:g} ps)")
    tns = value(sections, f"{check} {corner}", "tns_ps")
    wns = min(worst, 0.0)
    verdict = "met" if worst >= 0 else "VIOLATED"
    return (f"{check:5} {corner}: WNS {wns:8.1f} ps  TNS {tns:10.1f} ps  "
            f"(worst slack {worst:+.1f} ps, {verdict})")


def summarize(args):
    sections = read_sections(args.report)
    lines = [f"{args.design} {args.stage} summary ({args.report})"]
    misses = []

    for corner in args.corners:
        checks = ("setup", "hold") if args.stage == "pnr" else ("setup",)
        for check in checks:
            lines.append(slack_line(sections, check, corner))
            if value(sections, f"{check} {corner}", "worst_slack_ps") < 0:
                misses.append(f"{check} slack at {corner}")

    cells = int(value(sections, "size", "cells"))
    macros = int(value(sections, "size", "macros"))
    cell_area = value(sections, "size", "cell_area_um2")
    macro_area = value(sections, "size", "macro_area_um2")
    lines.append(f"cells {cells}, macros {macros}, "
                 f"area {cell_area:.1f} um2 cells + {macro_area:.1f} um2 macros")

    if args.stage == "pnr":
        width = value(sections, "floorplan", "die_width_um")
        height = value(sections, "floorplan", "die_height_um")
        utilization = value(sections, "floorplan", "utilization_pct")
        lines.append(f"die {width:.1f} x {height:.1f} um, utilization {utilization:.1f}%")
        nets = int(value(sections, "routing", "nets"))
        routed = int(value(sections, "routing", "routed_nets"))
        drc = int(value(sections, "routing", "drc_violations"))
        lines.append(f"routed nets {routed} of {nets}, router DRC violations {drc}")
        if routed != nets:
            misses.append(f"{nets - routed} nets not routed")
        if drc != 0:
            misses.append(f"{drc} router DRC violations")

    lines.append(f"worst setup endpoints at {args.corners[0]}:")
    for start, end, slack in worst_endpoints(sections, args.corners[0]):
        lines.append(f"  {slack:9.1f} ps  {start} -> {end}")

    # A layout must close on every count
    if args.stage == "pnr":
        lines.append("layout " + ("MISSED: " + ", ".join(misses) if misses else "closed"))
    return lines, args.stage == "pnr" and bool(misses)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--stage", choices=("synth", "pnr"), required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("report")
    args = parser.parse_args()
    try:
        lines, missed = summarize(args)
    except ReportError as error:
        print(f"[{args.stage}] FAILED: {args.report}: {error}", file=sys.stderr)
        return 1
    print("\n".join(lines))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
