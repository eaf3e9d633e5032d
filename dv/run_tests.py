#!/usr/bin/env python3
"""Run the tests of dv/tests.list in parallel and judge each one from its log.

A row is "name top filelist seed [plusargs...]".  The simulator command is a
template (--sim or SIM_CMD) with the fields {top}, {filelist}, {seed}, {name}
and {cache}; the words {options} and {plusargs} stand for several words.  A row
with +random_state=MODULE adds the words of --random-state (or
SIM_RANDOM_STATE).  The runner adds +test=NAME and +seed=SEED where the row
gives none.

Where the template has {cache}, the rows of one design (top, file list and the
words of --random-state) share one compile.  The first row of the design runs
before the others, in an empty folder that the simulator fills with its
compiled design.  Every other row of the design then runs on its own copy of
that folder, because a run may write to it.  The folders are emptied when the
runner starts, so each design is compiled once a run.  A design of one row
runs with --sim-alone (or SIM_ALONE_CMD) where it is given, a template for a
compile that no other row reads.  With --apart every row is a design of its
own.

The testbench prints "TEST STARTED <test>" first and ends with "TEST PASSED
<test>" or "TEST FAILED <test> [reason]", where <test> is the value of +test.
Outcomes:

  pass       exit 0 and the last result line is TEST PASSED, with no TEST FAILED
  fail       started and ended with a result line, which is TEST FAILED, or the
             exit code is not 0 (an assertion or $error)
  no-build   ended before TEST STARTED
  no-result  started but printed no result line, died by a signal or named
             another test
  timeout    ran past the wall-clock limit
"""

import argparse
import concurrent.futures
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

RESULT_RE = re.compile(r"^\s*TEST (STARTED|PASSED|FAILED)\b\s*(\S*)")


class ListError(Exception):
    pass


def read_rows(path):
    rows = []
    seen = set()
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = shlex.split(text)
            if len(words) < 4:
                raise ListError(f"{path}:{number}: expected 'name top filelist seed [plusargs...]'")
            name, top, filelist, seed = words[:4]
            if not re.fullmatch(r"[A-Za-z0-9_.\-]+", name):
                raise ListError(f"{path}:{number}: bad test name {name!r}")
            if not re.fullmatch(r"\d+", seed):
                raise ListError(f"{path}:{number}: seed {seed!r} is not a number")
            if name in seen:
                raise ListError(f"{path}:{number}: test {name} is listed twice")
            seen.add(name)
            rows.append({"name": name, "top": top, "filelist": filelist,
                         "seed": seed, "plusargs": words[4:]})
    return rows


def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                raise ListError(f"{path}:{number}: a known failure needs a reason")
            known[parts[0]] = parts[1]
    return known


def plusarg_value(plusargs, key):
    for word in plusargs:
        if word.startswith(f"+{key}="):
            return word.split("=", 1)[1]
    return None


def build_command(row, sim_template, random_template, cache=None):
    plusargs = list(row["plusargs"])
    test = plusarg_value(plusargs, "test")
    if test is None:
        test = row["name"]
        plusargs.append(f"+test={test}")
    if plusarg_value(plusargs, "seed") is None:
        plusargs.append(f"+seed={row['seed']}")

    options = []
    module = plusarg_value(plusargs, "random_state")
    if module is not None:
        if not random_template:
            raise ListError(f"{row['name']}: +random_state given but no random-state template")
        fields = {"module": module, "seed": row["seed"]}
        options = [word.format(**fields) for word in shlex.split(random_template)]

    fields = {"top": row["top"], "filelist": row["filelist"],
              "seed": row["seed"], "name": row["name"]}
    words = shlex.split(sim_template)
    if any("{cache}" in word for word in words):
        if cache is None:
            raise ListError(f"{row['name']}: the simulator template has {{cache}} but no folder is given")
        fields["cache"] = cache
    if options and "{options}" not in words:
        raise ListError(f"{row['name']}: the simulator template has no {{options}}")
    command = []
    placed_plusargs = False
    for word in words:
        if word == "{options}":
            command.extend(options)
        elif word == "{plusargs}":
            command.extend(plusargs)
            placed_plusargs = True
        else:
            command.append(word.format(**fields))
    if not placed_plusargs:
        command.extend(plusargs)
    return command, test


def judge(log_text, test, returncode, timed_out):
    if timed_out:
        return "timeout", "wall-clock limit reached"
    started = False
    failed_line = None
    last = None
    for text in log_text.splitlines():
        match = RESULT_RE.match(text)
        if not match:
            continue
        kind, name = match.groups()
        if kind == "STARTED":
            started = True
            continue
        last = (kind, name)
        if kind == "FAILED" and failed_line is None:
            failed_line = text.strip()
    if not started:
        if returncode == 0:
            return "no-result", "no TEST STARTED line"
        return "no-build", f"exit {returncode} before TEST STARTED"
    if returncode < 0 or returncode > 128:
        return "no-result", f"killed by signal (exit {returncode})"
    if last is None:
        return "no-result", f"exit {returncode} with no TEST PASSED or TEST FAILED line"
    if last[1] != test:
        return "no-result", f"result line names {last[1]!r}, not {test!r}"
    if failed_line is not None:
        return "fail", failed_line
    if returncode != 0:
        return "fail", f"exit {returncode} after TEST PASSED (assertion or $error)"
    if last[0] == "PASSED":
        return "pass", ""
    return "no-result", "unrecognised result line"


def run_one(row, args, log_dir, cache=None, template=None):
    log_path = os.path.join(log_dir, f"{row['name']}.log")
    try:
        command, test = build_command(row, template or args.sim, args.random_state, cache)
    except (ListError, KeyError, IndexError, ValueError) as error:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"runner: {error}\n")
        return row, "no-build", f"bad command: {error}", 0.0, log_path

    env = dict(os.environ)
    env["TEST_OUTPUT_DIR"] = os.path.abspath(os.path.join(log_dir, row["name"]))
    os.makedirs(env["TEST_OUTPUT_DIR"], exist_ok=True)
    start = time.monotonic()
    timed_out = False
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=args.root, stdout=log,
                                       stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL,
                                       start_new_session=True, env=env)
        except OSError as error:
            log.write(f"runner: cannot start: {error}\n")
            return row, "no-build", f"cannot start: {error}", 0.0, log_path
        try:
            returncode = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            returncode = process.wait()
    elapsed = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    status, detail = judge(text, test, returncode, timed_out)
    if timed_out:
        detail = f"no end after {args.timeout} s"
    return row, status, detail, elapsed, log_path


def design_groups(rows, random_template, apart=False):
    """Rows by design, in list order; a row in a random start state is a design of its own."""
    if apart:
        return [[row] for row in rows]
    groups = {}
    for row in rows:
        module = plusarg_value(row["plusargs"], "random_state")
        options = (module, row["seed"]) if module is not None and random_template else None
        groups.setdefault((row["top"], row["filelist"], options), []).append(row)
    return list(groups.values())


def run_rows(rows, args, log_dir):
    """Run every row, JOBS at a time, and yield each result as it comes."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        if "{cache}" not in args.sim:
            futures = [pool.submit(run_one, row, args, log_dir) for row in rows]
            for future in concurrent.futures.as_completed(futures):
                yield future.result()
            return

        designs = os.path.abspath(os.path.join(args.build, "designs"))
        shutil.rmtree(designs, ignore_errors=True)
        os.makedirs(designs)
        done = queue.Queue()
        lock = threading.Lock()

        def guarded(row, cache, template=None):
            try:
                return run_one(row, args, log_dir, cache, template)
            except Exception as error:  # a lost row would stall the queue
                return row, "no-result", f"runner: {error!r}", 0.0, os.path.join(
                    log_dir, f"{row['name']}.log")

        def run_design(number, group):
            folder = os.path.join(designs, str(number))
            try:
                os.makedirs(folder)
            except OSError as error:
                for row in group:
                    done.put((row, "no-build", f"runner: cannot make {folder}: {error}", 0.0,
                              os.path.join(log_dir, f"{row['name']}.log")))
                return
            alone = args.sim_alone if len(group) == 1 else None
            done.put(guarded(group[0], folder, alone))
            left = [len(group) - 1]

            def run_copy(row):
                copy = f"{folder}.{row['name']}"
                try:
                    shutil.copytree(folder, copy, symlinks=True)
                    done.put(guarded(row, copy))
                except OSError as error:
                    done.put((row, "no-build", f"runner: cannot copy the compiled design: {error}",
                              0.0, os.path.join(log_dir, f"{row['name']}.log")))
                finally:
                    shutil.rmtree(copy, ignore_errors=True)
                    with lock:
                        left[0] -= 1
                        if left[0] == 0:
                            shutil.rmtree(folder, ignore_errors=True)

            if len(group) == 1:
                shutil.rmtree(folder, ignore_errors=True)
            for row in group[1:]:
                pool.submit(run_copy, row)

        for number, group in enumerate(design_groups(rows, args.random_state, args.apart)):
            pool.submit(run_design, number, group)
        for _ in rows:
            yield done.get()
        shutil.rmtree(designs, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--sim", default=os.environ.get("SIM_CMD"))
    parser.add_argument("--sim-alone", default=os.environ.get("SIM_ALONE_CMD"),
                        help="simulator command for a design of one row")
    parser.add_argument("--random-state", default=os.environ.get("SIM_RANDOM_STATE"))
    parser.add_argument("--apart", action="store_true",
                        help="compile every row on its own, so that its time includes a compile")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--root", default=".", help="folder the simulator runs in")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per test")
    parser.add_argument("--only", nargs="*", default=[], help="run only these tests")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    for stale in ("results.tsv", "summary.txt"):
        if os.path.exists(os.path.join(args.build, stale)):
            os.remove(os.path.join(args.build, stale))
    if not args.sim:
        print("run_tests: no simulator command (--sim or SIM_CMD)", file=sys.stderr)
        print("0 passed, 0 failed")
        return 2
    try:
        rows = read_rows(os.path.join(args.root, args.tests))
        known = read_known(os.path.join(args.root, args.known))
    except (OSError, ListError, ValueError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        print("0 passed, 0 failed")
        return 2

    names = {row["name"] for row in rows}
    for name in args.only:
        if name not in names:
            print(f"run_tests: no test {name} in {args.tests}", file=sys.stderr)
            print("0 passed, 0 failed")
            return 2
    for name in sorted(set(known) - names):
        print(f"warning: known failure {name} is not in {args.tests}")
    if args.only:
        rows = [row for row in rows if row["name"] in args.only]

    log_dir = os.path.abspath(os.path.join(args.build, "logs"))
    os.makedirs(log_dir, exist_ok=True)
    results = {}
    for row, status, detail, elapsed, log_path in run_rows(rows, args, log_dir):
        results[row["name"]] = (status, detail, elapsed, log_path)
        mark = status.upper()
        if row["name"] in known:
            mark += " (known failure)" if status != "pass" else " (listed as known failure)"
        line = f"{mark:<28} {row['name']:<32} {elapsed:7.1f} s"
        if status != "pass":
            line += f"  {detail}  log: {os.path.relpath(log_path)}"
        print(line, flush=True)

    with open(os.path.join(args.build, "results.tsv"), "w", encoding="utf-8") as table:
        table.write("name\tstatus\tknown\tseconds\tlog\tdetail\n")
        for row in rows:
            status, detail, elapsed, log_path = results[row["name"]]
            table.write(f"{row['name']}\t{status}\t{'yes' if row['name'] in known else 'no'}"
                        f"\t{elapsed:.1f}\t{log_path}\t{detail}\n")

    passed = sum(1 for status, *_ in results.values() if status == "pass")
    known_failed = sum(1 for name, (status, *_) in results.items()
                       if status != "pass" and name in known)
    known_passed = sum(1 for name, (status, *_) in results.items()
                       if status == "pass" and name in known)
    failed = sum(1 for name, (status, *_) in results.items()
                 if status != "pass" and name not in known)
    if known_failed or known_passed:
        print(f"known failures: {known_failed} failed as listed, "
              f"{known_passed} listed but passed")
    summary = f"{passed} passed, {failed} failed"
    with open(os.path.join(args.build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(summary + "\n")
    print(summary)
    if not results:
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
