#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

COPIED = ["rtl", "dv", "scripts", "syn/macros"]
FIELDS = ["id", "unit", "class", "file", "test", "old", "new"]
LISTS = ["dv/tests.list", "dv/regress.list"]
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


def read_reasons(path, what, limit=None):
    """Rows of a waiver or proof list: an id, then its reason or the proof that was run."""
    reasons = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            ident, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: {what} of {ident} gives no reason")
            reasons[ident] = reason.strip()
    if limit is not None and len(reasons) > limit:
        sys.exit(f"{path}: {len(reasons)} rows {what}, at most {limit} allowed")
    return reasons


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


WORKER_SLOTS = {}
WORKER_LOCK = threading.Lock()


def worker_slot():
    # each worker thread of the pool pins its runs to a core of its own
    with WORKER_LOCK:
        return WORKER_SLOTS.setdefault(threading.get_ident(), len(WORKER_SLOTS))


def run_test(tree, test, out, limit):
    env = dict(os.environ)
    env.update(
        TEST_CPU_BASE=str(worker_slot()),
        TEST_OUT=str(out),
        TEST_FILTER=f"^{re.escape(test)} ",
        TEST_JOBS="1",
        TEST_TIME_LIMIT=str(limit),
        KNOWN_ISSUES=os.devnull,
    )
    start = time.monotonic()
    subprocess.run(
        ["bash", "scripts/run_tests.sh"] + [name for name in LISTS if (tree / name).exists()],
        cwd=tree,
        env=env,
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
        check=False,
    )
    seconds = time.monotonic() - start
    verdict, cpu = read_result(out / f"{test}.result")
    log = out / f"{test}.log"
    return verdict, (log if log.exists() else None), seconds, cpu


def read_result(path):
    """Verdict and CPU seconds of one line of the test runner, or None."""
    if not path.exists():
        return None, 0.0
    parts = path.read_text().split()
    cpu = float(parts[3]) if len(parts) > 3 else 0.0
    return parts[0], cpu


def newest_source(root):
    newest = 0.0
    for name in COPIED + LISTS:
        source = root / name
        if source.is_file():
            newest = max(newest, source.stat().st_mtime)
        elif source.is_dir():
            for path in source.rglob("*"):
                if path.is_file():
                    newest = max(newest, path.stat().st_mtime)
    return newest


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
    parser.add_argument("--proved", default="dv/mutants/proved.list")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--filter", default=".", help="regex on the mutant id")
    parser.add_argument("--clean-results", help="test runner output whose passes stand for the clean runs")
    parser.add_argument("--time-min", type=int, default=300, help="least wall-clock seconds per run")
    parser.add_argument("--time-factor", type=int, default=10, help="limit as a multiple of the clean run")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--list", action="store_true", help="print the selected rows and stop")
    args = parser.parse_args()

    for name in ("SIM_TEMPLATE", "SIM_BUILD_ERROR", "SIM_RUN_ERROR"):
        if not os.environ.get(name):
            sys.exit(f"{name} is not set")
    build_error = re.compile(os.environ["SIM_BUILD_ERROR"])
    run_error = re.compile(os.environ["SIM_RUN_ERROR"])
    jobs = max(1, min(args.jobs, MAX_JOBS))

    root = pathlib.Path.cwd()
    table = read_table(args.table)
    rows = [row for row in table if re.search(args.filter, row["id"])]
    waived = read_reasons(args.waived, "waived", MAX_WAIVED)
    proved = read_reasons(args.proved, "proved")
    if not rows:
        sys.exit("no mutant selected")
    print(f"{len(table)} rows in {args.table}, {len(rows)} selected, {len(waived)} waived "
          f"(at most {MAX_WAIVED}), {len(proved)} proved", flush=True)
    if args.list:
        for row in rows:
            print(f"{row['id']:4s} {row['file']} {row['test']}")
        return
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # CLEAN RUNS
    # A pass of the test runner on the same sources stands for a clean run. A
    # result older than any source file is not taken, and the test is run again.
    taken = {}
    if args.clean_results:
        results = pathlib.Path(args.clean_results)
        newest = newest_source(root)
        for row in rows:
            path = results / f"{row['test']}.result"
            verdict, cpu = read_result(path)
            if verdict == "PASS" and path.stat().st_mtime > newest:
                taken[row["test"]] = (verdict, float(path.read_text().split()[2]), 0.0)

    def clean_run(test):
        if test in taken:
            return (test,) + taken[test] + (True,)
        work = out / "clean" / test
        make_tree(root, work / "tree")
        if (work / "test").exists():
            shutil.rmtree(work / "test")
        verdict, _, seconds, cpu = run_test(work / "tree", test, work / "test", args.time_min * args.time_factor)
        if not args.keep:
            shutil.rmtree(work / "tree")
        return test, verdict, seconds, cpu, False

    tests = sorted({row["test"] for row in rows})
    clean = {}
    clean_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, verdict, seconds, cpu, reused in pool.map(clean_run, tests):
            clean[test] = (verdict, seconds)
            clean_cpu += cpu
            source = f"passed in {args.clean_results}" if reused else f"{seconds:.0f}s, {cpu:.1f}s CPU"
            print(f"clean   {test:26s} {verdict or 'NO RESULT'} ({source})", flush=True)

    # MUTANT RUNS
    def mutant_run(row):
        work = out / row["id"]
        tree = work / "tree"
        verdict, seconds = clean[row["test"]]
        if verdict != "PASS":
            return row, "clean-failed", f"{row['test']} does not pass unchanged", 0.0, 0.0
        make_tree(root, tree)
        problem = apply_fault(tree, row)
        if problem:
            return row, "apply-error", problem, 0.0, 0.0
        if (work / "test").exists():
            shutil.rmtree(work / "test")
        limit = max(args.time_min, int(args.time_factor * seconds))
        verdict, log, seconds, cpu = run_test(tree, row["test"], work / "test", limit)
        outcome, detail = classify(verdict, log, build_error, run_error)
        if not args.keep:
            shutil.rmtree(tree)
        return row, outcome, detail, seconds, cpu

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome, detail, seconds, cpu in pool.map(mutant_run, rows):
            if outcome == "survived" and row["id"] in proved:
                outcome = "proved"
                detail = proved[row["id"]]
            elif outcome == "survived" and row["id"] in waived:
                outcome = "waived"
                detail = waived[row["id"]]
            results.append((row, outcome, detail, seconds, cpu))
            print(f"{row['id']:4s} {outcome:12s} {row['test']:26s} {seconds:5.0f}s {cpu:6.1f}s CPU  {detail[:150]}",
                  flush=True)

    with open(out / "results.tsv", "w") as table:
        table.write("id\ttest\toutcome\tseconds\tcpu\tdetail\n")
        for row, outcome, detail, seconds, cpu in results:
            table.write(f"{row['id']}\t{row['test']}\t{outcome}\t{seconds:.0f}\t{cpu:.1f}\t{detail}\n")

    counts = {name: 0 for name in ("killed", "survived", "proved", "waived")}
    for _, outcome, _, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    mutant_cpu = sum(cpu for _, _, _, _, cpu in results)
    print(", ".join(f"{counts[name]} {name}" for name in counts))
    print(f"CPU time (user plus system): {clean_cpu:.1f}s of clean runs, {mutant_cpu:.1f}s of mutant runs")
    bad = [row["id"] for row, outcome, _, _, _ in results if outcome not in ("killed", "proved", "waived")]
    if bad:
        print("neither killed, proved nor waived: " + " ".join(bad))
        sys.exit(1)


if __name__ == "__main__":
    main()
