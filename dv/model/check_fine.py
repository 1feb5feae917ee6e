#!/usr/bin/env python3
# Fine symbol timing checker: fine.txt of tb_symbol against the model

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fine  # noqa: E402

SHOW = 10
FIELDS = {"config": 3, "chip": 5, "turn": 5, "measure": 3, "select": 2, "estimate": 3,
          "command": 3}
# A select picks the history 4 cycles before its estimate leaves
ESTIMATE_LATENCY = 4


def parse(path):
    rows = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words:
            continue
        try:
            if words[0] not in FIELDS or len(words) != FIELDS[words[0]] + 1:
                raise ValueError
            rows.append((words[0], [int(w) for w in words[1:]]))
        except ValueError:
            errors.append(f"fine.txt:{number}: cannot parse '{raw.strip()}'")
    return rows, errors


def main(argv):
    if len(argv) != 2:
        print("usage: check_fine.py <test folder>")
        return 2
    path = Path(argv[1]) / "fine.txt"
    if not path.is_file():
        print(f"check_fine: ERROR {path.name} not found")
        print("check_fine: FAIL")
        return 1
    rows, errors = parse(path)
    configs = [values for kind, values in rows if kind == "config"]
    if len(configs) != 1:
        errors.append(f"{len(configs)} config lines, expected 1")
        for e in errors:
            print(f"check_fine: ERROR {e}")
        print("check_fine: FAIL")
        return 1
    sf, dqpsk, afc = configs[0]
    print(f"check_fine: SF {sf}, {'DQPSK' if dqpsk else 'DBPSK'}, AFC phase {afc}")
    model = fine.FineTiming(sf, bool(dqpsk), afc)

    # Replay chips and decisions in cycle order; a decision comes at least
    # 20 cycles after its boundary chip, so every product is known by then.
    turns = 0
    measures_rtl = []
    measures_model = []
    select = None
    estimates = []
    command = None
    for kind, values in rows:
        if kind == "chip":
            cycle, cis, gs, re, im = values
            if select is None:
                model.chip(cis, gs, re, im, cycle)
        elif kind == "turn":
            cycle, hyp, index, turn, afc = values
            try:
                want, value = model.decide(hyp, index, afc, cycle)
            except KeyError as error:
                errors.append(f"cycle {cycle}: {error}")
                continue
            turns += 1
            if want != turn:
                errors.append(f"cycle {cycle}: hypothesis {hyp} symbol {index} turn {turn}, "
                              f"model {want}")
            if value is not None:
                measures_model.append((hyp, value))
        elif kind == "measure":
            cycle, hyp, value = values
            measures_rtl.append((cycle, hyp, value))
        elif kind == "select":
            select = values
        elif kind == "estimate":
            estimates.append(values)
        elif kind == "command":
            command = values

    # Every measurement, in order
    for k, (cycle, hyp, value) in enumerate(measures_rtl):
        if k >= len(measures_model):
            errors.append(f"cycle {cycle}: measurement {k} ({hyp}, {value}) not in the model")
            continue
        if (hyp, value) != measures_model[k]:
            errors.append(f"cycle {cycle}: measurement {k} hypothesis {hyp} boundary {value}, "
                          f"model {measures_model[k]}")
    if len(measures_model) > len(measures_rtl):
        errors.append(f"{len(measures_model)} measurements in the model, "
                      f"{len(measures_rtl)} in the design")

    # The estimates of the walk from the winner and the command
    if select is None or not estimates or command is None:
        errors.append("no select, estimate or command line")
    else:
        _, winner = select
        seen = iter(estimates)

        def estimate_of(hyp):
            cycle, rtl_hyp, value = next(seen, (None, None, None))
            newest = [v for c, h, v in reversed(measures_rtl)
                      if h == hyp and cycle is not None and c < cycle - ESTIMATE_LATENCY]
            want = fine.estimate(newest[:fine.HISTORY])
            print(f"check_fine: hypothesis {hyp}, {len(newest)} measurement(s), newest "
                  f"{newest[:fine.HISTORY]}, estimate {want}")
            if cycle is None:
                errors.append(f"no estimate line for hypothesis {hyp}")
            elif rtl_hyp != hyp or value != want:
                errors.append(f"cycle {cycle}: estimate {value} of hypothesis {rtl_hyp}, "
                              f"model {want} of {hyp}")
            return want

        steps, raw = model.walk(winner, estimate_of)
        delta, _ = model.command_delta(raw)
        print(f"check_fine: winner {winner}, walk {steps}, command delta {delta}")
        if len(estimates) != len(steps):
            errors.append(f"{len(estimates)} estimates, the model's walk has {len(steps)}")
        if command[1] != delta:
            errors.append(f"command delta {command[1]}, model {delta}")
        if not any(h == winner and c < estimates[0][0] - ESTIMATE_LATENCY
                   for c, h, _ in measures_rtl):
            errors.append("the winner has no measurement, so the test shows nothing")

    print(f"check_fine: {turns} decisions, {len(measures_rtl)} measurements compared")
    for e in errors[:SHOW]:
        print(f"check_fine: ERROR {e}")
    if len(errors) > SHOW:
        print(f"check_fine: ... {len(errors) - SHOW} more")
    if errors or turns == 0 or not measures_rtl:
        print("check_fine: FAIL")
        return 1
    print("check_fine: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
