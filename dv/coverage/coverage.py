#!/usr/bin/env python3

import argparse
import collections
import os
import re
import sys

BUILD_LISTS = {"skewed": "dv/tb/bslc_tb_skewed.f", "decoupled": "dv/tb/bslc_tb_decoupled.f"}
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
HEADER = "# SystemC::Coverage-3"


def read_list(path, builds, units):
    """Selected lines of the test list as (name, data key, group)."""
    wanted = {BUILD_LISTS[b]: b for b in builds}
    selected = []
    with open(path) as handle:
        for raw in handle:
            fields = raw.split()
            if not fields or fields[0].startswith("#"):
                continue
            name, file_list = fields[0], fields[1]
            key = os.path.splitext(os.path.basename(file_list))[0]
            if file_list in wanted:
                selected.append((name, key, wanted[file_list]))
            elif units and file_list.startswith("dv/unit/"):
                selected.append((name, key, "unit"))
    return selected


def list_files(path, seen=None):
    """RTL source files named by a file list and the lists it includes."""
    seen = set() if seen is None else seen
    files = set()
    if path in seen or not os.path.exists(path):
        return files
    seen.add(path)
    with open(path) as handle:
        for raw in handle:
            fields = raw.split()
            if not fields or fields[0].startswith("//") or fields[0].startswith("#"):
                continue
            if fields[0] == "-f" and len(fields) > 1:
                files |= list_files(fields[1], seen)
            elif fields[0].startswith("rtl/") and fields[0].endswith(".v"):
                files.add(fields[0])
    return files


def known_names(path):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                fields = raw.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def parse_span(text):
    lines = set()
    for item in text.split(","):
        if not item:
            continue
        if "-" in item:
            low, high = item.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(item))
    return lines


def read_data(path, raw):
    """Adds the counts of one data file to raw, keyed by the point's own key."""
    with open(path, errors="replace") as handle:
        first = handle.readline().rstrip("\n")
        if first != HEADER:
            raise ValueError(f"{path}: not a coverage data file")
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rfind("' ")
            if end < 0:
                raise ValueError(f"{path}: unparsed line {line.strip()[:80]}")
            key = line[3:end]
            raw[key] = raw.get(key, 0) + int(line[end + 2:])


def point_fields(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


class Points:
    """Points folded over instances and parameter sets: (file, line, column, type, arm)."""

    def __init__(self):
        self.count = collections.Counter()
        self.span = {}

    def add(self, raw, prefix):
        for key, hits in raw.items():
            fields = point_fields(key)
            path = fields.get("f", "")
            if not path.startswith(prefix):
                continue
            point = (path, int(fields["l"]), int(fields.get("n", 0)), fields.get("t", ""),
                     fields.get("o", ""))
            self.count[point] += hits
            if point not in self.span:
                self.span[point] = parse_span(fields["S"]) if "S" in fields else {point[1]}


def read_exclusions(path):
    rules = []
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(.*)$", text)
            if not match or len(match.group(5).split()) < 3:
                problems.append(f"{path}:{number}: needs file, line or range, kind and a reason")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append({"where": f"{path}:{number}", "file": match.group(1), "first": first,
                          "last": last, "kind": match.group(4), "reason": match.group(5),
                          "matched": 0, "hit": 0})
    return rules, problems


def excluded(rules, path, line, kind):
    for rule in rules:
        if rule["file"] == path and rule["first"] <= line <= rule["last"] and \
                rule["kind"] in (kind, "all"):
            return rule
    return None


def measure(points, rules, track):
    """Line and branch items per file: {file: {"line": {item: hit}, "branch": {...}}}."""
    files = collections.defaultdict(lambda: {"line": {}, "branch": {}})
    for point, hits in points.count.items():
        path, line, column, kind, arm = point
        # statements of an if without else belong to its branch point alone
        if kind == "line" or (kind == "branch" and not arm.startswith("cond_")):
            for number in points.span[point]:
                items = files[path]["line"]
                items[number] = items.get(number, False) or hits > 0
        if arm in BRANCH_ARMS and kind in ("line", "branch"):
            files[path]["branch"][(line, column, arm)] = hits > 0
    for path, kinds in files.items():
        for kind, items in kinds.items():
            for item in list(items):
                line = item if kind == "line" else item[0]
                rule = excluded(rules, path, line, kind)
                if rule:
                    if track:
                        rule["matched"] += 1
                        rule["hit"] += items[item]
                    del items[item]
    return files


def totals(files, select=lambda path: True):
    result = {}
    for kind in ("line", "branch"):
        covered = total = 0
        for path, kinds in files.items():
            if select(path):
                total += len(kinds[kind])
                covered += sum(kinds[kind].values())
        result[kind] = (covered, total)
    return result


def percent(pair):
    covered, total = pair
    return 100.0 * covered / total if total else 0.0


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of rtl/ from the Verilator runs of the test list")
    parser.add_argument("--data", required=True, help="folder of the Verilator runs")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--builds", nargs="+", default=["skewed", "decoupled"])
    parser.add_argument("--units", type=int, default=0, help="1 adds the unit benches")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--holes", type=int, default=10)
    parser.add_argument("--cover-logs", default="",
                        help="output folder of the simulator's make test, whose logs give the cover points")
    args = parser.parse_args()

    problems = []
    report = []

    def say(text=""):
        report.append(text)

    # RUNS AND THEIR DATA
    known = known_names(args.known)
    selected = read_list(args.list, args.builds, args.units)
    if not selected:
        problems.append(f"no line of {args.list} selected")
    raw = collections.defaultdict(dict)
    used = collections.Counter()
    passed_runs = set()
    left_out = []
    states = []
    revisions = collections.Counter()
    rtl_trees = collections.Counter()
    for name, key, group in selected:
        result = os.path.join(args.data, "results", name)
        data = os.path.join(args.data, "coverage", key, name + ".dat")
        if not os.path.exists(result):
            states.append((name, group, "NOTRUN", "", ""))
            continue
        with open(result) as handle:
            fields = handle.read().split()
        # verdict, name, seconds, model, revision, hash of rtl/
        fields += ["unknown"] * (6 - len(fields))
        verdict, seconds, revision, rtl_tree = fields[0], fields[2], fields[4], fields[5]
        revisions[revision] += 1
        rtl_trees[rtl_tree] += 1
        state = verdict
        if verdict != "PASS":
            if name in known or "verilator:" + name in known:
                left_out.append(f"{name} ({verdict}, known issue)")
                state = verdict + "-KNOWN"
            else:
                problems.append(f"{name}: {verdict}")
        states.append((name, group, state, seconds, revision))
        if verdict != "PASS":
            continue
        if not os.path.exists(data) or os.path.getsize(data) == 0:
            problems.append(f"{name}: passed but wrote no coverage data")
            continue
        try:
            read_data(data, raw[group])
        except ValueError as error:
            problems.append(str(error))
            continue
        used[group] += 1
        passed_runs.add(name)

    rules, rule_problems = read_exclusions(args.exclusions)
    problems += rule_problems

    # A build's figure holds its top-level runs and the unit runs, counted
    # over the RTL files of the build's own file list.
    groups = [g for g in args.builds + ["unit"] if used[g]]
    per_group = {}
    merged = Points()
    for group in groups:
        points = Points()
        points.add(raw[group], "rtl/")
        if group != "unit":
            points.add(raw["unit"], "rtl/")
            build_files = list_files(BUILD_LISTS[group])
            if not build_files:
                problems.append(f"{BUILD_LISTS[group]}: no RTL file found")
            for point in list(points.count):
                if point[0] not in build_files:
                    del points.count[point]
        merged.add(raw[group], "rtl/")
        per_group[group] = measure(points, rules, track=False)
    files = measure(merged, rules, track=True)

    # FIGURES
    say(f"Line and branch coverage of rtl/, minimum {args.min:.0f}%")
    say()
    say(f"{'data':<28} {'runs':>5} {'lines':>17} {'branches':>17}")
    figures = []
    for group in groups:
        t = totals(per_group[group])
        figures.append((f"build {group}", t))
        say(f"{'build ' + group:<28} {used[group]:>5} "
            f"{percent(t['line']):6.2f}% {t['line'][0]:>5}/{t['line'][1]:<5} "
            f"{percent(t['branch']):6.2f}% {t['branch'][0]:>5}/{t['branch'][1]:<5}")
    t = totals(files)
    figures.append(("merged", t))
    say(f"{'merged':<28} {sum(used.values()):>5} "
        f"{percent(t['line']):6.2f}% {t['line'][0]:>5}/{t['line'][1]:<5} "
        f"{percent(t['branch']):6.2f}% {t['branch'][0]:>5}/{t['branch'][1]:<5}")
    say()
    say("Per unit folder, merged")
    units = sorted({os.path.dirname(path) for path in files})
    for unit in units:
        t = totals(files, lambda path, u=unit: os.path.dirname(path) == u)
        figures.append((unit, t))
        say(f"{unit:<28} {'':>5} "
            f"{percent(t['line']):6.2f}% {t['line'][0]:>5}/{t['line'][1]:<5} "
            f"{percent(t['branch']):6.2f}% {t['branch'][0]:>5}/{t['branch'][1]:<5}")
    for label, t in figures:
        for kind in ("line", "branch"):
            if t[kind][1] and percent(t[kind]) < args.min:
                problems.append(f"{label}: {kind} coverage {percent(t[kind]):.2f}% "
                                f"is below {args.min:.0f}%")
            if not t[kind][1]:
                problems.append(f"{label}: no {kind} points")

    # PER FILE
    for group in groups + ["merged"]:
        data = files if group == "merged" else per_group[group]
        say()
        say(f"Per file, {group if group == 'merged' else 'build ' + group}")
        for path in sorted(data):
            t = totals(data, lambda p, q=path: p == q)
            say(f"{path:<44} {percent(t['line']):6.2f}% {t['line'][0]:>5}/{t['line'][1]:<5} "
                f"{percent(t['branch']):6.2f}% {t['branch'][0]:>5}/{t['branch'][1]:<5}")

    # HOLES
    say()
    say(f"Largest holes, merged ({args.holes} files with the most missed lines and branches)")
    holes = []
    for path, kinds in files.items():
        missed_lines = [n for n, hit in kinds["line"].items() if not hit]
        missed_branches = [item[0] for item, hit in kinds["branch"].items() if not hit]
        holes.append((len(missed_lines) + len(missed_branches), path, missed_lines,
                      missed_branches))
    for size, path, missed_lines, missed_branches in sorted(holes, reverse=True)[:args.holes]:
        if size:
            say(f"{path}: {len(missed_lines)} lines ({ranges(missed_lines)}), "
                f"{len(missed_branches)} branches (at {ranges(set(missed_branches))})")
    hole_lists = {"merged": files}
    hole_lists.update(per_group)

    # EXCLUSIONS
    say()
    say(f"Exclusions: {len(rules)} from {args.exclusions}")
    for rule in rules:
        say(f"  {rule['file']}:{rule['first']}-{rule['last']} {rule['kind']}: "
            f"{rule['matched']} items")
        if not rule["matched"]:
            problems.append(f"{rule['where']}: exclusion matches no line or branch")
        if rule["hit"]:
            problems.append(f"{rule['where']}: exclusion covers {rule['hit']} items that ran")

    # COVER POINTS
    # Every run's log ends with one COVER line per point and instance. The
    # counts are summed over the runs, and a point that no run reached must
    # be listed in the known issues as cover:NAME.
    # With --cover-logs the counts come from the simulator's logs of every
    # line instead, and a line without a passing log there is a problem,
    # unless it is a known failing line.
    cover_counts = collections.Counter()
    cover_runs = 0
    cover_source = "the Verilator runs that passed"
    if args.cover_logs:
        cover_source = f"the simulator logs in {args.cover_logs}"
    for name, key, group in selected:
        log = os.path.join(args.data, "logs", name + ".log")
        if args.cover_logs:
            log = os.path.join(args.cover_logs, name + ".log")
            result = os.path.join(args.cover_logs, name + ".result")
            verdict = open(result).read().split()[:1] if os.path.exists(result) else []
            if verdict != ["PASS"]:
                if name not in known:
                    problems.append(f"{name}: no passing simulator log in {args.cover_logs}")
                continue
        elif name not in passed_runs or not os.path.exists(log):
            continue
        found = False
        with open(log, errors="replace") as handle:
            for line in handle:
                match = re.match(r"COVER (\S+) (\d+)\s*$", line)
                if match:
                    cover_counts[match.group(1)] += int(match.group(2))
                    found = True
                elif line.startswith("COVER "):
                    problems.append(f"{log}: unparsed cover line {line.strip()[:80]}")
        cover_runs += found
    say()
    say(f"Cover points of the checkers: {len(cover_counts)}, summed over {cover_runs} runs of {cover_source}")
    for point in sorted(cover_counts):
        note = ""
        if not cover_counts[point]:
            if "cover:" + point in known:
                note = " (never reached, known issue)"
            else:
                note = " (never reached)"
                problems.append(f"cover point {point} was never reached and is not a known issue")
        say(f"  {point} {cover_counts[point]}{note}")
    if not cover_counts and any(g != "unit" for g in groups):
        problems.append("no cover point in the logs of the top-level runs")
    with open(os.path.join(args.data, "cover.txt") if os.path.isdir(args.data) else os.devnull,
              "w") as handle:
        for point in sorted(cover_counts):
            handle.write(f"{point} {cover_counts[point]}\n")

    # LINES OF THE LIST
    # The state of every selected line and the revision of the tree it ran on.
    # Data of more than one RTL tree cannot be merged.
    say()
    count = collections.Counter(state for _, _, state, _, _ in states)
    say(f"Lines of {args.list}: {len(states)}, " +
        ", ".join(f"{count[state]} {state.lower()}" for state in sorted(count)))
    say("Testbench revisions: " + (", ".join(f"{rev} ({n} lines)" for rev, n in
                                            sorted(revisions.items())) or "none"))
    if len(revisions) > 1:
        for revision in sorted(revisions):
            names = [name for name, _, _, _, rev in states if rev == revision]
            say(f"  {revision}: {' '.join(names)}")
    say("RTL trees: " + (", ".join(f"{tree} ({n} lines)" for tree, n in
                                  sorted(rtl_trees.items())) or "none"))
    if len(rtl_trees) > 1:
        problems.append("the lines ran on more than one RTL tree: " + ", ".join(sorted(rtl_trees)))
    not_run = [name for name, _, state, _, _ in states if state == "NOTRUN"]
    if not_run:
        say(f"Not run yet: {' '.join(not_run)}")
        problems.append(f"{len(not_run)} lines of the list did not run")
    say()
    seconds = os.path.join(args.data, "seconds")
    if os.path.exists(seconds):
        with open(seconds) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split() + ["unknown"]
                say(f"Run time of make coverage, pass {number}: {int(fields[0])} s, "
                    f"builds and runs, at revision {fields[1]}")
    say(f"Runs left out: {len(left_out)}" + ("" if not left_out else ": " + ", ".join(left_out)))
    for problem in problems:
        say(f"FAIL {problem}")
    say("COVERAGE " + ("FAILED" if problems else "PASSED"))

    text = "\n".join(report) + "\n"
    sys.stdout.write(text)
    if os.path.isdir(args.data):
        with open(os.path.join(args.data, "report.txt"), "w") as handle:
            handle.write(text)
        with open(os.path.join(args.data, "rtl.dat"), "w") as handle:
            handle.write(HEADER + "\n")
            total = collections.Counter()
            for group in groups:
                for key, hits in raw[group].items():
                    if "\x01f\x02rtl/" in key:
                        total[key] += hits
            for key in sorted(total):
                handle.write(f"C '{key}' {total[key]}\n")
        for group in groups:
            with open(os.path.join(args.data, f"files_{group}.txt"), "w") as handle:
                for path in sorted(per_group[group]):
                    t = totals(per_group[group], lambda p, q=path: p == q)
                    handle.write(f"{path} {t['line'][0]}/{t['line'][1]} "
                                 f"{t['branch'][0]}/{t['branch'][1]}\n")
        with open(os.path.join(args.data, "lines.txt"), "w") as handle:
            for name, group, state, seconds, revision in states:
                handle.write(f"{name} {group} {state} {seconds or '-'} {revision or '-'}\n")
        for label, data in hole_lists.items():
            suffix = "" if label == "merged" else "_" + label
            with open(os.path.join(args.data, f"holes{suffix}.txt"), "w") as handle:
                rows = []
                for path, kinds in data.items():
                    missed_lines = sorted(n for n, hit in kinds["line"].items() if not hit)
                    missed_branches = sorted(item for item, hit in kinds["branch"].items()
                                             if not hit)
                    rows.append((len(missed_lines) + len(missed_branches), path, missed_lines,
                                 missed_branches))
                for size, path, missed_lines, missed_branches in sorted(rows, reverse=True):
                    if size:
                        arms = " ".join(f"{line}:{arm}" for line, _, arm in missed_branches)
                        handle.write(f"{path} lines {len(missed_lines)} {ranges(missed_lines)} "
                                     f"branches {len(missed_branches)} {arms}\n")
        with open(os.path.join(args.data, "files.txt"), "w") as handle:
            for path in sorted(files):
                t = totals(files, lambda p, q=path: p == q)
                handle.write(f"{path} {t['line'][0]}/{t['line'][1]} "
                             f"{t['branch'][0]}/{t['branch'][1]}\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
