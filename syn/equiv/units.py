#!/usr/bin/env python3
import argparse
import json
import os
import re
import shlex
import subprocess
import sys
import time

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)")
VARIANT_RE = re.compile(r"\$\d+$")


def module_names(path):
    names = []
    with open(path) as channel:
        for line in channel:
            match = MODULE_RE.match(line)
            if match:
                names.append(match.group(1).lstrip("\\"))
    return names


# The port names of a module's header
def module_ports(path, module):
    with open(path) as channel:
        text = channel.read()
    match = re.search(r"^\s*module\s+\\?" + re.escape(module) + r"\s*\(([^)]*)\)", text, re.M)
    if not match:
        return set()
    return {word.strip().lstrip("\\") for word in match.group(1).split(",")}


def base_name(name):
    return VARIANT_RE.sub("", name)


# The top's copy of the netlist leaves out the unit modules, and an instance
# of a variant (NAME$1) names its unit, so that every unit is a box.
def strip_units(netlist, out_path, unit_modules):
    keep = True
    with open(netlist) as source, open(out_path, "w") as out:
        for line in source:
            match = MODULE_RE.match(line)
            if match:
                name = match.group(1).lstrip("\\")
                keep = name not in unit_modules
            if keep:
                if unit_modules:
                    stripped = line.lstrip()
                    word = stripped.split(" ", 1)[0].lstrip("\\")
                    if word in unit_modules:
                        indent = line[: len(line) - len(stripped)]
                        rest = stripped.split(" ", 1)[1] if " " in stripped else "\n"
                        line = indent + base_name(word) + " " + rest
                out.write(line)
            if not keep and line.strip().startswith("endmodule"):
                keep = True


# A unit's own module, so that the checker reads only that part of the netlist
def extract_module(netlist, out_path, module):
    found = False
    keep = False
    with open(netlist) as source, open(out_path, "w") as out:
        for line in source:
            match = MODULE_RE.match(line)
            if match:
                keep = match.group(1).lstrip("\\") == module
                found = found or keep
            if keep:
                out.write(line)
                if line.strip().startswith("endmodule"):
                    keep = False
    return found


def fill_job(template, values):
    with open(template) as channel:
        text = channel.read()
    for key, value in values.items():
        text = text.replace("{" + key + "}", value)
    return text


def result_reason(status, report):
    reasons = {
        1: "not equivalent",
        2: "no answer within the wall budget",
        3: "netlist refused",
        4: "job, library or reference refused",
        5: "checker could not run",
    }
    reason = reasons.get(status, "exit %d" % status)
    try:
        with open(report) as channel:
            data = json.load(channel)
        verdict = data.get("verdict") or data.get("result")
        if verdict:
            reason += " (%s)" % verdict
    except (OSError, ValueError):
        pass
    return reason


def run_logged(command, log_path, cwd=None):
    with open(log_path, "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd).returncode


# The commands of the reference writer and the checker and the job template
# come from the environment, so that this script stays free of tool names.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True, help="folder the checker runs from")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--elaborated", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="unit module names, separated by spaces")
    parser.add_argument("--out", required=True, help="output folder below the build folder")
    parser.add_argument("--hints", required=True, help="stages folder of synthesis")
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--threads", default="4")
    parser.add_argument("--budget", default="900")
    parser.add_argument("--only", default="", help="prove only these modules")
    args = parser.parse_args()

    ref_cmd = shlex.split(os.environ["EQUIV_REF_CMD"])
    check_cmd = shlex.split(os.environ["EQUIV_CMD"])
    template = os.environ["EQUIV_JOB_TEMPLATE"]

    for path in [args.netlist, args.elaborated, args.hints, template] + args.libs:
        if not os.path.exists(path):
            print("equiv: %s is missing" % path)
            return 1

    build_dir = os.path.abspath(args.build_dir)
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)

    def below_build(path):
        return os.path.relpath(os.path.abspath(path), build_dir)

    units = args.units.split()
    elaborated = set(module_names(args.elaborated))
    netlist_modules = module_names(args.netlist)
    missing = [unit for unit in units if unit not in elaborated]
    if missing or args.top not in netlist_modules:
        print("equiv: not in the elaborated design or netlist: %s" % " ".join(missing or [args.top]))
        return 1
    unit_modules = [name for name in netlist_modules if base_name(name) in units]
    lost = [unit for unit in units if unit not in {base_name(name) for name in unit_modules}]
    if lost:
        print("equiv: units that the netlist does not keep: %s" % " ".join(lost))
        return 1
    stray = [name for name in netlist_modules if name != args.top and name not in unit_modules]
    if stray:
        print("equiv: modules of the netlist that are not units: %s" % " ".join(stray))
        return 1

    lib_list = ", ".join("'%s'" % lib for lib in args.libs)
    lib_args = []
    for lib in args.libs:
        lib_args += ["--lib", lib]

    # JOBS: each unit variant, then the top with the units as boxes
    jobs = []
    for name in unit_modules:
        jobs.append((name, base_name(name), []))
    jobs.append((args.top, args.top, units))

    only = set(args.only.split())
    rows = []
    for module, reference_top, boxes in jobs:
        if only and module not in only:
            continue
        tag = re.sub(r"[^A-Za-z0-9_]", "_", module)
        ref_path = os.path.join(out_dir, tag + ".ref.v")
        netlist_path = os.path.abspath(args.netlist)
        start = time.time()
        command = ref_cmd + ["--top", reference_top, "-o", ref_path] + lib_args
        for box in boxes:
            command += ["--blackbox", box]
        command.append(args.elaborated)
        status = run_logged(command, os.path.join(out_dir, tag + ".ref.log"))
        if status != 0 or not os.path.exists(ref_path + ".boxes"):
            rows.append((module, "fail", time.time() - start, "reference not written (exit %d)" % status))
            print("equiv: %-28s fail  reference not written" % module, flush=True)
            continue
        if boxes:
            netlist_path = os.path.join(out_dir, tag + ".boxed.v")
            strip_units(args.netlist, netlist_path, set(unit_modules))
        else:
            netlist_path = os.path.join(out_dir, tag + ".netlist.v")
            if not extract_module(args.netlist, netlist_path, module):
                rows.append((module, "fail", time.time() - start, "module not found in the netlist"))
                continue

        report = os.path.join(out_dir, tag + ".json")
        log = os.path.join(out_dir, tag + ".log")
        job = fill_job(
            template,
            {
                "golden": below_build(ref_path),
                "boxes": below_build(ref_path + ".boxes"),
                "netlist": below_build(netlist_path),
                "hints": below_build(args.hints),
                "top": reference_top,
                "libraries": lib_list,
                "threads": str(args.threads),
                "budget": str(args.budget),
                "report": below_build(report),
                "log": below_build(log),
            },
        )
        # A unit without a clock, such as a stage of logic alone, names none.
        if "clk" not in module_ports(args.elaborated, reference_top):
            job = re.sub(r"^clock: .*\n", "", job, flags=re.M)
        # the candidate top is the module itself, which may be a variant
        job = job.replace("verilog_design2_top: '%s'" % reference_top, "verilog_design2_top: '%s'" % module)
        job_path = os.path.join(out_dir, tag + ".yaml")
        with open(job_path, "w") as channel:
            channel.write(job)
        status = run_logged(check_cmd + [below_build(job_path)], os.path.join(out_dir, tag + ".out"), cwd=build_dir)
        wall = time.time() - start
        if status == 0:
            rows.append((module, "proved", wall, ""))
        else:
            rows.append((module, "fail", wall, result_reason(status, report)))
        print("equiv: %-28s %-6s %7.1f s  %s" % (module, rows[-1][1], wall, rows[-1][3]), flush=True)

    summary = os.path.join(out_dir, "summary.txt")
    with open(summary, "w") as channel:
        for module, verdict, wall, reason in rows:
            channel.write("%-28s %-6s %8.1f  %s\n" % (module, verdict, wall, reason))
    failed = [row for row in rows if row[1] != "proved"]
    if not rows:
        print("equiv: no unit was checked")
        return 1
    if failed:
        print("equiv: %d of %d units not proved:" % (len(failed), len(rows)))
        for module, _, _, reason in failed:
            print("  %s: %s" % (module, reason))
        return 1
    print("equiv: %d units proved, summary in %s" % (len(rows), summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())
