#!/usr/bin/env python3
# Completes the trace of a walk for replay on a proof model, and checks the
# states that the walk must pass.
#   dv/formal/walk_trace.py MODEL.il WALK.vcd SCOPE OUT.vcd [--expect C:SIGNAL=VALUE ...]
# The replay asks the trace for every input and every free-value cell of the
# model. The walk model drives the free values that matter from its own
# registers, and the rest are unknown in the walk as well, so each signal of
# the model under SCOPE that the trace lacks is added with an unknown value.
# An expectation names a signal under SCOPE and its value, in decimal, in
# the state in which the walk's counter walk_cycle reads C. That is the state
# that a replay of C cycles leaves.
import argparse
import re
import sys
from pathlib import Path


def fail(text):
    print(f"walk_trace: {text}")
    sys.exit(1)


def states(lines, codes, clock):
    # Values of the watched codes once every change of a time step with a
    # rising clock edge is in, that is, the state after each edge.
    current = {}
    level = "0"
    rose = False
    started = False
    for line in lines:
        if line.startswith("$enddefinitions"):
            started = True
            continue
        if not started or not line:
            continue
        if line[0] == "#":
            if rose:
                yield dict(current)
            rose = False
            continue
        if line[0] in "01xz":
            value, code = line[0], line[1:]
        elif line[0] == "b":
            value, code = line[1:].split()
        else:
            continue
        if code == clock:
            rose = rose or (value == "1" and level != "1")
            level = value
        if code in codes:
            current[code] = value
    if rose:
        yield dict(current)


def check(lines, codes, clock, counter, expect):
    pending = dict(expect)
    watched = {codes[name] for items in expect.values() for name, _ in items} | {counter}
    for sample in states(lines, watched, clock):
        raw = sample.get(counter, "x")
        if not set(raw) <= set("01"):
            continue
        cycle = int(raw, 2)
        for name, value in pending.pop(cycle, []):
            seen = sample.get(codes[name], "x")
            if not set(seen) <= set("01") or int(seen, 2) != value:
                fail(f"{name} is {seen} in cycle {cycle}, not {value}")
    if pending:
        fail(f"the walk ends before cycle {min(pending)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model", type=Path)
    parser.add_argument("walk", type=Path)
    parser.add_argument("scope")
    parser.add_argument("out", type=Path)
    parser.add_argument("--expect", action="append", default=[])
    args = parser.parse_args()
    model, walk, scope, out = args.model, args.walk, args.scope, args.out

    expect = {}
    for item in args.expect:
        hit = re.fullmatch(r"(\d+):(\S+)=(\d+)", item)
        if not hit:
            fail(f"cannot read the expectation {item}")
        expect.setdefault(int(hit.group(1)), []).append((hit.group(2), int(hit.group(3))))

    # SIGNALS OF THE MODEL
    wanted = {}
    for line in model.read_text().splitlines():
        hit = re.match(r"\s*wire (?:width (\d+) )?(?:input \d+ )?\\(\S+)$", line)
        if not hit:
            continue
        name = hit.group(2)
        if " input " in line or name.startswith("_witness_.anyseq"):
            wanted[name] = int(hit.group(1) or 1)
    if not wanted:
        fail(f"no inputs in {model}")

    # SIGNALS OF THE TRACE UNDER SCOPE
    path = scope.split(".")
    lines = walk.read_text().splitlines()
    stack = []
    present = set()
    codes = {}
    clock = None
    counter = None
    top_line = None
    for number, line in enumerate(lines):
        words = line.split()
        if line.startswith("$enddefinitions"):
            break
        if words[:2] == ["$scope", "module"]:
            stack.append(words[2])
            if stack == path[:1] and top_line is None:
                top_line = number
        elif words[:1] == ["$upscope"]:
            stack.pop()
        elif words[:1] == ["$var"]:
            if stack == path[:1] and words[4] == "clk":
                clock = words[3]
            if stack == path[:1] and words[4] == "walk_cycle":
                counter = words[3]
            if stack[: len(path)] == path:
                name = ".".join(stack[len(path):] + [words[4]])
                present.add(name)
                codes.setdefault(name, words[3])
    if top_line is None:
        fail(f"no scope {path[0]} in {walk}")
    if clock is None or counter is None:
        fail(f"no clk or walk_cycle in {walk}")
    for items in expect.values():
        for name, _ in items:
            if name not in codes:
                fail(f"no signal {name} under {scope} in {walk}")
    check(lines, codes, clock, counter, expect)

    # MISSING SIGNALS, UNKNOWN THROUGHOUT
    missing = sorted(name for name in wanted if name not in present)
    declare = []
    values = []
    for index, name in enumerate(missing):
        code = f"fill{index}"
        *inner, leaf = name.split(".") if not name.startswith("_witness_") else ["_witness_", name[10:]]
        nest = path[1:] + inner
        declare += [f"$scope module {level} $end" for level in nest]
        declare.append(f"$var wire {wanted[name]} {code} {leaf} $end")
        declare += ["$upscope $end"] * len(nest)
        values.append(f"b{'x' * wanted[name]} {code}" if wanted[name] > 1 else f"x{code}")

    result = lines[: top_line + 1] + declare
    for line in lines[top_line + 1:]:
        result.append(line)
        if line.startswith("$dumpvars"):
            result += values
    out.write_text("\n".join(result) + "\n")
    print(f"walk_trace: {out} adds {len(missing)} unknown signals to {walk}, "
          f"{sum(len(v) for v in expect.values())} expectations met")


if __name__ == "__main__":
    main()
