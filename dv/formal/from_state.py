#!/usr/bin/env python3
# Writes a proof model whose initial state is a state that a trace reached
# from reset, so that a later run can start there.
#   dv/formal/from_state.py STATE.il --run RUN (--cover NAME | --reach NAME) [--back N]
#   dv/formal/from_state.py STATE.il (--run RUN | --sby FILE.sby) --trace FILE
#                           [--scope NAME] [--cycles N] [--waive NAME]...
# The model is that of the finished run RUN, or of FILE.sby, which is run for
# one step to build it. The stimulus is either the trace with which RUN
# reached the cover statement NAME (or, in a BMC run, broke the way-point
# assertion NAME), cut N steps before the step in which NAME holds, or a
# trace file (.yw, .fst or .vcd) from another source. The trace is replayed
# on the model by the simulator of the front end, and the replay must meet
# every assumption and every other assertion on the way, except those named
# by --waive. A way-point assertion is left out of the model that is written.
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path


def fail(text):
    print(f"from_state: {text}")
    sys.exit(1)


def run_trace(run, name, kind):
    # The summary names each trace and then the properties it reached.
    log = run / "logfile.txt"
    if not log.is_file():
        fail(f"no log in {run}")
    trace = None
    for line in log.read_text().splitlines():
        hit = re.search(r"summary: (?:cover|counterexample) trace: (\S+)\.\w+$", line)
        if hit:
            trace = Path(hit.group(1)).name
            continue
        hit = re.search(rf"summary:\s+{kind} (\S+) .* step (\d+)", line)
        if hit and trace and hit.group(1).split(".")[-1] == name:
            return run / "engine_0" / f"{trace}.yw", int(hit.group(2))
    fail(f"{name} is not reached in {run}")


def build_model(sby, work):
    # One BMC step of the script gives the model that the script's runs use.
    text = sby.read_text()
    text = re.sub(r"(?m)^mode .*$", "mode bmc", text)
    text = re.sub(r"(?m)^depth .*$", "depth 1", text)
    text = re.sub(r"(?ms)^\[engines\]\n.*?(?=^\[)", "[engines]\nsmtbmc yices\n\n", text)
    one = work.with_name(work.name + ".sby")
    one.write_text(text)
    done = subprocess.run(["sby", "-f", "-d", str(work), str(one)],
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    model = work / "model" / "design.il"
    if done.returncode != 0 or not model.is_file():
        fail(f"building the model of {sby} failed, see {work}/logfile.txt")
    return model


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("state", type=Path)
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--run", type=Path)
    source.add_argument("--sby", type=Path)
    stimulus = parser.add_mutually_exclusive_group(required=True)
    stimulus.add_argument("--cover")
    stimulus.add_argument("--reach")
    stimulus.add_argument("--trace", type=Path)
    parser.add_argument("--back", type=int, default=0)
    parser.add_argument("--scope")
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--waive", action="append", default=[])
    args = parser.parse_args()
    if (args.cover or args.reach) and not args.run:
        fail("--cover and --reach need --run")

    args.state.parent.mkdir(parents=True, exist_ok=True)
    base = args.state.with_suffix("")

    if args.run:
        model = args.run / "model" / "design.il"
        if not model.is_file():
            fail(f"no model in {args.run}")
    else:
        model = build_model(args.sby, base.with_name(base.name + "_model"))

    # CUT THE TRACE
    options = ""
    drop = ""
    if args.cover or args.reach:
        if args.cover:
            name = args.cover
            witness, step = run_trace(args.run, name, "reached cover statement")
        else:
            name = args.reach
            witness, step = run_trace(args.run, name, "failed assertion")
            drop = f"chformal -assert -remove c:{name}\n"
        if not witness.is_file():
            fail(f"no witness {witness}")
        trace = json.loads(witness.read_text())
        if len(trace["steps"]) != step + 1:
            fail(f"{witness} has {len(trace['steps'])} steps, {name} holds in step {step}")
        if not 0 <= args.back <= step:
            fail(f"cannot go {args.back} steps back from step {step}")
        start = step - args.back
        trace["steps"] = trace["steps"][: start + 1]
        stimulus = base.with_suffix(".yw")
        stimulus.write_text(json.dumps(trace, indent=1))
        origin = f"step {start} of {witness} ({name} holds in step {step})"
    else:
        stimulus = args.trace
        if not stimulus.is_file():
            fail(f"no trace {stimulus}")
        if args.scope:
            options += f" -scope {args.scope}"
        if args.cycles is not None:
            options += f" -n {args.cycles}"
        if stimulus.suffix in (".vcd", ".fst"):
            options += " -undriven-warn"
        start = args.cycles
        origin = f"the end of {stimulus}" if start is None else f"cycle {start} of {stimulus}"

    # REPLAY
    # The check cells become plain assertions, assumptions and covers, which
    # the simulator evaluates in every step. Clocked ones need the resets made
    # synchronous first, as the proof flow does for its solvers anyway. A
    # register that the trace gives no initial value starts at zero, which a
    # register without reset may hold. The trace must still reach its way
    # point, which shows that the replay followed it.
    args.state.unlink(missing_ok=True)
    written = base.with_suffix(".part.il")
    script = base.with_suffix(".ys")
    script.write_text(
        f"read_rtlil {model.resolve()}\n"
        "async2sync\n"
        "chformal -lower\n"
        f"sim -r {stimulus.resolve()}{options} -w -zinit\n"
        f"{drop}"
        f"write_rtlil {written.resolve()}\n"
    )
    log = base.with_suffix(".log")
    done = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)],
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    text = log.read_text() if log.is_file() else ""
    if done.returncode != 0:
        fail(f"the replay failed, see {log}")

    cycle = 0
    broken = []
    reached = []
    sample = None
    for line in text.splitlines():
        hit = re.match(r"Simulating cycle (\d+)\.", line)
        if hit:
            cycle = int(hit.group(1))
        hit = re.match(r"Co-simulating sample (\d+)", line)
        if hit:
            sample = int(hit.group(1))
        hit = re.search(r"(Assumption|Assertion) (\S+) .*failed", line)
        # A VCD or FST replay checks the assumptions once before it applies
        # the first inputs, so failures of that first sample are left out.
        if hit and args.trace and hit.group(1) == "Assumption" and sample == 0:
            continue
        if hit:
            broken.append((hit.group(1), hit.group(2).split(".")[-1], cycle))
        hit = re.search(r"Cover (\S+) .*reached", line)
        if hit:
            reached.append((hit.group(1).split(".")[-1], cycle))
    cosim = re.search(r"^Co-simulation .* for (\d+) clock cycle", text, re.M)
    cycles = int(cosim.group(1)) if cosim else cycle
    if start is not None and cycles != start:
        fail(f"the replay ran {cycles} cycles, not {start}, see {log}")

    point = [(kind, what, at) for kind, what, at in broken if kind == "Assertion" and what == args.reach]
    others = [entry for entry in broken if entry not in point and entry[1] not in args.waive]
    if others:
        kind, what, at = others[0]
        fail(f"the replay breaks {kind.lower()} {what} in cycle {at}, see {log}")
    if args.reach and args.back == 0 and point != [("Assertion", args.reach, start)]:
        fail(f"the replay does not reach {args.reach} in cycle {start}, see {log}")
    if args.reach and args.back != 0 and point:
        fail(f"the replay reaches {args.reach} early, see {log}")
    if args.cover and args.back == 0 and (args.cover, start) not in reached:
        fail(f"the replay does not reach {args.cover} in cycle {start}, see {log}")

    unmatched = len(re.findall(r"Yosys witness path .* was not found", text))
    written.rename(args.state)
    print(f"from_state: {args.state} holds {origin}, after {cycles} replayed cycles"
          + (f" ({unmatched} initial values of the trace had no register here)" if unmatched else ""))


if __name__ == "__main__":
    main()
