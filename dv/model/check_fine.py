#!/usr/bin/env python3
# Fine symbol timing checker: fine.txt of tb_symbol against the model

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from snf_model import fine  # noqa: E402

SHOW = 10
# The bank gives a window's direction 3 cycles after the chip that completes it, and the clear of
# the next burst_start or burst_end drops a direction still in that pipeline
DIR_LATENCY = 3
# The bank decides only after this many cycles without a timing step
QUIET = 64
FIELDS = {"config": 3, "chip": 5, "turn": 5, "measure": 3, "select": 2, "estimate": 3,
          "command": 3}
BANK_FIELDS = {"config": 3, "burst": 1, "before": 3, "chip": 7, "uw": 3, "decide": 4, "step": 2,
               "early": 2, "frame": 2, "command": 2, "dir": 6, "unlock": 2}


def parse_bank(path):
    rows = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words:
            continue
        try:
            if words[0] not in BANK_FIELDS or len(words) != BANK_FIELDS[words[0]] + 1:
                raise ValueError
            rows.append((words[0], [int(w) for w in words[1:]]))
        except ValueError:
            errors.append(f"bank.txt:{number}: cannot parse '{raw.strip()}'")
    return rows, errors


def check_move_cycles(burst):
    """A decision of the bank in cycle t needs QUIET cycles without a timing
    step before it and none in cycle t + 1, when its move goes out. A decision
    that sends a move or is the frame point's also holds the loop from cycle
    t + 1, so no step comes in cycle t + 2."""
    errors = []
    for kind, cycle in burst["decisions"]:
        held = kind == "frame" or cycle + 1 in burst["command_cycles"]
        last = cycle + (2 if held else 1)
        for step in burst["step_cycles"]:
            if cycle - QUIET <= step <= last:
                errors.append(f"timing step in cycle {step}, {step - cycle:+d} from the bank's "
                              f"{kind} decision in cycle {cycle}")
    return errors


def check_bank(folder, require_sum=True):
    """Replay bank.txt through the model: every burst's best candidate at the
    frame point and its command. With require_sum, a bank that is on must
    have summed a transition. Returns the list of errors."""
    path = folder / "bank.txt"
    if not path.is_file():
        return [f"{path.name} not found"]
    rows, errors = parse_bank(path)
    configs = [values for kind, values in rows if kind == "config"]
    if not configs:
        return errors + ["no config line in bank.txt"]
    sf, dqpsk, data_symbols = configs[0]
    bursts = []
    model = None
    # The configuration holds from its line on, so a burst takes the latest
    for kind, values in rows:
        if kind == "config":
            sf, dqpsk, data_symbols = values
            continue
        if kind == "burst":
            if bursts:
                bursts[-1]["cut"] = sum(1 for queue in directions.values() for entry in queue
                                        if entry[3] + DIR_LATENCY > values[0])
            model = fine.BoundaryBank(sf, bool(dqpsk), data_symbols)
            # Directions of each finger in the order the model takes them. A
            # start chip delivered twice takes a second one for the same slot
            # before the first has left the bank's pipeline.
            directions = {}
            bursts.append({"model": model, "frame": None, "command": None, "model_frame": None,
                           "model_command": None, "frame_seen": False, "early": None,
                           "early_command": None, "model_early": None,
                           "model_early_command": None, "step_cycles": [],
                           "decisions": [], "command_cycles": []})
            continue
        if model is None:
            errors.append(f"{kind} line before the first burst line")
            continue
        burst = bursts[-1]
        if kind == "before":
            model.finger(values[0]).previous = (values[1], values[2])
        elif kind == "uw":
            model.uw_found(values[1], bool(values[2]))
        elif kind == "unlock":
            model.unlock(values[1])
        elif kind == "chip":
            cycle, number, cis, index, re, im, afc = values
            if model.finger(number).dropped:
                errors.append(f"burst {len(bursts) - 1}: chip of finger {number} at cycle {cycle} "
                              f"after it unlocked")
                continue
            taken = model.directions
            if model.chip(cis, index, re, im, afc, cycle, number):
                burst["frame_seen"] = True
            if model.directions != taken:
                slot = index % model.slots
                window = model.finger(number).windows[slot]
                directions.setdefault(number, []).append((slot, window.direction, window.shift,
                                                          cycle))
        elif kind == "decide":
            cycle, index, phase, afc = values
            model.decide(index, phase, afc, cycle)
        elif kind == "dir":
            # Compare with the oldest direction the model has taken and not yet matched
            _, number, slot, re, im, shift = values
            burst["directions"] = burst.get("directions", 0) + 1
            queue = directions.get(number, [])
            want_slot, want, want_shift, _ = queue.pop(0) if queue else (None, None, None, None)
            if (want_slot, want, want_shift) != (slot, (re, im), shift):
                errors.append(f"burst {len(bursts) - 1}: finger {number} direction ({re}, {im}) "
                              f"shift {shift} of slot {slot}, model {want} shift {want_shift} "
                              f"of slot {want_slot}")
        elif kind == "step":
            burst["steps"] = burst.get("steps", 0) + 1
            burst["step_cycles"].append(values[0])
        elif kind == "early":
            burst["decisions"].append(("early", values[0]))
            if not model.early_hit or burst["early"] is not None:
                errors.append(f"burst {len(bursts) - 1}: early decision at cycle {values[0]} "
                              f"before the model's early point")
            burst["early"] = values[1]
            burst["model_early"] = None if model.best is None else model.best - model.width
            burst["model_early_command"] = model.early_command()
        elif kind == "frame":
            burst["decisions"].append(("frame", values[0]))
            burst["frame"] = values[1]
            burst["model_frame"] = None if model.best is None else model.best - model.width
            burst["model_command"] = model.command()
        elif kind == "command":
            burst["command_cycles"].append(values[0])
            # A command before the frame line is the early point's move
            burst["command" if burst["frame"] is not None else "early_command"] = values[1]
    summed = 0
    for number, burst in enumerate(bursts):
        model = burst["model"]
        summed += model.transitions
        passes = ", ".join(f"{finger}/{tag}:{alt}:{best - model.width if best is not None else None}"
                           for tag, alt, best, finger in model.passes)
        fingers = sorted({finger for _, _, _, finger in model.passes})
        print(f"check_fine: bank burst {number}: {'on' if model.enabled else 'off'}, "
              f"{model.transitions} transition(s) summed over finger(s) {fingers} "
              f"(finger/symbol:change:best {passes}), "
              f"{burst.get('steps', 0)} timing step(s), {model.steps_seen} seen in the flags, "
              f"{burst.get('directions', 0)} direction(s) compared, "
              f"{burst.get('cut', 0)} cut by the clear"
              f"{', passes behind the chips' if model.overrun else ''}")
        errors += [f"burst {number}: {e}" for e in check_move_cycles(burst)]
        if burst.get("directions", 0) != model.directions - burst.get("cut", 0):
            errors.append(f"burst {number}: {burst.get('directions', 0)} window directions, "
                          f"model {model.directions - burst.get('cut', 0)}")
        if burst["early"] is not None or burst["early_command"] is not None:
            print(f"check_fine: bank burst {number}: early best {burst['early']}, model "
                  f"{burst['model_early']}; move {burst['early_command']}, model "
                  f"{burst['model_early_command']}")
            if (burst["early"], burst["early_command"]) != (burst["model_early"],
                                                            burst["model_early_command"]):
                errors.append(f"burst {number}: early best {burst['early']} and move "
                              f"{burst['early_command']}, model {burst['model_early']} and "
                              f"{burst['model_early_command']}")
        if model.early_hit and burst["early"] is None and burst["frame"] is not None:
            errors.append(f"burst {number}: the reference passed the early point, yet no early "
                          f"decision came before the frame point")
        if not model.enabled:
            if burst["frame"] is not None or burst["command"] is not None:
                errors.append(f"burst {number}: the bank is off, yet it sent a frame")
            continue
        if burst["frame"] is None:
            if model.transitions and burst["frame_seen"] and not model.overrun:
                errors.append(f"burst {number}: no frame line, the model summed "
                              f"{model.transitions} transition(s)")
            continue
        if model.overrun:
            errors.append(f"burst {number}: a frame line, the model's passes fell behind the chips")
        print(f"check_fine: bank burst {number}: best {burst['frame']}, model "
              f"{burst['model_frame']}; command {burst['command']}, model "
              f"{burst['model_command']}")
        if burst["frame"] != burst["model_frame"]:
            errors.append(f"burst {number}: best candidate {burst['frame']}, model "
                          f"{burst['model_frame']}")
        if burst["command"] != burst["model_command"]:
            errors.append(f"burst {number}: frame move {burst['command']}, model "
                          f"{burst['model_command']}")
    if not bursts:
        errors.append("no burst in bank.txt")
    elif any(b["model"].enabled for b in bursts) and summed == 0:
        if require_sum:
            errors.append("the bank summed no transition, so the test shows nothing")
        else:
            print("check_fine: NOTE the bank summed no transition, only its silence is checked")
    return errors


def parse(path):
    rows = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split()
        if not words:
            continue
        try:
            # A chip line may carry the AFC phase at that chip
            extra = 1 if words[0] == "chip" and len(words) == FIELDS["chip"] + 2 else 0
            if words[0] not in FIELDS or len(words) != FIELDS[words[0]] + 1 + extra:
                raise ValueError
            rows.append((words[0], [int(w) for w in words[1:]]))
        except ValueError:
            errors.append(f"fine.txt:{number}: cannot parse '{raw.strip()}'")
    return rows, errors


def main(argv):
    flags = argv[2:]
    if len(argv) < 2 or any(f not in ("--bank", "--plain") for f in flags):
        print("usage: check_fine.py <test folder> [--bank] [--plain]")
        return 2
    bank = "--bank" in flags
    # A search without phase changes must give no measurement at all
    plain = "--plain" in flags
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
            cycle, cis, gs, re, im = values[:5]
            if len(values) == 6:
                model.afc_phase = values[5]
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

    # The estimates of every hypothesis, the step search and the command
    if select is None or not estimates or command is None:
        errors.append("no select, estimate or command line")
    else:
        select_cycle, winner = select
        values = [0] * fine.NUM_HYPS
        measured = [False] * fine.NUM_HYPS
        # The step search asks only for the hypotheses in use
        if len(estimates) != model.hyps:
            errors.append(f"{len(estimates)} estimates, expected {model.hyps}")
        for hyp, (cycle, rtl_hyp, value) in enumerate(estimates[:model.hyps]):
            newest = [v for c, h, v in reversed(measures_rtl)
                      if h == hyp and c < select_cycle]
            want = fine.estimate(newest[:fine.HISTORY])
            print(f"check_fine: hypothesis {hyp}, {len(newest)} measurement(s), newest "
                  f"{newest[:fine.HISTORY]}, estimate {want}")
            if rtl_hyp != hyp or value != want:
                errors.append(f"cycle {cycle}: estimate {value} of hypothesis {rtl_hyp}, "
                              f"model {want} of {hyp}")
            values[hyp] = want
            measured[hyp] = bool(newest)
        taken, raw = model.search(winner, values, measured)
        delta, _ = model.command_delta(raw)
        print(f"check_fine: winner {winner}, hypothesis {taken} taken, boundary {raw}, "
              f"command delta {delta}")
        if command[1] != delta:
            errors.append(f"command delta {command[1]}, model {delta}")
        if plain:
            kept = [m for m in measures_rtl if m[0] < select_cycle]
            if kept:
                errors.append(f"{len(kept)} measurements before uw_found in a search without "
                              "phase changes")
        elif not any(h == winner and c < select_cycle for c, h, _ in measures_rtl):
            errors.append("the winner has no measurement, so the test shows nothing")

    print(f"check_fine: {turns} decisions, {len(measures_rtl)} measurements compared")
    if bank:
        errors += check_bank(Path(argv[1]))
    for e in errors[:SHOW]:
        print(f"check_fine: ERROR {e}")
    if len(errors) > SHOW:
        print(f"check_fine: ... {len(errors) - SHOW} more")
    if errors or turns == 0 or (not measures_rtl and not plain):
        print("check_fine: FAIL")
        return 1
    print("check_fine: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
