#!/usr/bin/env python3
# Sunfish-DSSS mutant draw

from __future__ import annotations

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402

ROOT = run.ROOT
runner = run.runner
DRAW_DIR = run.WORK / "draw"

# Units ready for a draw: RTL files and test list
UNITS = {
    "snf_code": (["rtl/snf_code*.sv"], "dv/unit/code.tests"),
    "snf_frontend": (["rtl/snf_frontend*.sv"], "dv/unit/frontend.tests"),
    "snf_carrier": (["rtl/snf_carrier*.sv"], "dv/unit/carrier.tests"),
    "snf_acq": (["rtl/snf_acq*.sv"], "dv/unit/acq.tests"),
    "snf_interp_finger": (["rtl/snf_interp.sv", "rtl/snf_farrow.sv", "rtl/snf_finger*.sv"],
                          "dv/unit/interp_finger.tests"),
    "snf_symbol": (["rtl/snf_symbol*.sv"], "dv/unit/symbol.tests"),
    "snf_burst": (["rtl/snf_burst*.sv"], "dv/unit/burst.tests"),
    "snf_dwell": (["rtl/snf_dwell*.sv"], "dv/unit/dwell.tests"),
    "snf_out": (["rtl/snf_out*.sv"], "dv/unit/out.tests"),
    "snf_regs": (["rtl/snf_regs.sv"], "dv/unit/regs.tests"),
}

OPERATORS = ["add_sub", "invert", "eq_ne", "lt_le", "gt_ge", "and_or", "constant", "index",
             "drop_term", "swap_ternary", "reset_value"]

CONTROL_WORDS = {"valid", "ready", "busy", "done", "start", "stop", "load", "hold", "reload",
                 "strobe", "running", "clear", "flush", "skip", "discard", "grant", "req",
                 "pointer", "count", "pos", "trigger", "freeze", "centre", "stepping",
                 "crossing", "accept", "enable", "state", "last", "first", "pending", "ok",
                 "legal", "flight"}
DECLARATION = re.compile(
    r"(module|endmodule|import|parameter|localparam|input|output|inout|logic|wire|reg|int|"
    r"integer|longint|bit|genvar|typedef|function|endfunction|task|endtask|real|string|"
    r"\w+_t)\b")
LOGIC_OPS = re.compile(r"==|!=|<=|>=|&&|\|\||(?<![<>=!])<(?![<=])|(?<![<>=-])>(?![>=])|!(?!=)")
BINARY_BEFORE = re.compile(r"[\w)\]}]")
LITERAL = re.compile(r"(\d+)'([sS]?)([dbhDBH])([0-9a-fA-F_]+)|'\((\d+)\)|\b(\d+)\b(?!')")


# --------------------------------------------------------------------------
# Lines


def bracket_mask(code: str) -> list[bool]:
    """True inside [...] and inside a cast width such as (W-1)'(...)."""
    mask = [False] * len(code)
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        mask[i] = depth > 0
        if ch == "]":
            depth = max(0, depth - 1)
    for m in re.finditer(r"\(([^()]*)\)'", code):
        for i in range(m.start(), m.end()):
            mask[i] = True
    return mask


def depth_map(code: str) -> list[int]:
    depths, depth = [], 0
    for ch in code:
        if ch in ")]}":
            depth -= 1
        depths.append(depth)
        if ch in "([{":
            depth += 1
    return depths


def close_paren(code: str, start: int) -> int:
    """Index of the ')' closing the '(' at start, or -1 on this line."""
    depth = 0
    for i in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[i], 0)
        if depth == 0:
            return i
    return -1


def assignment(code: str, pos: int) -> tuple[int, int] | None:
    """Span of the first '=' or '<=' outside brackets from pos."""
    depths = depth_map(code)
    for i in range(pos, len(code)):
        if depths[i] != depths[pos] or code[i] != "=":
            continue
        if code[i - 1] in "=!>" or code[i + 1:i + 2] == "=":
            continue
        return (i - 1, i + 1) if code[i - 1] == "<" else (i, i + 1)
    return None


def parse(code: str) -> dict | None:
    """Regions of a statement line where faults may go, or None if it has none."""
    info = {"regions": [], "kind": "", "target": "", "assign": None, "complete": True}
    pos = len(code) - len(code.lstrip())

    # Strip the block, condition and case label prefixes
    while pos < len(code):
        pos += len(code[pos:]) - len(code[pos:].lstrip())
        rest = code[pos:]
        m = re.match(r"(end|else|begin|always_comb)\b\s*", rest)
        if m:
            pos += m.end()
            continue
        m = re.match(r"(always_ff\s*@|if|for|case)\s*\(", rest)
        if m:
            if m.group(1) == "for" and "genvar" in rest:
                return None
            close = close_paren(code, pos + m.end() - 1)
            if not m.group(1).startswith("always_ff"):
                info["kind"] = info["kind"] or m.group(1)
                info["regions"].append((pos + m.end(), close if close >= 0 else len(code)))
            if close < 0:
                info["complete"] = False
                return info
            pos = close + 1
            continue
        m = re.match(r"[\w']+\s*:(?!:)\s*", rest)
        if m:
            info["kind"] = info["kind"] or "case"
            pos += m.end()
            continue
        break
    rest = code[pos:].strip()
    if not rest or rest.startswith(":"):
        return info if info["kind"] in ("if", "for") and ":" not in rest else None
    if DECLARATION.match(rest) or rest.startswith((".", ")", "`", "/", "#")):
        return None

    # Take the expression of a return or an assignment
    pos += len(code[pos:]) - len(code[pos:].lstrip())
    if rest.startswith("return"):
        start = pos + len("return")
    else:
        if rest.startswith("assign"):
            pos += len("assign") + len(rest[6:]) - len(rest[6:].lstrip())
        span = assignment(code, pos)
        if span is None:
            return None
        info["target"] = code[pos:span[0]].strip()
        start = span[1]
    end = code.rfind(";")
    if end < start:
        end = len(code)
        info["complete"] = False
    info["assign"] = (start, end)
    info["regions"].append((start, end))
    info["kind"] = info["kind"] or "assign"
    return info


def closed(text: str) -> bool:
    """True when a statement that starts on a line ends within text."""
    if depth_map(text + " ")[-1] != 0:
        return False
    text = text.rstrip()
    if text.endswith((";", "begin", "end")):
        return True
    return bool(re.match(r"\s*(end\s+)?(else\s+)?(if|case|for)\b.*\)$", text))


def binary_ops(code: str, region: tuple[int, int], mask: list[bool], ops: tuple[str, ...],
               top_only: bool = False) -> list[tuple[int, int]]:
    """Spans of binary operators in a region, outside brackets and cast widths."""
    spans = []
    depths = depth_map(code)
    base = depths[region[0]] if region[0] < len(code) else 0
    i = region[0]
    while i < region[1]:
        hit = next((op for op in ops if code.startswith(op, i)), None)
        if hit is None or mask[i] or (top_only and depths[i] != base):
            i += 1
            continue
        before = code[:i].rstrip()
        after = code[i + len(hit):i + len(hit) + 1]
        single = len(hit) == 1
        if (before and BINARY_BEFORE.match(before[-1]) and not (single and after in hit + "=:>")
                and not (single and code[i - 1:i] in "+-&|<>!=")):
            spans.append((i, i + len(hit)))
            i += len(hit)
            continue
        i += len(hit)
    return spans


def ternary(code: str, region: tuple[int, int]) -> tuple[int, int] | None:
    """Positions of the top-level '?' and its ':' in a region."""
    depths = depth_map(code)
    base = depths[region[0]]
    question, nested = -1, 0
    for i in range(region[0], region[1]):
        if depths[i] != base:
            continue
        if code[i] == "?":
            if question < 0:
                question = i
            else:
                nested += 1
        elif code[i] == ":" and question >= 0:
            if nested == 0:
                return question, i
            nested -= 1
    return None


# --------------------------------------------------------------------------
# Operators, each returning (start, end, replacement) edits


def op_add_sub(code, info, mask):
    return [(s, e, "-" if code[s] == "+" else "+") for r in info["regions"]
            for s, e in binary_ops(code, r, mask, ("+", "-"))]


def op_eq_ne(code, info, mask):
    return [(m.start(), m.end(), "!=" if m.group() == "==" else "==") for r in info["regions"]
            for m in re.finditer(r"(?<![=!])(==|!=)(?!=)", code[:r[1]])
            if m.start() >= r[0] and not mask[m.start()]]


def op_lt_le(code, info, mask):
    return [(m.start(), m.end(), "<" if m.group() == "<=" else "<=") for r in info["regions"]
            for m in re.finditer(r"(?<![<])(<=|<)(?![<=])", code[:r[1]])
            if m.start() >= r[0] and not mask[m.start()]]


def op_gt_ge(code, info, mask):
    return [(m.start(), m.end(), ">" if m.group() == ">=" else ">=") for r in info["regions"]
            for m in re.finditer(r"(?<![>=-])(>=|>)(?![>=])", code[:r[1]])
            if m.start() >= r[0] and not mask[m.start()]]


def op_and_or(code, info, mask):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return [(s, e, swap[code[s:e]]) for r in info["regions"]
            for s, e in binary_ops(code, r, mask, ("&&", "||", "&", "|"))]


def op_constant(code, info, mask):
    edits = []
    for r in info["regions"]:
        for m in LITERAL.finditer(code, r[0], r[1]):
            if mask[m.start()] or (m.group(6) and code[m.start() - 1:m.start()] == "'"):
                continue
            if m.group(1):
                width, base, digits = int(m.group(1)), m.group(3).lower(), m.group(4)
                value = int(digits.replace("_", ""), {"d": 10, "b": 2, "h": 16}[base])
                value = value + 1 if value + 1 < 2 ** width else value - 1
                text = {"d": str(value), "b": format(value, "b"), "h": format(value, "x")}[base]
                edits.append((m.start(), m.end(), f"{width}'{m.group(2)}{m.group(3)}{text}"))
            elif m.group(5):
                edits.append((m.start(), m.end(), f"'({int(m.group(5)) + 1})"))
            else:
                edits.append((m.start(), m.end(), str(int(m.group(6)) + 1)))
    return edits


def op_index(code, info, mask):
    edits = []
    for r in info["regions"]:
        for m in re.finditer(r"\[([^\[\]:]+)\]", code[:r[1]]):
            inner = m.group(1).strip()
            if m.start() < r[0] or (m.start() > 0 and mask[m.start() - 1]):
                continue
            if inner.isdigit():
                new = str(int(inner) + 1)
            elif re.search(r"-\s*1$", inner):
                new = re.sub(r"\s*-\s*1$", "", inner)
            elif re.search(r"\+\s*(\d+)$", inner):
                new = re.sub(r"(\d+)$", lambda d: str(int(d.group(1)) + 1), inner)
            else:
                new = f"{inner} + 1"
            edits.append((m.start(1), m.end(1), new))
    return edits


def op_drop_term(code, info, mask):
    if not info["complete"]:
        return []
    edits = []
    ops = ("&&", "||", "+", "-", "&", "|", "^")
    for r in info["regions"]:
        spans = binary_ops(code, r, mask, ops, top_only=True)
        bounds = sorted(spans + [(q, q + 1) for q in (ternary(code, r) or ())])
        for s, e in spans:
            stop = next((b for b, _ in bounds if b > s), r[1])
            left = len(code[:s].rstrip())
            edits.append((left, len(code[:stop].rstrip()), ""))
    return edits


def op_swap_ternary(code, info, mask):
    if not info["complete"]:
        return []
    edits = []
    for r in info["regions"]:
        found = ternary(code, r)
        if found:
            q, c = found
            yes, no = code[q + 1:c].strip(), code[c + 1:r[1]].strip()
            if ternary(code, (c + 1, r[1])):
                no = f"({no})"
            edits.append((q, r[1], f"? {no} : {yes}"))
    return edits


def op_invert(code, info, mask):
    if not info["complete"]:
        return []
    edits = []
    if info["kind"] == "if":
        first = info["regions"][0]
        edits.append((first[0], first[1], f"!({code[first[0]:first[1]].strip()})"))
    if info["assign"]:
        start, end = info["assign"]
        found = ternary(code, info["assign"])
        if found:
            edits.append((start, found[0], f" !({code[start:found[0]].strip()}) "))
        elif LOGIC_OPS.search(code[start:end]):
            edits.append((start, end, f" !({code[start:end].strip()})"))
    return edits


def op_reset_value(code, info, mask):
    if not info.get("reset") or not info["assign"]:
        return []
    start, end = info["assign"]
    value = code[start:end].strip()
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    return [(start, end, " " + flips.get(value, "'0"))]


def faults(code: str, info: dict) -> dict[str, list[str]]:
    """New text of every applicable fault, by operator."""
    mask = bracket_mask(code)
    found = {}
    seen = {code.strip()}
    for name in ["reset_value"] + OPERATORS[:-1]:
        texts = []
        for s, e, rep in globals()[f"op_{name}"](code, info, mask):
            new = (code[:s] + rep + code[e:]).strip()
            if new not in seen:
                texts.append(new)
                seen.add(new)
        if texts:
            found[name] = texts
    return found


def classify(info: dict, code: str) -> str:
    if info["kind"] in ("if", "for", "case"):
        return "control"
    words = [w for w in re.split(r"[_.\s\d]+", info["target"].split("[")[0]) if w]
    while words and words[-1] in ("r", "nxt", "q"):
        words.pop()
    if words and words[-1] in CONTROL_WORDS:
        return "control"
    if any(LOGIC_OPS.search(code[s:e]) for s, e in info["regions"]):
        return "control"
    return "datapath"


def candidates(path: Path) -> list[dict]:
    """Lines of one RTL file that can take a fault, with class and faults."""
    lines = path.read_text().splitlines()
    if any("Generated by" in line for line in lines[:5]):
        return []
    codes = [raw.split("//")[0].rstrip() for raw in lines]
    found = []
    skip_depth = 0
    enum_open = False
    reset_depth = 0
    statement_end = 0
    statement_class = ""
    for number, code in enumerate(codes, 1):
        stripped = code.strip()

        # Skip the members of an enum, which read as unfinished assignments
        if enum_open or re.search(r"\benum\b", stripped):
            enum_open = "}" not in stripped
            continue

        # Skip assertions and comments
        if re.match(r"`ifn?def\s+SYNTHESIS", stripped) or skip_depth:
            skip_depth += stripped.startswith("`if") - stripped.startswith("`endif")
            continue
        if not stripped or stripped.startswith(("/*", "*")):
            continue

        # Track the reset branch of a block
        in_reset = reset_depth > 0
        for word in re.findall(r"\b(begin|end)\b", code) if reset_depth else []:
            reset_depth += 1 if word == "begin" else -1
            if reset_depth == 0:
                in_reset = False
                break
        if re.search(r"\bif\s*\(\s*!i_rst_n\b", code):
            in_reset = True
            reset_depth = 1 if code.endswith("begin") else 0

        # Parse a statement, or take the next line of one as a whole
        if number <= statement_end:
            indent = len(code) - len(code.lstrip())
            info = {"regions": [(indent, len(code))], "kind": "more", "target": "",
                    "assign": None, "complete": False}
            kind = statement_class
        else:
            info = parse(code)
            if info is None:
                continue
            last = number
            while last < len(codes) and not closed(" ".join(codes[number - 1:last])):
                last += 1
            kind = classify(info, code)
            if last > number:
                full = " ".join(c.strip() for c in codes[number - 1:last])
                whole = parse(full)
                kind = classify(whole, full) if whole else kind
                statement_end, statement_class = last, kind
        info["reset"] = in_reset
        options = faults(code, info)
        if options:
            found.append({"file": runner.rel(path), "line": number, "class": kind,
                          "old": stripped, "faults": options})
    return found


# --------------------------------------------------------------------------
# Draw


def random_source(seed: int, label: str) -> Path:
    """A file of bytes made from the seed and a label, for shuf --random-source."""
    DRAW_DIR.mkdir(parents=True, exist_ok=True)
    data = b"".join(hashlib.sha256(f"{seed}/{label}/{i}".encode()).digest() for i in range(2048))
    path = DRAW_DIR / hashlib.sha256(f"{seed}/{label}".encode()).hexdigest()[:16]
    path.write_bytes(data)
    return path


def shuf(items: list[str], count: int, seed: int, label: str) -> list[str]:
    source = random_source(seed, label)
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(items) + "\n", capture_output=True, text=True,
                          check=True)
    return proc.stdout.splitlines()


def unit_tests(tests_file: str) -> list[runner.Test]:
    tests, errors = runner.parse_tests(ROOT / tests_file)
    if errors:
        raise SystemExit("\n".join(errors))

    # Leave out the known failures, which can neither pass the baseline nor kill a row
    known, errors = runner.parse_known_failing(runner.KNOWN_FAILING_LIST)
    if errors:
        raise SystemExit("\n".join(errors))
    tests = [t for t in tests if t.name not in known]
    return [t for t in tests if t.bench != runner.SCRIPT_BENCH]


def main() -> int:
    ap = argparse.ArgumentParser(description="Draw mutant lines of one unit into the table.")
    ap.add_argument("--unit", required=True, choices=sorted(UNITS))
    ap.add_argument("--count", type=int, required=True, help="lines to draw")
    ap.add_argument("--seed", type=int, required=True, help="seed of shuf's random source")
    ap.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
    args = ap.parse_args()

    patterns, tests_file = UNITS[args.unit]
    rows = run.read_rows()
    drawn = any(r["unit"] == args.unit and r["seed"] == str(args.seed) for r in rows)
    if drawn and not args.dry_run:
        raise SystemExit(f"seed {args.seed} was already drawn for {args.unit}")

    # Collect the lines of each class
    pool: dict[str, list[dict]] = {"control": [], "datapath": []}
    files = sorted({path for pattern in patterns for path in ROOT.glob(pattern)})
    for path in files:
        for c in candidates(path):
            pool[c["class"]].append(c)
    print(f"[draw] {args.unit}: {len(files)} file(s), {len(pool['control'])} control and "
          f"{len(pool['datapath'])} datapath lines that take a fault")

    # Keep the table as close as possible to half control lines
    total = len(rows) + args.count
    control = sum(r["class"] == "control" for r in rows)
    shares = {"control": min(args.count, max(0, (total + 1) // 2 - control))}
    shares["datapath"] = args.count - shares["control"]

    # Check that the unit's own tests pass before any row is added
    tests = unit_tests(tests_file)
    if not args.dry_run:
        base = run.run_baseline(tests, run.MAX_JOBS)
        if base.failed or not tests:
            print(f"[draw] {args.unit}: tests fail on the clean copy, nothing drawn")
            return 1

    # Draw the lines, then a fault for each
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    new_rows = []
    for kind in ("control", "datapath"):
        by_key = {f"{c['file']}:{c['line']}": c for c in pool[kind]}
        for key in shuf(sorted(by_key, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))),
                        shares[kind], args.seed, f"{args.unit}/{kind}"):
            c = by_key[key]
            operator = shuf(sorted(c["faults"]), 1, args.seed, f"{key}/operator")[0]
            options = c["faults"][operator]
            new = options[int(shuf([str(i) for i in range(len(options))], 1, args.seed,
                                   f"{key}/{operator}")[0])]
            names = [t.name for t in tests
                     if c["file"] in run.filelist_sources(runner.find_filelist(t.bench)[0])]
            new_rows.append([f"M{next_id:02d}", args.unit, c["file"], str(c["line"]), kind,
                             operator, str(args.seed), ",".join(names), c["old"], new])
            next_id += 1

    for row in new_rows:
        print(f"[draw] {row[0]} {row[2]}:{row[3]} {row[4]} {row[5]}",
              f"    - {row[8]}", f"    + {row[9]}", sep="\n")
    if not args.dry_run:
        with open(run.TABLE, "a") as table:
            for row in new_rows:
                table.write("\t".join(row) + "\n")
        print(f"[draw] {len(new_rows)} row(s) appended to {runner.rel(run.TABLE)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
