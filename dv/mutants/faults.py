#!/usr/bin/env python3
"""Plant the hand-placed faults of dv/mutants/faults.tsv in copies of the tree and run their tests.

Each fault is planted in its own copy of the tree in the build folder, never in
rtl/. Its tests first run on an unchanged copy and must pass there. A fault is
caught when at least one of its tests fails by its own report (TEST FAILED,
the watchdog, an assertion or $error). A build error, a wall-clock time-out
or a run with no result catches nothing.
"""

import argparse
import concurrent.futures
import os
import re
import sys

import run

COLUMNS = ["name", "file", "old text", "new text", "tests", "note"]
ERROR_RE = re.compile(r"\berror\b|TEST FAILED|assertion", re.IGNORECASE)


def read_faults(path):
    faults = {}
    for number, row in run.table_rows(path, COLUMNS):
        if row["old text"] == row["new text"]:
            raise ValueError(f"{path}:{number}: {row['name']} changes nothing")
        if not row["file"].startswith("rtl/"):
            raise ValueError(f"{path}:{number}: {row['file']} is not a file of rtl/")

        # rows of one name are planted together
        fault = faults.setdefault(row["name"], {"edits": [], "tests": []})
        fault["edits"].append(row)
        for test in row["tests"].split():
            if test not in fault["tests"]:
                fault["tests"].append(test)
    return faults


def find_line(lines, old):
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    return matches[0] if len(matches) == 1 else None


def plant(source, edits):
    for edit in edits:
        path = os.path.join(source, edit["file"])
        if not os.path.isfile(path):
            return f"{edit['file']} is not in the copy"
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        index = find_line(lines, edit["old text"])
        if index is None:
            return f"{edit['file']} does not hold its old text on exactly one line"
        text = lines[index]
        lines[index] = text[:len(text) - len(text.lstrip())] + edit["new text"]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
    return None


def unbind_checkers(source):
    # the bind statements live in the checker files, so an empty list drops them all
    with open(os.path.join(source, "rtl", "checkers.f"), "w", encoding="utf-8") as handle:
        handle.write("")


def prepare(root, folder, build, edits, unbound):
    source = os.path.join(folder, "src")
    run.copy_tree(root, source, build)
    problem = plant(source, edits)
    if unbound:
        unbind_checkers(source)
    return source, problem


def first_error(log):
    try:
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if not text.startswith("$ ") and ERROR_RE.search(text):
                    return text.strip()[:200]
    except OSError:
        pass
    return ""


def run_test(source, folder, test, args, limit):
    results = run.run_tests(source, os.path.join(folder, test), [test], args, 1, limit)
    status, detail, log, _ = results.get(test, ("no-result", "the runner wrote no result", "", 0))
    if status == "fail":
        detail = " ".join(part for part in (detail, first_error(log)) if part)
    return test, status, detail, log


def run_fault(name, fault, args, root, limits):
    folder = os.path.join(os.path.abspath(args.build), name)
    source, problem = prepare(root, folder, args.build, fault["edits"], args.unbound)
    if problem:
        return {test: ("not planted", problem, "") for test in fault["tests"]}

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, source, folder, test, args, limits[test])
                   for test in fault["tests"]]
        for future in concurrent.futures.as_completed(futures):
            test, status, detail, log = future.result()
            outcomes[test] = (status, detail, log)
    return outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/faults.tsv")
    parser.add_argument("--names", nargs="*", default=[], help="plant only these faults")
    parser.add_argument("--sim", default=os.environ.get("SIM_CMD"))
    parser.add_argument("--sim-alone", default=os.environ.get("SIM_ALONE_CMD"))
    parser.add_argument("--random-state", default=os.environ.get("SIM_RANDOM_STATE"))
    parser.add_argument("--build", default="build/faults")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--unbound", action="store_true",
                        help="run without the bound checkers, on the unchanged copy too")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    if not args.sim:
        sys.exit("faults: no simulator command (--sim or SIM_CMD)")
    try:
        faults = read_faults(os.path.join(root, args.table))
        known_tests = run.listed_tests(root)
    except (OSError, ValueError) as error:
        sys.exit(f"faults: {error}")
    unknown = [name for name in args.names if name not in faults]
    if unknown:
        sys.exit(f"faults: no fault {' '.join(unknown)} in {args.table}")
    selected = {name: fault for name, fault in faults.items()
                if not args.names or name in args.names}
    if not selected:
        sys.exit(f"faults: {args.table} holds no fault")

    problems = 0
    for name, fault in selected.items():
        if not fault["tests"]:
            print(f"ERROR       {name} names no test")
            problems += 1
        for test in fault["tests"]:
            if test not in known_tests:
                print(f"ERROR       {name} names test {test}, which is not in dv/tests.list")
                problems += 1
    if problems:
        return 1

    # one run of every test on the unchanged tree sets the wall-clock limits
    tests = sorted({test for fault in selected.values() for test in fault["tests"]})
    baseline_dir = os.path.join(os.path.abspath(args.build), "baseline")
    source, _ = prepare(root, baseline_dir, args.build, [], args.unbound)
    baseline = run.run_tests(source, os.path.join(baseline_dir, "run"), tests, args, args.jobs,
                             args.timeout, apart=True)
    limits = {}
    for test in tests:
        status, detail, log, seconds = baseline.get(test, ("missing", "no result", "", 0))
        if status == "pass":
            limits[test] = min(args.timeout, max(run.MIN_LIMIT, run.LIMIT_FACTOR * seconds))
            print(f"BASELINE    {test} passes in {seconds:.1f} s")
        else:
            print(f"ERROR       {test} does not pass on the unchanged tree: {status} {detail} {log}")
            problems += 1

    caught = 0
    for name, fault in selected.items():
        runnable = [test for test in fault["tests"] if test in limits]
        if not runnable:
            print(f"NOT RUN     {name}: none of its tests passes on the unchanged tree")
            continue
        outcomes = run_fault(name, {**fault, "tests": runnable}, args, root, limits)
        for test in runnable:
            status, detail, log = outcomes[test]
            verdict = {"fail": "caught", "pass": "missed", "no-build": "no build",
                       "timeout": "timeout"}.get(status, status)
            print(f"{verdict.upper():<11} {name} by {test}  {detail}"
                  f"{'  log: ' + log if log and status != 'pass' else ''}", flush=True)
        if any(outcomes[test][0] == "fail" for test in runnable):
            caught += 1
            print(f"FAULT       {name} caught")
        else:
            problems += 1
            print(f"FAULT       {name} not caught")

    print(f"faults: {len(selected)} planted, {caught} caught"
          f"{', bound checkers left out' if args.unbound else ''}")
    return 1 if problems or caught != len(selected) else 0


if __name__ == "__main__":
    sys.exit(main())
