#!/usr/bin/env python3
"""Print cells, registers, macros and worst setup slack by instance of a synthesis run."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^=== (.+) ===$")
CELL_RE = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$")
SUBMODULE_RE = re.compile(r"^\s*(\d+)\s+-\s+(\S+)$")
SUBMODULE_COUNT_RE = re.compile(r"^\s*\d+\s+-\s+submodules$")
SKIPPED_RE = re.compile(
    r"^\s*$|^\s*\d+\s+-\s+(ports|port bits)$|^\s*\d+\s+[0-9.]+\s+cells$"
    r"|^\s*Chip area for (top )?module|^\s*of which used for sequential"
)
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(, from (\S+))?$")
VARIANT_RE = re.compile(r"(__[0-9a-f]+)?(\$\w+)?$")
TOTALS_RE = re.compile(r"FLOW-040\] (\d+) cells, (\d+) of them registers")


def fail(message):
    print(f"synth_instances: {message}", file=sys.stderr)
    sys.exit(1)


def read_stat(path):
    """Own leaf cells and submodules of each module."""
    modules = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.rstrip()
        match = MODULE_RE.match(line)
        if match:
            name = match.group(1)
            current = None if name == "design hierarchy" else {"cells": {}, "children": {}}
            if current is not None:
                modules[name] = current
            continue
        if current is None or SKIPPED_RE.match(line) or SUBMODULE_COUNT_RE.match(line):
            continue
        match = SUBMODULE_RE.match(line)
        if match:
            current["children"][match.group(2)] = int(match.group(1))
            continue
        match = CELL_RE.match(line)
        if match:
            cell = match.group(3)
            current["cells"][cell] = current["cells"].get(cell, 0) + int(match.group(1))
            continue
        fail(f"{path}:{number}: line not understood: {line!r}")
    if not modules:
        fail(f"{path}: no module found")
    return modules


def matches(cell, patterns):
    return any(fnmatch.fnmatchcase(cell, pattern) for pattern in patterns)


def totals(modules, name, registers, macros, memo):
    """Cells, registers and macros of a module and every module below it."""
    if name in memo:
        return memo[name]
    if name not in modules:
        fail(f"module {name} is not in the cell report")
    module = modules[name]
    count = [0, 0, 0]
    for cell, number in module["cells"].items():
        count[0] += number
        if matches(cell, registers):
            count[1] += number
        if matches(cell, macros):
            count[2] += number
    for child, number in module["children"].items():
        below = totals(modules, child, registers, macros, memo)
        for index in range(3):
            count[index] += number * below[index]
    memo[name] = tuple(count)
    return memo[name]


def read_instances(path):
    """Instances and the worst slack of the endpoints below each."""
    top = None
    modules = {}
    slack = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "top" and len(words) == 2:
            top = words[1]
            continue
        if words[0] == "instance" and len(words) == 3:
            modules[words[1]] = words[2]
            continue
        match = ENDPOINT_RE.match(line)
        if not match:
            fail(f"{path}:{number}: line not understood: {line!r}")
        endpoint = match.group(1)
        value = float(match.group(2))
        slack[top] = min(slack.get(top, value), value)
        # the endpoint counts for every instance on its path
        for index, character in enumerate(endpoint):
            if character == "/" and endpoint[:index] in modules:
                owner = endpoint[:index]
                slack[owner] = min(slack.get(owner, value), value)
    if top is None:
        fail(f"{path}: no top line")
    return top, modules, slack


def read_totals(path):
    found = TOTALS_RE.findall(path.read_text())
    if not found:
        fail(f"{path}: no FLOW-040 note")
    cells, registers = found[-1]
    return int(cells), int(registers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="folder of the synthesis run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--log", required=True, type=Path)
    parser.add_argument("--registers", nargs="+", required=True, help="patterns of register cells")
    parser.add_argument("--macros", nargs="+", required=True, help="patterns of macro cells")
    parser.add_argument("--modules", nargs="+", required=True, help="modules whose instances are printed")
    arguments = parser.parse_args()

    modules = read_stat(arguments.dir / f"{arguments.top}.stat")
    top, instances, slack = read_instances(arguments.dir / f"{arguments.top}.instances")
    if top != arguments.top:
        fail(f"the instance report is of {top}, not {arguments.top}")
    memo = {}
    whole = totals(modules, top, arguments.registers, arguments.macros, memo)
    cells, registers = read_totals(arguments.log)
    if (whole[0], whole[1]) != (cells, registers):
        fail(
            f"the modules add up to {whole[0]} cells and {whole[1]} registers, "
            f"the run reports {cells} and {registers}"
        )

    rows = [(top, top, whole, slack.get(top))]
    for name, module in instances.items():
        if VARIANT_RE.sub("", module) not in arguments.modules:
            continue
        count = totals(modules, module, arguments.registers, arguments.macros, memo)
        rows.append((name, module, count, slack.get(name)))
    width = max(len(row[0]) for row in rows)
    print(f"{'instance':<{width}}  {'cells':>9}  {'registers':>9}  {'macros':>6}  {'slack ps':>9}")
    for name, _, count, value in rows:
        shown = "-" if value is None else f"{value:.1f}"
        print(f"{name:<{width}}  {count[0]:>9}  {count[1]:>9}  {count[2]:>6}  {shown:>9}")
    print("slack: worst endpoint of the instance and those below it, ideal clock, before repair")


if __name__ == "__main__":
    main()
