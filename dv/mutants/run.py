#!/usr/bin/env python3
"""Plant the mutants of the table, each in its own copy of the tree, and run their tests.

A row runs when its state is the one asked for (ci in make mutants).  Its test
is first run on an unchanged copy and must pass there; five times its time
there, and at least a minute, is the wall-clock limit of its mutants.  The
mutant is then planted in a copy of the tree in the build folder and the test
runs through dv/run_tests.py.  Only a failure that the test itself reports (its TEST FAILED
line, its watchdog, an assertion or $error) kills the mutant.  A copy that does
not build, a test that runs out of wall-clock time or ends with no result, a
survivor and a row whose line is gone all fail the run.  A row whose state is
"waived: REASON" is not run; at most two rows may be waived.  A row whose state
is "open: REASON" is a survivor that is neither killed nor proved equivalent.
It is not run and is printed with its reason in every run, like a known
failure of the test list, and it fails the run unless the known issues of
README.rst name it.  A row in any other state, and a table with no row to
run, fail the run too.

A row whose state is "equivalent: REASON" is not simulated.  Its equivalence
proof runs instead, through prove() of equiv/prove.py (eqy on one job with
dv/mutants/equiv/ID.eqy, then sby on each ID_*.sby), with --equiv-timeout as
the limit of each tool run.  The proofs share the pool of --jobs workers with
the mutants and are queued ahead of them, because a proof takes far longer
than a test.  A proof that does not end PASS for every tool fails the run, and
so does a row in that state whose line is gone, which has no ID.eqy or whose
state names a proof file that is missing.  Rows named with --ids run whatever
their state, those in state equivalent by their proof and the others by their
test.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

COLUMNS = ["id", "file", "line", "class", "operator", "old text", "new text", "test", "state"]
MAX_WAIVED = 2
STATE_PREFIXES = ("waived:", "open:", "equivalent:")
# a mutant's wall-clock limit, from the time of its test on the unchanged tree
LIMIT_FACTOR = 5
MIN_LIMIT = 60
HERE = os.path.dirname(os.path.abspath(__file__))
RUNNER = os.path.join(os.path.dirname(HERE), "run_tests.py")
sys.path.insert(0, os.path.join(HERE, "equiv"))

import prove  # noqa: E402


def table_rows(path, columns):
    """(line number, row) for each data line of a tab-separated table whose
    header line starts with the first of columns; comments and blank lines are
    skipped."""
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#") or text.startswith(columns[0] + "\t"):
                continue
            fields = text.split("\t")
            if len(fields) != len(columns):
                raise ValueError(f"{path}:{number}: {len(fields)} columns, {len(columns)} expected")
            yield number, dict(zip(columns, fields))


def read_table(path):
    rows = []
    for number, row in table_rows(path, COLUMNS):
        if not row["line"].isdigit():
            raise ValueError(f"{path}:{number}: line {row['line']!r} is not a number")
        row["number"] = number
        rows.append(row)
    return rows


def locate(lines, row):
    """Index of the row's line in the file, following it if it moved, or None."""
    old = row["old text"]
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    return matches[0] if len(matches) == 1 else None


def copy_tree(root, destination, build):
    build = os.path.abspath(build)
    outputs = {build, os.path.dirname(build)}

    def ignore(folder, names):
        skipped = []
        for name in names:
            path = os.path.abspath(os.path.join(folder, name))
            if name == ".git" or path in outputs or (folder == root and name == "build"):
                skipped.append(name)
        return skipped

    if os.path.exists(destination):
        shutil.rmtree(destination)
    shutil.copytree(root, destination, ignore=ignore, symlinks=True)


def readme_known_issues(root):
    """Text of the known issues section of README.rst, empty when there is none."""
    with open(os.path.join(root, "README.rst"), encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^Known issues\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    return match.group(1) if match else ""


def listed_tests(root):
    names = set()
    with open(os.path.join(root, "dv", "tests.list"), encoding="utf-8") as handle:
        for text in handle:
            words = text.split("#", 1)[0].split()
            if words:
                names.add(words[0])
    return names


def run_tests(source, build, tests, args, jobs, timeout, apart=False):
    os.makedirs(build, exist_ok=True)
    table = os.path.join(build, "results.tsv")
    if os.path.exists(table):
        os.remove(table)
    command = [sys.executable, RUNNER, "--tests", "dv/tests.list", "--known", os.devnull,
               "--sim", args.sim, "--build", build, "--root", source,
               "--jobs", str(jobs), "--timeout", str(timeout), "--only", *tests]
    if args.random_state:
        command += ["--random-state", args.random_state]
    if getattr(args, "sim_alone", None):
        command += ["--sim-alone", args.sim_alone]
    if apart:
        command.append("--apart")
    with open(os.path.join(build, "runner.log"), "w", encoding="utf-8") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                       check=False)
    results = {}
    if os.path.exists(table):
        with open(table, encoding="utf-8") as handle:
            for entry in csv.DictReader(handle, delimiter="\t"):
                results[entry["name"]] = (entry["status"], entry["detail"], entry["log"],
                                          float(entry["seconds"]))
    return results


def run_mutant(row, args, root, timeout):
    folder = os.path.join(os.path.abspath(args.build), row["id"])
    source = os.path.join(folder, "src")
    copy_tree(root, source, args.build)
    path = os.path.join(source, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return "line gone", "the old text is not in the copy"
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new text"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    results = run_tests(source, os.path.join(folder, "run"), [row["test"]], args, 1, timeout)
    status, detail, log, _ = results.get(row["test"], ("no result", "the runner wrote no result", "", 0))
    verdict = {"fail": "killed", "pass": "survived", "no-build": "no build",
               "timeout": "timeout"}.get(status, "no result")
    where = f"line {index + 1}" if index + 1 != int(row["line"]) else ""
    return verdict, " ".join(part for part in (where, detail, f"log: {log}" if log else "") if part)


def prove_row(row, args, root):
    try:
        results = prove.prove(row["id"], root, os.path.join(args.build, "equiv"),
                              args.equiv_timeout, 1, os.path.join(root, args.table))
    except OSError as error:
        results = [("ERROR", str(error))]
    verdict = "proved" if all(status == "PASS" for status, _ in results) else "not proved"
    return verdict, "; ".join(f"{status} {detail}" for status, detail in results)


def claimed_equivalent(row):
    return row["state"].startswith("equivalent")


def line_gone(row, root):
    """Why the row cannot be planted in the tree as it is, or None."""
    path = os.path.join(root, row["file"])
    if not row["file"].startswith("rtl/") or not os.path.isfile(path):
        return f"{row['file']} is not a file of rtl/"
    with open(path, encoding="utf-8") as handle:
        if locate(handle.read().split("\n"), row) is None:
            return f"{row['file']}:{row['line']} no longer holds its old text"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--state", default="ci", help="run the rows in this state")
    parser.add_argument("--ids", nargs="*", default=[], help="run these rows whatever their state")
    parser.add_argument("--sim", default=os.environ.get("SIM_CMD"))
    parser.add_argument("--sim-alone", default=os.environ.get("SIM_ALONE_CMD"))
    parser.add_argument("--random-state", default=os.environ.get("SIM_RANDOM_STATE"))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--equiv-timeout", type=float, default=1800.0,
                        help="limit of each eqy or sby run of a proof, in seconds")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    try:
        rows = read_table(os.path.join(root, args.table))
    except (OSError, ValueError) as error:
        sys.exit(f"mutants: {error}")

    problems = 0
    # a row that no state below takes would be neither run nor reported
    for row in rows:
        if row["state"] not in (args.state, "ci") and not row["state"].startswith(STATE_PREFIXES):
            print(f"ERROR      {row['id']} is in state {row['state'].split(':')[0]!r}, which the table does not define")
            problems += 1

    waived = [row for row in rows if row["state"].startswith("waived")]
    for row in waived:
        if not row["state"].partition(":")[2].strip():
            print(f"ERROR      {row['id']} is waived without a reason")
            problems += 1
    if len(waived) > MAX_WAIVED:
        print(f"ERROR      {len(waived)} rows are waived, at most {MAX_WAIVED} may be")
        problems += 1

    # survivors that are neither killed nor proved equivalent, each a known issue
    still_open = [row for row in rows if row["state"].startswith("open")]
    known_issues = readme_known_issues(root)
    for row in still_open:
        print(f"OPEN       {row['id']} {row['state'].partition(':')[2].strip()}")
        if not re.search(rf"\b{re.escape(row['id'])}\b", known_issues):
            print(f"ERROR      open row {row['id']} is not named in the known issues of README.rst")
            problems += 1

    if args.ids:
        selected = [row for row in rows if row["id"] in args.ids]
        for identity in sorted(set(args.ids) - {row["id"] for row in rows}):
            print(f"ERROR      {identity} is not a row of {args.table}")
            problems += 1
    else:
        selected = [row for row in rows
                    if row["state"] == args.state or claimed_equivalent(row)]
    claimed = [row for row in selected if claimed_equivalent(row)]
    ready = []
    gone = 0
    try:
        known_tests = listed_tests(root)
    except OSError as error:
        sys.exit(f"mutants: {error}")
    for row in selected:
        if claimed_equivalent(row):
            continue
        reason = line_gone(row, root)
        if not row["test"]:
            print(f"ERROR      {row['id']} has no test")
            problems += 1
        elif row["test"] not in known_tests:
            print(f"ERROR      {row['id']} names test {row['test']}, which is not in dv/tests.list")
            problems += 1
        elif row["old text"] == row["new text"]:
            print(f"ERROR      {row['id']} changes nothing")
            problems += 1
        elif reason:
            print(f"LINE GONE  {row['id']} {reason}")
            problems += 1
            gone += 1
        else:
            ready.append(row)

    counts = {"line gone": gone}
    provable = []
    for row in claimed:
        reason = "changes nothing" if row["old text"] == row["new text"] else line_gone(row, root)
        if reason:
            print(f"NOT PROVED {row['id']} {reason}")
            counts["not proved"] = counts.get("not proved", 0) + 1
            problems += 1
        else:
            provable.append(row)

    if not selected:
        print(f"mutants: no rows in state {args.state}" if not args.ids else "mutants: no such rows")
    if ready and not args.sim:
        sys.exit("mutants: no simulator command (--sim or SIM_CMD)")

    tests = sorted({row["test"] for row in ready})
    limits = {}
    if tests:
        baseline_dir = os.path.join(os.path.abspath(args.build), "baseline")
        copy_tree(root, os.path.join(baseline_dir, "src"), args.build)
        # each test compiles on its own, as its mutants will, because its time sets their limit
        baseline = run_tests(os.path.join(baseline_dir, "src"), os.path.join(baseline_dir, "run"),
                             tests, args, args.jobs, args.timeout, apart=True)
        for test in tests:
            status, detail, log, seconds = baseline.get(test, ("missing", "not in dv/tests.list", "", 0))
            if status == "pass":
                limits[test] = min(args.timeout, max(MIN_LIMIT, LIMIT_FACTOR * seconds))
            else:
                print(f"ERROR      test {test} does not pass on the unchanged tree: {status} {detail} {log}")
                problems += 1

    runnable = [row for row in ready if row["test"] in limits]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(prove_row, row, args, root): row for row in provable}
        futures.update({pool.submit(run_mutant, row, args, root, limits[row["test"]]): row
                        for row in runnable})
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, detail = future.result()
            counts[verdict] = counts.get(verdict, 0) + 1
            if verdict not in ("killed", "proved"):
                problems += 1
            print(f"{verdict.upper():<10} {row['id']} {row['class']:<8} {row['operator']:<16} "
                  f"{row['file']}:{row['line']}{'' if claimed_equivalent(row) else ' by ' + row['test']}  "
                  f"{detail}", flush=True)

    summary = ", ".join(f"{counts.get(name, 0)} {name}" for name in
                        ("killed", "survived", "no build", "timeout", "no result", "line gone",
                         "proved", "not proved"))
    print(f"mutants: {len(runnable)} run, {summary}, {len(waived)} waived, {len(still_open)} open")
    return 1 if problems or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
