#!/usr/bin/env python3
"""Judge a finished layout from the reports of the flow.

The layout fails on a missing report or section, a line that cannot be read,
an unrouted net, a router DRC violation, a negative setup or hold slack at
any corner, or a clock insertion delay at WC or BC that differs from the one
assumed for that corner by more than the margin. The figures are appended to
--figures as "name value" lines.
"""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = (
    "routed_nets",
    "unrouted_nets",
    "cells",
    "cell_area_um2",
    "macros",
    "macro_area_um2",
    "die_area_um2",
)
DRC_ENTRY_RE = re.compile(r"^\s*violation type:", re.IGNORECASE)
ROUTE_VIOLATIONS_RE = re.compile(r"Number of violations\s*=\s*(\d+)")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    values = {}
    ended = False
    with open(path, encoding="utf-8") as report:
        for number, line in enumerate(report, 1):
            words = line.split()
            if not words:
                continue
            if words == ["end"]:
                ended = True
            elif words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
                values[(words[0], words[1])] = float(words[2])
            elif words[0] == "clock_latency" and len(words) == 4:
                values[("clock_latency", words[1])] = (float(words[2]), float(words[3]))
            elif words[0] in SIGNOFF_KEYS and len(words) == 2:
                values[words[0]] = float(words[1])
            elif words == ["clock_port", "none"]:
                values["clock_port"] = None
            elif words[0] == "unrouted_net" and len(words) == 2:
                continue
            else:
                raise ReportError(f"{path}:{number}: cannot read '{line.rstrip()}'")
    if not ended:
        raise ReportError(f"{path} is cut off before its end line")
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    missing += [
        f"{kind} {corner}"
        for corner in CORNERS
        for kind in ("setup_slack", "hold_slack", "clock_latency")
        if (kind, corner) not in values and (kind != "clock_latency" or "clock_port" not in values)
    ]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def count_drc(reports, logs):
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.isfile(drc_report):
        raise ReportError(f"{drc_report} is missing")
    with open(drc_report, encoding="utf-8", errors="replace") as report:
        entries = sum(1 for line in report if DRC_ENTRY_RE.match(line))
    route_log = os.path.join(logs, "5_2_route.log")
    if not os.path.isfile(route_log):
        raise ReportError(f"{route_log} is missing")
    with open(route_log, encoding="utf-8", errors="replace") as log:
        counts = ROUTE_VIOLATIONS_RE.findall(log.read())
    if not counts:
        raise ReportError(f"{route_log} gives no violation count")
    return max(entries, int(counts[-1]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--figures", required=True)
    parser.add_argument("--assumed-latency-wc", type=float, required=True)
    parser.add_argument("--assumed-latency-bc", type=float, required=True)
    parser.add_argument("--latency-margin", type=float, required=True)
    args = parser.parse_args()

    try:
        values = read_signoff(os.path.join(args.reports, "6_signoff.rpt"))
        drc = count_drc(args.reports, args.logs)
    except (ReportError, ValueError) as error:
        print(f"pnr check: {error}", file=sys.stderr)
        return 1

    faults = []
    if values["unrouted_nets"] > 0:
        faults.append(f"{int(values['unrouted_nets'])} unrouted nets")
    if values["routed_nets"] == 0:
        faults.append("no routed net")
    if drc > 0:
        faults.append(f"{drc} DRC violations")
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if values[(kind, corner)] < 0:
                faults.append(f"{kind.replace('_', ' ')} {values[(kind, corner)]:.2f} ps at {corner}")
    clocked = "clock_port" not in values
    assumed = {"WC": args.assumed_latency_wc, "BC": args.assumed_latency_bc}
    insertion = {}
    if clocked:
        for corner in CORNERS:
            earliest, latest = values[("clock_latency", corner)]
            insertion[corner] = (earliest + latest) / 2
            if abs(insertion[corner] - assumed[corner]) > args.latency_margin:
                faults.append(
                    f"clock insertion delay {insertion[corner]:.1f} ps at {corner}, assumed "
                    f"{assumed[corner]:g} ps with a margin of {args.latency_margin:g} ps"
                )

    with open(args.figures, "a", encoding="utf-8") as figures:
        for key in SIGNOFF_KEYS:
            figures.write(f"{key} {values[key]:g}\n")
        for corner in CORNERS:
            for kind in ("setup_slack", "hold_slack"):
                figures.write(f"{kind}_{corner} {values[(kind, corner)]:.2f}\n")
        if clocked:
            for corner in CORNERS:
                earliest, latest = values[("clock_latency", corner)]
                figures.write(f"clock_latency_{corner} {earliest:.1f} {latest:.1f}\n")
            for corner in CORNERS:
                figures.write(f"clock_insertion_{corner} {insertion[corner]:.1f}\n")
        figures.write(f"drc {drc}\n")

    clock = "no clock port"
    if clocked:
        wc_range = values[("clock_latency", "WC")]
        bc_range = values[("clock_latency", "BC")]
        clock = (
            f"clock {wc_range[0]:.0f} to {wc_range[1]:.0f} ps at WC and {bc_range[0]:.0f} to "
            f"{bc_range[1]:.0f} ps at BC (assumed {assumed['WC']:g} and {assumed['BC']:g})"
        )
    summary = (
        f"{int(values['cells'])} cells, {int(values['macros'])} macros, "
        f"setup {values[('setup_slack', 'WC')]:.1f}/{values[('setup_slack', 'BC')]:.1f} ps, "
        f"hold {values[('hold_slack', 'WC')]:.1f}/{values[('hold_slack', 'BC')]:.1f} ps (WC/BC), "
        f"{clock}, {int(values['routed_nets'])} routed nets, {drc} DRC"
    )
    print(f"pnr check: {summary}")
    if faults:
        print(f"pnr check: failed: {'; '.join(faults)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
