#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL with Verilator over the top-level tests.

Each testbench of the chosen rows of dv/tests.list is built once with
--coverage-line and --coverage-user, the rows run in parallel, and their data
is merged with verilator_coverage.  A row with +random_state is left out (and
named in the report), because Verilator has no random start state for one
module alone; naming it alone in --select is an error.  Rows are
judged as dv/run_tests.py judges them, and a passing row must also have written
its coverage data.

What is counted, over the files under --rtl only:

  point    one coverage point of Verilator at one place in the source.  The
           instances, parameter sets and generate copies of a statement share
           the place, so their counts are added.
  line     a source line named by a line or branch point.  It is covered when
           every point that names it was reached at least once.  An else arm
           without statements names no line and counts as a branch only.
  branch   one arm of a decision: the if and else arms and the then and else
           arms of ?: (Verilator's branch points), and each case item and each
           if of an else-if chain (its line points other than "block").

Covergroup bins and cover properties are reported, but do not decide the exit
status.

The waiver file holds one exclusion a line: a file pattern, relative to the
repository and matched with fnmatch, then either nothing (the whole file), line
ranges ("rtl/dmt_top.sv 10-12,40") or "function" and function names, whose
lines are found in the source before the build.  The reason stands after a #
on the same line or in the comment block right above, which serves every waiver
up to the next blank line.  A waiver without a reason or one that matches no
point fails the run, and so does a waived function that runs in simulation,
because such a waiver is meant for functions evaluated at elaboration only.

The exit status is 0 only when every build, run and merge succeeds, every row
passes, and both the line and the branch figure reach --threshold percent.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
# the runner is imported for its row reader and judge; keep its cache out of the tree
sys.dont_write_bytecode = True
import run_tests  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    # warnings are the business of make lint
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # the counters make the model files large enough that -Os takes five times as long
    # to compile as -O1, and that compile is most of the run
    "-MAKEFLAGS", "OPT_FAST=-O1",
]
BINARY = "sim"
BRANCH_TYPES = {"branch"}
LINE_TYPES = {"line", "branch"}


class CoverageError(Exception):
    pass


# waivers

def read_waivers(path):
    waivers = []
    comment = None
    in_comment = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                comment = None
                in_comment = False
                continue
            if text.startswith("#"):
                text = text.lstrip("#").strip()
                comment = f"{comment} {text}" if comment and in_comment else text
                in_comment = True
                continue
            in_comment = False
            body, _, reason = text.partition("#")
            reason = reason.strip() or comment
            words = body.split()
            if not reason:
                raise CoverageError(f"{path}:{number}: the waiver has no reason")
            waiver = {"number": number, "pattern": words[0], "ranges": [], "functions": [],
                      "reason": reason, "points": 0, "reached": 0, "spans": {}}
            if len(words) > 2 and words[1] == "function":
                waiver["functions"] = words[2:]
            elif len(words) == 2:
                for part in words[1].split(","):
                    match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
                    if not match:
                        raise CoverageError(f"{path}:{number}: bad line range {part!r}")
                    first = int(match.group(1))
                    last = int(match.group(2) or first)
                    if last < first:
                        raise CoverageError(f"{path}:{number}: empty line range {part!r}")
                    waiver["ranges"].append((first, last))
            elif len(words) != 1:
                raise CoverageError(f"{path}:{number}: expected 'PATTERN [RANGES]' "
                                    "or 'PATTERN function NAME...'")
            waivers.append(waiver)
    return waivers


def function_spans(root, path, names):
    """Line spans of the named functions in one source file."""
    spans = []
    with open(os.path.join(root, path), encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    for name in names:
        start = re.compile(rf"\bfunction\b.*\b{re.escape(name)}\s*\(")
        for index, text in enumerate(lines):
            if start.search(text.split("//", 1)[0]):
                end = next((i for i in range(index, len(lines))
                            if re.search(r"\bendfunction\b", lines[i])), index)
                spans.append((index + 1, end + 1))
    return spans


def resolve_functions(waivers, root):
    """Find the lines of the waived functions before the build reads the sources."""
    for waiver in waivers:
        if not waiver["functions"]:
            continue
        for folder, _, names in os.walk(root):
            for name in names:
                path = os.path.relpath(os.path.join(folder, name), root)
                if fnmatch.fnmatchcase(path, waiver["pattern"]):
                    waiver["spans"][path] = function_spans(root, path, waiver["functions"])


def waiver_of(waivers, path, line):
    for waiver in waivers:
        if not fnmatch.fnmatchcase(path, waiver["pattern"]):
            continue
        if waiver["functions"]:
            if any(a <= line <= b for a, b in waiver["spans"].get(path, [])):
                return waiver
        elif not waiver["ranges"] or any(a <= line <= b for a, b in waiver["ranges"]):
            return waiver
    return None


# coverage data

def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_data(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text)
            if match:
                fields = parse_key(match.group(1))
                fields["count"] = int(match.group(2))
                points.append(fields)
    return points


def source_lines(spec, line):
    lines = set()
    for part in (spec or "").split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part.strip())
        if match:
            first = int(match.group(1))
            lines.update(range(first, int(match.group(2) or first) + 1))
    return lines or {line}


def relative(root, path):
    full = path if os.path.isabs(path) else os.path.join(root, path)
    return os.path.relpath(os.path.realpath(full), os.path.realpath(root))


def is_branch(point):
    kind = point.get("t")
    return kind in BRANCH_TYPES or (kind == "line" and point.get("o", "block") != "block")


def summarize(points, root, rtl, waivers):
    """Per file: merged code points, lines and branches; and the waived points."""
    merged = {}
    waived = {}
    for point in points:
        kind = point.get("t")
        if kind not in LINE_TYPES or "f" not in point:
            continue
        path = relative(root, point["f"])
        if not path.startswith(rtl):
            continue
        line = int(point.get("l", "0"))
        place = (path, line, point.get("n", ""), kind, point.get("o", ""))
        waiver = waiver_of(waivers, path, line)
        table = waived if waiver else merged
        if place not in table:
            table[place] = {"path": path, "line": line, "kind": kind,
                            "comment": point.get("o", ""), "count": 0,
                            "branch": is_branch(point),
                            "lines": source_lines(point.get("S"), line)
                            if "S" in point or kind == "line" else set()}
            if waiver:
                table[place]["waiver"] = waiver
                waiver["points"] += 1
        table[place]["count"] += point["count"]
    for entry in waived.values():
        entry["waiver"]["reached"] += entry["count"] > 0

    files = {}
    for entry in merged.values():
        record = files.setdefault(entry["path"], {"lines": {}, "branches": []})
        for line in entry["lines"]:
            record["lines"][line] = record["lines"].get(line, True) and entry["count"] > 0
        if entry["branch"]:
            record["branches"].append(entry)
    return files, len(waived)


def user_points(points, root):
    """Covergroup bins and cover properties, as (group, name, count) rows."""
    groups = {}
    for point in points:
        kind = point.get("t")
        if kind == "covergroup":
            group = point.get("page", "").split("/", 1)[-1].replace("__vlAnonCG_", "")
            hierarchy = point.get("h", "")
            parts = hierarchy.split(".")
            item = ".".join(parts[1:-1]) if len(parts) > 2 else hierarchy
            name = point.get("bin", parts[-1])
            key = (f"covergroup {group}", item)
        elif kind == "user":
            path = relative(root, point.get("f", "?"))
            key = ("cover property", path)
            name = f"line {point.get('l', '?')}"
        else:
            continue
        bins = groups.setdefault(key, {})
        bins[name] = bins.get(name, 0) + point["count"]
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


def ranges_of(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in spans]


# steps

def read_times(path):
    times = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as table:
            for text in table.read().splitlines()[1:]:
                fields = text.split("\t")
                if len(fields) >= 3:
                    try:
                        times[fields[0]] = float(fields[2])
                    except ValueError:
                        pass
    return times


def run_logged(command, log_path, cwd, timeout=None):
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except (OSError, subprocess.TimeoutExpired) as error:
            log.write(f"coverage: {error}\n")
            return -1


def build(target, args, build_dir):
    top, filelist = target
    name = re.sub(r"[^A-Za-z0-9]+", "_", os.path.splitext(filelist)[0]).strip("_")
    folder = os.path.join(build_dir, "obj", f"{top}.{name}")
    log_path = folder + ".log"
    os.makedirs(folder, exist_ok=True)
    command = (["verilator"] + VERILATOR_FLAGS +
               ["--top-module", top, "-f", filelist, "--Mdir", folder, "-o", BINARY,
                "-j", str(args.jobs)])
    start = time.monotonic()
    code = run_logged(command, log_path, args.root)
    binary = os.path.join(folder, BINARY)
    ok = code == 0 and os.access(binary, os.X_OK)
    return target, ok, binary, log_path, time.monotonic() - start


def run_row(row, binary, args, data_dir, log_dir):
    data_path = os.path.join(data_dir, f"{row['name']}.dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    template = (f"{shlex.quote(binary)} +verilator+seed+{{seed}} "
                f"+verilator+coverage+file+{shlex.quote(data_path)} {{plusargs}}")
    run_args = argparse.Namespace(sim=template, random_state=None, root=args.root,
                                  timeout=args.timeout)
    row, status, detail, elapsed, log_path = run_tests.run_one(row, run_args, log_dir)
    if status == "pass" and not os.path.exists(data_path):
        status, detail = "no-result", "no coverage data written"
    return row, status, detail, elapsed, log_path, data_path


def choose_rows(rows, patterns, excluded):
    """The rows that the patterns name, and those left out with the reason."""
    chosen = []
    skipped = []
    for pattern in excluded:
        if not any(fnmatch.fnmatchcase(row["name"], pattern) for row in rows):
            print(f"coverage: warning: no test in the list matches the excluded {pattern!r}")
    for pattern in patterns:
        matched = [row for row in rows if fnmatch.fnmatchcase(row["name"], pattern)]
        if not matched:
            raise CoverageError(f"no test in the list matches {pattern!r}")
        for row in matched:
            if any(fnmatch.fnmatchcase(row["name"], other) for other in excluded):
                if (row, "excluded") not in skipped:
                    skipped.append((row, "excluded"))
                continue
            if row in chosen or (row, "random start state") in skipped:
                continue
            if run_tests.plusarg_value(row["plusargs"], "random_state") is None:
                chosen.append(row)
            elif pattern == row["name"]:
                raise CoverageError(f"{row['name']} needs a random start state, "
                                    "which the coverage build has not")
            else:
                skipped.append((row, "random start state"))
    return chosen, skipped


def write_report(report_path, context):
    files = context["files"]
    out = []
    out.append("Line and branch coverage of the RTL")
    out.append("")
    out.append(f"Tests: {len(context['results'])} rows of {context['tests']}, "
               f"built with verilator {' '.join(VERILATOR_FLAGS)}. "
               "The figures merge the rows that passed.")
    for name, status, detail, elapsed in context["results"]:
        out.append(f"  {status:<10} {name:<32} {elapsed:7.1f} s  {detail}")
    for name, reason in context["skipped"]:
        out.append(f"  {'not run':<10} {name:<32} {'':>9}  {reason}")
    out.append("")
    out.append(f"{'file':<40} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total_lines = total_hit = total_branches = total_taken = 0
    for path in sorted(files):
        record = files[path]
        lines = len(record["lines"])
        hit = sum(1 for ok in record["lines"].values() if ok)
        branches = len(record["branches"])
        taken = sum(1 for entry in record["branches"] if entry["count"] > 0)
        total_lines += lines
        total_hit += hit
        total_branches += branches
        total_taken += taken
        out.append(f"{path:<40} {hit:>7}/{lines:<7} {figure(hit, lines):>6} "
                   f"{taken:>7}/{branches:<7} {figure(taken, branches):>6}")
    out.append(f"{'total':<40} {total_hit:>7}/{total_lines:<7} "
               f"{percent(total_hit, total_lines):6.1f} "
               f"{total_taken:>7}/{total_branches:<7} {percent(total_taken, total_branches):6.1f}")
    out.append("")

    out.append("Waivers")
    for waiver in context["waivers"]:
        ranges = ",".join(f"{a}-{b}" if a != b else f"{a}" for a, b in waiver["ranges"])
        if waiver["functions"]:
            ranges = "function " + " ".join(waiver["functions"])
        out.append(f"  {waiver['pattern']} {ranges}".rstrip() +
                   f": {waiver['points']} points, {waiver['reached']} reached. "
                   f"{waiver['reason']}")
    out.append(f"  {context['waived']} points waived in all")
    out.append("")

    out.append("Uncovered, by file (lines not reached; branch arms never taken)")
    for path in sorted(files, key=lambda p: -sum(1 for ok in files[p]["lines"].values()
                                                 if not ok)):
        record = files[path]
        missed = [line for line, ok in record["lines"].items() if not ok]
        arms = sorted((entry["line"], entry["comment"]) for entry in record["branches"]
                      if entry["count"] == 0)
        if not missed and not arms:
            continue
        out.append(f"  {path}")
        if missed:
            out.append(f"    lines: {', '.join(ranges_of(missed))}")
        if arms:
            out.append("    arms: " + ", ".join(f"{line} {comment}" for line, comment in arms))
    out.append("")

    out.append("Cover points (reported, not judged)")
    if not context["user"]:
        out.append("  none")
    for (kind, item), bins in sorted(context["user"].items()):
        hit = sum(1 for count in bins.values() if count > 0)
        out.append(f"  {kind} {item}: {hit}/{len(bins)} bins hit")
        missed = sorted(name for name, count in bins.items() if count == 0)
        if missed:
            out.append("    never hit: " + ", ".join(missed))
    out.append("")
    with open(report_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out))
    return total_hit, total_lines, total_taken, total_branches


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--select", nargs="+", default=["top_*", "regs_header"],
                        help="fnmatch patterns of the rows to run")
    parser.add_argument("--exclude", nargs="*", default=[],
                        help="fnmatch patterns of rows not to run")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--rtl", default="rtl/", help="only files under this folder count")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per test")
    parser.add_argument("--threshold", type=float, default=90.0, help="percent")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    build_dir = os.path.abspath(args.build)
    start = time.monotonic()
    failed = False

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: {tool} is not on PATH", file=sys.stderr)
            return 2
    try:
        waivers = read_waivers(os.path.join(args.root, args.waivers))
        resolve_functions(waivers, args.root)
        rows = run_tests.read_rows(os.path.join(args.root, args.tests))
        rows, skipped = choose_rows(rows, args.select, args.exclude)
        listed = list(rows)
    except (OSError, CoverageError, run_tests.ListError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    for row, reason in skipped:
        print(f"coverage: {row['name']} is not run ({reason})")
    data_dir = os.path.join(build_dir, "data")
    log_dir = os.path.join(build_dir, "logs")
    for folder in (data_dir, log_dir):
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
    for stale in ("merged.dat", "report.txt"):
        if os.path.exists(os.path.join(build_dir, stale)):
            os.remove(os.path.join(build_dir, stale))

    # the testbenches build side by side, and each one's rows start when it is built,
    # the longest of the last run first
    times_path = os.path.join(build_dir, "results.tsv")
    last_times = read_times(times_path)
    rows.sort(key=lambda row: -last_times.get(row["name"], 0.0))
    targets = sorted({(row["top"], row["filelist"]) for row in rows})
    results = []
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(targets)) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners:
        runs = []
        for future in concurrent.futures.as_completed(
                [builders.submit(build, target, args, build_dir) for target in targets]):
            target, ok, binary, log_path, elapsed = future.result()
            if not ok:
                print(f"coverage: build of {target[0]} from {target[1]} failed, log: {log_path}",
                      flush=True)
                failed = True
                continue
            print(f"coverage: built {target[0]} from {target[1]} in {elapsed:.0f} s", flush=True)
            runs += [runners.submit(run_row, row, binary, args, data_dir, log_dir)
                     for row in rows if (row["top"], row["filelist"]) == target]
        for future in concurrent.futures.as_completed(runs):
            row, status, detail, elapsed, log_path, data_path = future.result()
            results.append((row["name"], status, detail, elapsed))
            line = f"{status.upper():<10} {row['name']:<32} {elapsed:7.1f} s"
            if status != "pass":
                line += f"  {detail}  log: {log_path}"
                failed = True
            else:
                data_files.append(data_path)
            print(line, flush=True)
    if failed and not results:
        return 1
    order = {row["name"]: i for i, row in enumerate(listed)}
    results.sort(key=lambda result: order[result[0]])
    with open(times_path, "w", encoding="utf-8") as table:
        table.write("name\tstatus\tseconds\tdetail\n")
        for name, status, detail, elapsed in results:
            table.write(f"{name}\t{status}\t{elapsed:.1f}\t{detail}\n")

    merged_path = os.path.join(build_dir, "merged.dat")
    if not data_files:
        print("coverage: no test wrote coverage data", file=sys.stderr)
        return 1
    code = run_logged(["verilator_coverage", "--write", merged_path] + sorted(data_files),
                      os.path.join(build_dir, "merge.log"), args.root)
    if code != 0 or not os.path.exists(merged_path):
        print(f"coverage: verilator_coverage could not merge, see {build_dir}/merge.log",
              file=sys.stderr)
        return 1
    annotate = os.path.join(build_dir, "annotated")
    shutil.rmtree(annotate, ignore_errors=True)
    code = run_logged(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                       merged_path], os.path.join(build_dir, "annotate.log"), args.root)
    if code != 0:
        print(f"coverage: verilator_coverage could not annotate, see {build_dir}/annotate.log",
              file=sys.stderr)
        failed = True

    points = read_data(merged_path)
    rtl = os.path.normpath(args.rtl) + os.sep
    files, waived = summarize(points, args.root, rtl, waivers)
    if not files:
        print(f"coverage: no coverage point in {args.rtl}", file=sys.stderr)
        return 1
    for waiver in waivers:
        if waiver["points"] == 0:
            print(f"coverage: {args.waivers}:{waiver['number']}: waiver "
                  f"{waiver['pattern']} matches no point", file=sys.stderr)
            failed = True
        if waiver["functions"] and waiver["reached"]:
            print(f"coverage: {args.waivers}:{waiver['number']}: a function of "
                  f"{waiver['pattern']} ran in simulation, so it is not for elaboration only",
                  file=sys.stderr)
            failed = True

    report_path = os.path.join(build_dir, "report.txt")
    hit, lines, taken, branches = write_report(report_path, {
        "files": files, "waivers": waivers, "waived": waived,
        "user": user_points(points, args.root), "results": results, "tests": args.tests,
        "skipped": [(row["name"], reason) for row, reason in skipped]})
    line_figure = percent(hit, lines)
    branch_figure = percent(taken, branches)
    print(f"coverage: report {report_path}, annotated sources {annotate}")
    print(f"coverage: {len(results)} tests, {sum(1 for r in results if r[1] == 'pass')} passed, "
          f"{time.monotonic() - start:.0f} s in all")
    print(f"coverage: lines {line_figure:.1f}% branches {branch_figure:.1f}%")
    if failed:
        print("coverage: failed, a test or waiver is at fault", file=sys.stderr)
        return 1
    if line_figure < args.threshold or branch_figure < args.threshold:
        print(f"coverage: below {args.threshold:g}%", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
