#!/usr/bin/env python3
"""Sunfish-DSSS netlist cell flattening for a Verilator build.

    python3 dv/netlist/flatten_cells.py NETLIST OUTPUT --models FILE ... [--check TOP]

Writes NETLIST again with every standard-cell instance replaced by the logic
of its cell: a combinational cell becomes one continuous assignment built from
the gate primitives of the platform's Verilog model, and a flop becomes a
clocked assignment. Macro instances, nets and ports are copied unchanged. A
whole-top netlist with a million cell instances is too large for Verilator
with one module instance per cell, and the flat form keeps the cell logic and
every net of the netlist. --check TOP runs a Yosys equivalence proof of the
output against the netlist with the cell models (for a unit-sized netlist
without macros).
"""

from __future__ import annotations

import argparse
import re
import subprocess
import sys
from pathlib import Path

PRIMITIVES = {"and": " & ", "or": " | ", "not": None, "buf": None}
# Clocked function of each flop cell of the netlist
FLOPS = {"DFFHQx4_ASAP7_75t_R": ("Q", ""), "DFFHQNx1_ASAP7_75t_R": ("QN", "~"),
         "DFFHQNx2_ASAP7_75t_R": ("QN", "~"), "DFFHQNx3_ASAP7_75t_R": ("QN", "~")}

MODULE_RE = re.compile(r"^\s*module\s+(\w+)\s*\(")
DIRECTION_RE = re.compile(r"^\s*(input|output)\s+([^;]+);")
GATE_RE = re.compile(r"^\s*(and|or|not|buf)\s*\(([^)]*)\)\s*;")
INSTANCE_RE = re.compile(r"^\s+([A-Za-z_]\w*)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\($")
PIN_RE = re.compile(r"^\s+\.(\w+)\((.*)\),?$")


def say(line: str) -> None:
    print(f"[flatten] {line}", flush=True)


def read_models(files: list[Path]) -> dict[str, dict[str, str]]:
    """Output expressions of every combinational cell, in its input pins."""
    cells: dict[str, dict[str, str]] = {}
    for path in files:
        name = None
        outputs: list[str] = []
        gates: dict[str, str] = {}
        for line in path.read_text(errors="replace").splitlines():
            match = MODULE_RE.match(line)
            if match:
                name, outputs, gates = match.group(1), [], {}
                continue
            if name is None:
                continue
            match = DIRECTION_RE.match(line)
            if match and match.group(1) == "output":
                outputs += [p.strip() for p in match.group(2).split(",")]
                continue
            match = GATE_RE.match(line)
            if match:
                kind = match.group(1)
                terms = [t.strip() for t in match.group(2).split(",")]
                inputs = [f"({t})" for t in terms[1:]]
                if kind == "not":
                    gates[terms[0]] = f"~{inputs[0]}"
                elif kind == "buf":
                    gates[terms[0]] = inputs[0]
                else:
                    gates[terms[0]] = PRIMITIVES[kind].join(inputs)
                continue
            if line.strip().startswith("endmodule"):
                if gates and outputs:
                    cells[name] = {out: expand(out, gates) for out in outputs}
                name = None
    return cells


def expand(signal: str, gates: dict[str, str]) -> str:
    """Substitute internal wires until only input pins remain."""
    if signal not in gates:
        return signal
    text = gates[signal]
    for _ in range(32):
        changed = False
        for wire, value in gates.items():
            pattern = re.compile(rf"\({re.escape(wire)}\)")
            if pattern.search(text):
                text = pattern.sub(lambda _: f"({value})", text)
                changed = True
        if not changed:
            return text
    raise SystemExit(f"[flatten] FAIL: cell logic of {signal} does not resolve")


def substitute(expression: str, pins: dict[str, str]) -> str:
    """Put the instance's nets in place of the cell's pins."""
    def net(match: re.Match) -> str:
        pin = match.group(1)
        if pin in ("1'b0", "1'b1"):
            return f"({pin})"
        if pin not in pins:
            raise KeyError(pin)
        return f"({pins[pin]})"
    return re.sub(r"\(([^()&|~ ]+)\)", net, expression)


def flatten(netlist: Path, output: Path, cells: dict[str, dict[str, str]]) -> tuple[int, int]:
    """Copy the netlist, replacing cell instances by their logic."""
    combinational = flops = 0
    clocked: list[str] = []
    clock = None
    with open(netlist, errors="replace") as source, open(output, "w") as target:
        lines = iter(source)
        for line in lines:
            stripped = line.rstrip("\n")
            match = INSTANCE_RE.match(stripped)
            cell = match.group(1) if match else None
            if cell not in cells and cell not in FLOPS:
                if stripped.strip().startswith("(*"):
                    continue
                if stripped.startswith("  wire "):
                    # Declare nets as variables, so that flops can drive them
                    line = line.replace("  wire ", "  logic ", 1)
                if stripped.strip() == "endmodule" and clocked:
                    # Emit the flops of this module in one clocked block
                    target.write(f"  always @(posedge {clock}) begin\n")
                    target.writelines(clocked)
                    target.write("  end\n")
                    clocked = []
                    clock = None
                target.write(line)
                continue

            # Read the pin connections of the instance
            pins: dict[str, str] = {}
            for pin_line in lines:
                pin_text = pin_line.rstrip("\n")
                if pin_text.strip() == ");":
                    break
                pin_match = PIN_RE.match(pin_text)
                if not pin_match:
                    raise SystemExit(f"[flatten] FAIL: unparsed pin line of {cell}: {pin_text[:120]}")
                pins[pin_match.group(1)] = pin_match.group(2)

            # Write the logic of the cell
            if cell in FLOPS:
                out_pin, invert = FLOPS[cell]
                if clock is None:
                    clock = pins["CLK"]
                elif pins["CLK"] != clock:
                    raise SystemExit(f"[flatten] FAIL: second clock {pins['CLK']} in one module")
                if out_pin in pins:
                    clocked.append(f"    {pins[out_pin]} <= {invert}({pins['D']});\n")
                flops += 1
                continue
            for out_pin, expression in cells[cell].items():
                if out_pin not in pins or not pins[out_pin]:
                    continue
                try:
                    value = substitute(expression, pins)
                except KeyError as missing:
                    raise SystemExit(f"[flatten] FAIL: {cell} has no connection for pin {missing}")
                target.write(f"  assign {pins[out_pin]} = {value};\n")
            combinational += 1
    return combinational, flops


def check(netlist: Path, output: Path, models: list[Path], top: str) -> bool:
    """Prove the flat form equivalent to the netlist with its cell models."""
    work = output.parent
    flops = work / "flatten_check_flops.v"
    flops.write_text("".join(
        f"module {cell} (output reg {pin}, input D, input CLK);\n"
        f"  always @(posedge CLK) {pin} <= {invert}D;\nendmodule\n"
        for cell, (pin, invert) in FLOPS.items()))
    # Drop the timing blocks and the flops' UDP tables, which Yosys does not parse
    stripped = work / "flatten_check_cells.v"
    text = "".join(m.read_text(errors="replace") for m in models)
    text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
    text = re.sub(r"\bprimitive\b.*?\bendprimitive\b", "", text, flags=re.S)
    stripped.write_text(text)
    model_files = str(stripped)
    script = work / "flatten_check.ys"
    script.write_text(f"""read_verilog {flops}
read_verilog {model_files}
read_verilog {netlist}
hierarchy -top {top}
proc
flatten
opt_clean
rename {top} gold
design -stash gold
read_verilog -sv {output}
hierarchy -top {top}
proc
opt_clean
rename {top} gate
design -copy-from gold -as gold gold
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct
equiv_status -assert
""")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "flatten_check.log"), "-s", str(script)],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    status = [line for line in (work / "flatten_check.log").read_text().splitlines()
              if "equivalent" in line.lower() or "ERROR" in line]
    for line in status[-4:]:
        say(line.strip())
    return result.returncode == 0


def main() -> int:
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("netlist", type=Path)
    ap.add_argument("output", type=Path)
    ap.add_argument("--models", type=Path, nargs="+", required=True,
                    help="the platform's combinational cell models")
    ap.add_argument("--check", metavar="TOP", help="prove the output equivalent to NETLIST")
    args = ap.parse_args()

    cells = read_models(args.models)
    say(f"{len(cells)} combinational cell models read")
    if not cells:
        say("FAIL: no cell model found")
        return 1
    combinational, flops = flatten(args.netlist, args.output, cells)
    say(f"{combinational} combinational cells and {flops} flops written to {args.output.name}")
    if args.check:
        ok = check(args.netlist, args.output, args.models, args.check)
        say(f"equivalence of the flat form: {'PASS' if ok else 'FAIL'}")
        return 0 if ok else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
