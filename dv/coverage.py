#!/usr/bin/env python3
"""Line and branch coverage of rtl/ with Verilator, and the bins of the test plan.

Each testbench of the chosen rows is built once with line and user coverage,
the rows run as dv/run_tests.py runs them, and the data of the rows that pass
is merged by verilator_coverage. A point is one coverage point of Verilator
at one place in the source, its instances added up. A point names the lines
of its statements, or else its own line, and a line is covered when every
point that names it was reached. A branch is a branch point (if and else,
then and else of ?:) or a line point that is not a plain block (a case item or
an else-if). The bins named in the test plan must each be printed as
"COVER <bin>" by a passing row, or be counted in the coverage data of a
passing row as bin <bin> of a covergroup named <group>_cover, for a plan bin
<group>.<bin>.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # the counters make the model large: -Os would compile it five times slower than -O1, and
    # the code that runs once is left unoptimized
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
]
COVER_RE = re.compile(r"^COVER (\S+)")
PLAN_BIN_RE = re.compile(r"^``([a-z0-9_]+\.[a-z0-9_]+)``\s+(\S.*)$")


def fail(text):
    print(f"coverage: {text}", file=sys.stderr)
    sys.exit(1)


def read_waivers(path, root):
    """Waivers as (pattern, lines or None, function names, reason); reasons stand above."""
    waivers = []
    reason = ""
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                reason = ""
            elif text.startswith("#"):
                reason = f"{reason} {text.lstrip('# ')}".strip()
            else:
                words = text.split()
                if not reason:
                    fail(f"{path}:{number}: the waiver has no reason above it")
                lines, functions = None, []
                if len(words) > 2 and words[1] == "function":
                    functions = words[2:]
                elif len(words) == 2:
                    lines = set()
                    for part in words[1].split(","):
                        first, _, last = part.partition("-")
                        lines.update(range(int(first), int(last or first) + 1))
                waivers.append({"pattern": words[0], "lines": lines, "functions": functions,
                                "reason": reason, "spans": {}, "points": 0, "reached": 0})
    for waiver in waivers:
        for name in waiver["functions"]:
            for folder, _, files in os.walk(os.path.join(root, "rtl")):
                for file in files:
                    relative = os.path.relpath(os.path.join(folder, file), root)
                    if fnmatch.fnmatchcase(relative, waiver["pattern"]):
                        waiver["spans"].setdefault(relative, set()).update(
                            function_lines(os.path.join(root, relative), name))
    return waivers


def function_lines(path, name):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for index, text in enumerate(lines):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text.split("//")[0]):
            end = next(i for i in range(index, len(lines)) if "endfunction" in lines[i])
            return range(index + 1, end + 2)
    fail(f"no function {name} in {path}")


def waiver_of(waivers, path, line):
    for waiver in waivers:
        if not fnmatch.fnmatchcase(path, waiver["pattern"]):
            continue
        if waiver["functions"]:
            if line in waiver["spans"].get(path, ()):
                return waiver
        elif waiver["lines"] is None or line in waiver["lines"]:
            return waiver
    return None


def read_points(path, root):
    """Merged points as {(file, line, number, type, comment, page, lines): count}."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")
                          if "\x02" in part)
            source = os.path.relpath(os.path.realpath(os.path.join(root, fields.get("f", ""))),
                                     root)
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""), fields.get("page", ""), fields.get("S", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def covergroup_bins(path):
    """Covergroup bins that a data file counts, as group.bin, the group without _cover."""
    counted = set()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match or int(match.group(2)) == 0:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")
                          if "\x02" in part)
            group = fields.get("h", "").split(".", 1)[0]
            if fields.get("t") == "covergroup" and group.endswith("_cover") and "bin" in fields:
                counted.add(f"{group[:-len('_cover')]}.{fields['bin']}")
    return counted


def build(target, args):
    top, filelist = target
    folder = os.path.join(args.build, "obj", top + "." + re.sub(r"\W+", "_", filelist))
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-f", filelist,
               "--Mdir", folder, "-o", "sim", "-j", str(args.jobs)]
    os.makedirs(folder, exist_ok=True)
    with open(folder + ".log", "w", encoding="utf-8") as log:
        code = subprocess.run(command, cwd=args.root, stdout=log, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode
    return target, code == 0, os.path.join(folder, "sim"), folder + ".log"


def run_row(row, binary, args):
    data = os.path.join(args.build, "data", row["name"] + ".dat")
    template = (f"{shlex.quote(binary)} +verilator+seed+{{seed}} "
                f"+verilator+coverage+file+{shlex.quote(data)} {{plusargs}}")
    settings = argparse.Namespace(sim=template, random_state=None, root=args.root,
                                  timeout=args.timeout)
    row, status, detail, elapsed, log = run_tests.run_one(row, settings,
                                                          os.path.join(args.build, "logs"))
    if status == "pass" and not os.path.exists(data):
        status, detail = "no-result", "no coverage data written"
    return row, status, detail, elapsed, log, data


def build_and_run(rows, args, known, start):
    """Build each testbench once and run its rows as soon as it is built."""
    for folder in ("data", "logs"):
        subprocess.run(["rm", "-rf", os.path.join(args.build, folder)], check=True)
        os.makedirs(os.path.join(args.build, folder))
    results = []
    failed = False
    targets = sorted({(row["top"], row["filelist"]) for row in rows})
    with concurrent.futures.ThreadPoolExecutor(len(targets)) as builders, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runners:
        runs = []
        for future in concurrent.futures.as_completed(
                [builders.submit(build, target, args) for target in targets]):
            target, built, binary, log = future.result()
            print(f"coverage: build of {target[0]} {'done' if built else 'failed, see ' + log}"
                  f" at {time.monotonic() - start:.0f} s", flush=True)
            failed |= not built
            if built:
                runs += [runners.submit(run_row, row, binary, args) for row in rows
                         if (row["top"], row["filelist"]) == target]
        for future in concurrent.futures.as_completed(runs):
            row, status, detail, elapsed, log, data = future.result()
            results.append((row["name"], status, elapsed, log, data))
            mark = status.upper()
            if row["name"] in known:
                mark += " (known failure)" if status != "pass" else " (listed as known failure)"
            print(f"{mark:<28} {row['name']:<32} {elapsed:7.1f} s  {detail}", flush=True)
    return results, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--select", nargs="+", default=["top_*"])
    parser.add_argument("--exclude", nargs="*", default=[])
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="judge the data of the last run again, without building or running")
    args = parser.parse_args()
    args.root = os.getcwd()
    args.build = os.path.abspath(args.build)
    start = time.monotonic()
    failed = False

    # rows, waivers and plan bins
    try:
        rows = run_tests.read_rows(args.tests)
        known = run_tests.read_known(args.known)
    except (OSError, run_tests.ListError) as error:
        fail(str(error))
    for pattern in args.select + args.exclude:
        if not any(fnmatch.fnmatchcase(row["name"], pattern) for row in rows):
            fail(f"no row of {args.tests} matches {pattern}")
    rows = [row for row in rows
            if any(fnmatch.fnmatchcase(row["name"], p) for p in args.select)
            and not any(fnmatch.fnmatchcase(row["name"], p) for p in args.exclude)]
    for row in rows:
        if run_tests.plusarg_value(row["plusargs"], "random_state"):
            fail(f"{row['name']} needs a random start state, which Verilator cannot give one "
                 "module, so it must be excluded")
    waivers = read_waivers(args.waivers, args.root)
    with open(args.plan, encoding="utf-8") as handle:
        plan = [match.groups() for match in map(PLAN_BIN_RE.match, handle) if match]
    required = [name for name, rest in plan if not rest.startswith("planned")]
    if not required:
        fail(f"no bin found in {args.plan}")

    results_path = os.path.join(args.build, "results.tsv")
    if args.report_only:
        with open(results_path, encoding="utf-8") as handle:
            results = [(name, status, float(seconds), os.path.join(args.build, "logs", name + ".log"),
                        os.path.join(args.build, "data", name + ".dat"))
                       for name, status, seconds, *_ in
                       (text.rstrip("\n").split("\t") for text in list(handle)[1:])]
    else:
        results, failed = build_and_run(rows, args, known, start)
        with open(results_path, "w", encoding="utf-8") as handle:
            handle.write("name\tstatus\tseconds\n")
            handle.writelines(f"{r[0]}\t{r[1]}\t{r[2]:.1f}\n" for r in sorted(results))
    failed |= any(r[1] != "pass" and r[0] not in known for r in results)
    passed = sorted(result for result in results if result[1] == "pass")
    if not passed:
        fail("no row passed")

    # merge, annotate and read back
    merged = os.path.join(args.build, "merged.dat")
    for command in (["verilator_coverage", "--write", merged, *[r[4] for r in passed]],
                    ["verilator_coverage", "--annotate", os.path.join(args.build, "annotated"),
                     "--annotate-min", "1", merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            fail(f"{command[1]} of verilator_coverage failed")
    points = read_points(merged, args.root)

    lines = {}
    branches = {}
    for (path, line, _, kind, comment, _, span), count in points.items():
        if not path.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
            continue
        waiver = waiver_of(waivers, path, line)
        if waiver:
            waiver["points"] += 1
            waiver["reached"] += count > 0
            continue

        # a point names the lines of its statements, or else its own line
        named = set()
        for part in filter(None, span.split(",")):
            first, _, last = part.partition("-")
            named.update(range(int(first), int(last or first) + 1))
        for number in named or {line}:
            lines[(path, number)] = lines.get((path, number), True) and count > 0
        if kind == "branch" or comment != "block":
            branches[(path, line, comment, len(branches))] = count > 0

    # bins printed by the rows that passed, and plan bins their covergroups counted
    hits = {}
    plan_names = {name for name, _ in plan}
    for name, _, _, log, data in passed:
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                match = COVER_RE.match(text)
                if match:
                    hits.setdefault(match.group(1), []).append(name)
        for counted in covergroup_bins(data) & plan_names:
            hits.setdefault(counted, []).append(name)

    # report
    line_hit = sum(lines.values())
    branch_hit = sum(branches.values())
    line_figure = 100.0 * line_hit / max(len(lines), 1)
    branch_figure = 100.0 * branch_hit / max(len(branches), 1)
    report = [f"rows: {len(passed)} passed of {len(results)} run "
              f"({', '.join(r[0] for r in results if r[1] != 'pass') or 'none failed'})",
              f"lines: {line_hit}/{len(lines)} {line_figure:.1f}%",
              f"branches: {branch_hit}/{len(branches)} {branch_figure:.1f}%", "", "per file"]
    for path in sorted({key[0] for key in lines}):
        file_lines = [ok for key, ok in lines.items() if key[0] == path]
        file_branches = [ok for key, ok in branches.items() if key[0] == path]
        missed = sorted(key[1] for key, ok in lines.items() if key[0] == path and not ok)
        arms = sorted(f"{key[1]} {key[2]}" for key, ok in branches.items()
                      if key[0] == path and not ok)
        report.append(f"  {path}: lines {sum(file_lines)}/{len(file_lines)}, "
                      f"branches {sum(file_branches)}/{len(file_branches)}")
        if missed:
            report.append(f"    lines not reached: {' '.join(map(str, missed))}")
        if arms:
            report.append(f"    arms not taken: {', '.join(arms)}")
    report += ["", "waivers"]
    for waiver in waivers:
        what = " ".join(waiver["functions"]) or ("whole file" if waiver["lines"] is None
                                                  else "lines")
        report.append(f"  {waiver['pattern']} {what}: {waiver['points']} points, "
                      f"{waiver['reached']} reached. {waiver['reason']}")
        if not waiver["points"]:
            print(f"coverage: the waiver of {waiver['pattern']} matches no point",
                  file=sys.stderr)
            failed = True
        if waiver["functions"] and waiver["reached"]:
            print(f"coverage: a waived function of {waiver['pattern']} runs in simulation, "
                  "so it is not evaluated at elaboration only", file=sys.stderr)
            failed = True
    report += ["", "bins of the test plan"]
    for name, rest in plan:
        rows_hit = hits.get(name, [])
        state = "hit" if rows_hit else ("planned" if rest.startswith("planned") else "MISSED")
        report.append(f"  {state:<8} {name:<36} {' '.join(sorted(set(rows_hit)))}")
    for name in sorted(set(hits) - {name for name, _ in plan}):
        report.append(f"  {'extra':<8} {name:<36} {' '.join(sorted(set(hits[name])))}")
    report += ["", "covergroup and cover property points"]
    user = {}
    for (path, line, _, kind, _, page, _), count in points.items():
        if kind not in ("line", "branch"):
            entry = user.setdefault(page or f"{path}:{line}", [0, 0])
            entry[0] += count > 0
            entry[1] += 1
    report += [f"  {page}: {hit}/{total} reached" for page, (hit, total) in sorted(user.items())]
    with open(os.path.join(args.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")

    missed_bins = [name for name in required if name not in hits]
    print(f"coverage: report {args.build}/report.txt, annotated sources {args.build}/annotated")
    print(f"coverage: {len(passed)} rows passed, {time.monotonic() - start:.0f} s in all")
    print(f"coverage: lines {line_figure:.1f}% branches {branch_figure:.1f}% "
          f"bins {len(required) - len(missed_bins)}/{len(required)}")
    if missed_bins:
        print(f"coverage: bins of the test plan never hit: {' '.join(missed_bins)}",
              file=sys.stderr)
    if line_figure < args.threshold or branch_figure < args.threshold:
        print(f"coverage: below {args.threshold:g}%", file=sys.stderr)
        failed = True
    return 1 if failed or missed_bins else 0


if __name__ == "__main__":
    sys.exit(main())
