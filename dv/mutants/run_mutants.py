#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

COPIED = ["rtl", "dv", "scripts", "syn/macros"]
FIELDS = ["id", "unit", "class", "file", "test", "old", "new"]
MAX_JOBS = 2
MAX_WAIVED = 2
LOG_KEEP = 4 << 20


def read_table(path):
    rows = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != len(FIELDS):
            sys.exit(f"{path}:{number}: {len(parts)} fields, {len(FIELDS)} expected")
        rows.append(dict(zip(FIELDS, parts)))
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{path}: an id is used twice")
    return rows


def read_waived(path):
    waived = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            ident, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: waiver of {ident} gives no reason")
            waived[ident] = reason.strip()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{path}: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
    return waived


def make_tree(root, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if not source.exists():
            continue
        target = tree / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copytree(source, target, symlinks=True)


def apply_fault(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return f"no file {row['file']}"
    text = path.read_text()
    count = text.count(row["old"])
    if count != 1:
        return f"old text found {count} times in {row['file']}"
    path.write_text(text.replace(row["old"], row["new"]))
    return None


def run_test(tree, test, out, limit):
    env = dict(os.environ)
    env.update(
        TEST_OUT=str(out),
        TEST_FILTER=f"^{re.escape(test)} ",
        TEST_JOBS="1",
        TEST_TIME_LIMIT=str(limit),
        KNOWN_ISSUES=os.devnull,
    )
    start = time.monotonic()
    subprocess.run(
        ["bash", "scripts/run_tests.sh", "dv/tests.list"],
        cwd=tree,
        env=env,
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
        check=False,
    )
    seconds = time.monotonic() - start
    result = out / f"{test}.result"
    log = out / f"{test}.log"
    verdict = result.read_text().split()[0] if result.exists() else None
    return verdict, (log if log.exists() else None), seconds


def log_lines(log):
    # a fault can make a check fire every cycle, so only the head is read and kept
    with open(log, "rb") as stream:
        head = stream.read(LOG_KEEP)
        cut = bool(stream.read(1))
    if cut:
        with open(log, "wb") as stream:
            stream.write(head + b"\n[log cut by the mutant runner]\n")
    return head.decode(errors="replace").splitlines()


def classify(verdict, log, build_error, run_error):
    """Return (outcome, detail); outcome is killed, survived or a reason for no kill."""
    if log is None or verdict is None:
        return "no-log", "the test left no log or result"
    lines = log_lines(log)
    built = [line for line in lines if build_error.search(line)]
    if built:
        return "build-error", built[0].strip()
    failed = [line for line in lines if run_error.search(line) or line.startswith("TEST FAILED")]
    if verdict == "TIMEOUT":
        seen = f", after {len(failed)} error lines" if failed else ""
        return "time-out", f"wall-clock limit reached{seen}"
    if verdict == "PASS":
        return "survived", "TEST PASSED"
    if not failed:
        return "no-check", "failed without a check, assertion or watchdog message"
    first = failed[0].strip()
    if any("watchdog" in line for line in failed):
        kind = "watchdog"
        first = next(line for line in failed if "watchdog" in line).strip()
    elif re.search(r"(checkers/|_chk\.sv)", first):
        kind = "assertion"
    else:
        kind = "check"
    return "killed", f"{kind}: {first}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waived", default="dv/mutants/waived.list")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--filter", default=".", help="regex on the mutant id")
    parser.add_argument("--time-min", type=int, default=300, help="least wall-clock seconds per run")
    parser.add_argument("--time-factor", type=int, default=10, help="limit as a multiple of the clean run")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    args = parser.parse_args()

    for name in ("SIM_TEMPLATE", "SIM_BUILD_ERROR", "SIM_RUN_ERROR"):
        if not os.environ.get(name):
            sys.exit(f"{name} is not set")
    build_error = re.compile(os.environ["SIM_BUILD_ERROR"])
    run_error = re.compile(os.environ["SIM_RUN_ERROR"])
    jobs = max(1, min(args.jobs, MAX_JOBS))

    root = pathlib.Path.cwd()
    rows = [row for row in read_table(args.table) if re.search(args.filter, row["id"])]
    waived = read_waived(args.waived)
    if not rows:
        sys.exit("no mutant selected")
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # CLEAN RUNS
    def clean_run(test):
        work = out / "clean" / test
        make_tree(root, work / "tree")
        if (work / "test").exists():
            shutil.rmtree(work / "test")
        verdict, _, seconds = run_test(work / "tree", test, work / "test", args.time_min * args.time_factor)
        if not args.keep:
            shutil.rmtree(work / "tree")
        return test, verdict, seconds

    tests = sorted({row["test"] for row in rows})
    clean = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, verdict, seconds in pool.map(clean_run, tests):
            clean[test] = (verdict, seconds)
            print(f"clean   {test:26s} {verdict or 'NO RESULT'} {seconds:.0f}s", flush=True)

    # MUTANT RUNS
    def mutant_run(row):
        work = out / row["id"]
        tree = work / "tree"
        verdict, seconds = clean[row["test"]]
        if verdict != "PASS":
            return row, "clean-failed", f"{row['test']} does not pass unchanged", 0.0
        make_tree(root, tree)
        problem = apply_fault(tree, row)
        if problem:
            return row, "apply-error", problem, 0.0
        if (work / "test").exists():
            shutil.rmtree(work / "test")
        limit = max(args.time_min, int(args.time_factor * seconds))
        verdict, log, seconds = run_test(tree, row["test"], work / "test", limit)
        outcome, detail = classify(verdict, log, build_error, run_error)
        if not args.keep:
            shutil.rmtree(tree)
        return row, outcome, detail, seconds

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome, detail, seconds in pool.map(mutant_run, rows):
            if outcome == "survived" and row["id"] in waived:
                outcome = "waived"
                detail = waived[row["id"]]
            results.append((row, outcome, detail, seconds))
            print(f"{row['id']:4s} {outcome:12s} {row['test']:26s} {seconds:5.0f}s  {detail[:150]}", flush=True)

    with open(out / "results.tsv", "w") as table:
        table.write("id\ttest\toutcome\tseconds\tdetail\n")
        for row, outcome, detail, seconds in results:
            table.write(f"{row['id']}\t{row['test']}\t{outcome}\t{seconds:.0f}\t{detail}\n")

    counts = {}
    for _, outcome, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{counts[k]} {k}" for k in sorted(counts)))
    bad = [row["id"] for row, outcome, _, _ in results if outcome not in ("killed", "waived")]
    if bad:
        print("not killed and not waived: " + " ".join(bad))
        sys.exit(1)


if __name__ == "__main__":
    main()
