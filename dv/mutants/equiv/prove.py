#!/usr/bin/env python3
"""Run the equivalence proofs of mutant rows, each in a copy of the tree.

Each row ID has its proof in dv/mutants/equiv/ID.eqy, which runs from the top
of the copy and plants the mutant with plant.py.  The copy holds the mutant
table that the caller reads (--table), so the row is planted as that table
gives it.  A proof that holds only in the context the unit gives the module
also has ID_*.sby files, which prove that context on the unchanged RTL.  A row
passes only when eqy and every such sby run report PASS.  FAIL, UNKNOWN, a
time-out, a missing tool, a row missing from the table, a missing ID.eqy and a
missing .eqy or .sby file that the row's state names all fail it.
dv/mutants/run.py calls prove() for every row in state equivalent.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import run  # noqa: E402

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
EQUIV = os.path.join("dv", "mutants", "equiv")


def descendants(root):
    parents = {}
    for name in os.listdir("/proc"):
        if name.isdigit():
            try:
                with open(f"/proc/{name}/stat", encoding="utf-8") as handle:
                    parents[int(name)] = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                pass
    found = []
    frontier = [root]
    while frontier:
        children = [pid for pid, parent in parents.items() if parent in frontier]
        found += children
        frontier = children
    return found


def run_tool(command, source, work, log, timeout):
    name = os.path.basename(command[-1])
    start = time.monotonic()
    try:
        with open(log, "w", encoding="utf-8") as handle:
            process = subprocess.Popen(command, cwd=source, stdout=handle,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            try:
                process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                # eqy starts yosys in sessions of its own, so the whole tree goes
                for pid in [process.pid, *descendants(process.pid)]:
                    try:
                        os.kill(pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
                process.wait()
                return "TIMEOUT", f"{name} no end after {timeout:.0f} s, log: {log}"
    except OSError as error:
        return "ERROR", f"{name} cannot start {command[0]}: {error}"
    seconds = time.monotonic() - start
    # eqy and sby leave a file named after the outcome in their work folder
    for status in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR"):
        if os.path.exists(os.path.join(work, status)):
            return status, f"{name} {seconds:.0f} s, log: {log}"
    return "ERROR", f"{name} no outcome after {seconds:.0f} s, log: {log}"


def prove(identity, root, build, timeout, jobs, table=None):
    """(status, detail) of each tool run of the row's proof, with at least one entry."""
    folder = os.path.join(os.path.abspath(build), identity)
    source = os.path.join(folder, "src")
    table = table or os.path.join(root, TABLE)
    config = os.path.join(EQUIV, f"{identity}.eqy")
    if not os.path.isfile(os.path.join(root, config)):
        return [("ERROR", f"no {config}")]
    try:
        rows = [row for row in run.read_table(table) if row["id"] == identity]
    except (OSError, ValueError) as error:
        return [("ERROR", str(error))]
    if len(rows) != 1:
        return [("ERROR", f"{len(rows)} rows {identity} in {table}")]
    missing = [name for name in re.findall(r"[\w./-]+\.(?:eqy|sby)\b", rows[0]["state"])
               if not os.path.isfile(os.path.join(root, EQUIV, os.path.basename(name)))]
    if missing:
        return [("ERROR", f"its state names {', '.join(missing)}, which {EQUIV} does not hold")]

    run.copy_tree(root, source, build)
    shutil.copyfile(table, os.path.join(source, TABLE))
    results = [run_tool(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(folder, "eqy"), config],
                        source,
                        os.path.join(folder, "eqy"), os.path.join(folder, "eqy.log"), timeout)]
    for name in sorted(os.listdir(os.path.join(root, EQUIV))):
        if name.startswith(f"{identity}_") and name.endswith(".sby"):
            stem = name[:-len(".sby")]
            work = os.path.join(folder, stem)
            results.append(run_tool(["sby", "-f", "-d", work, os.path.join(EQUIV, name)], source,
                                    work, os.path.join(folder, f"{stem}.log"), timeout))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=TABLE, help="mutant table, from the root")
    parser.add_argument("--timeout", type=float, default=1800.0)
    parser.add_argument("--jobs", type=int, default=1, help="partitions that eqy proves at once")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    failed = 0
    for identity in args.ids:
        results = prove(identity, root, args.build, args.timeout, args.jobs,
                        os.path.join(root, args.table))
        for status, detail in results:
            print(f"{status:<8} {identity}  {detail}", flush=True)
        failed += any(status != "PASS" for status, _ in results)
    print(f"equivalence: {len(args.ids) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
