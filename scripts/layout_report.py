#!/usr/bin/env python3
"""Read the reports of one unit's layout run and check them against the targets."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
CORNERS = ("WC", "BC")
FLOW_SUBDIR = Path("flow")
REPORTS = Path("reports/asap7/fbk/base")
LOGS = Path("logs/asap7/fbk/base")


class ReportError(Exception):
    pass


def read_lines(path: Path) -> list[str]:
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


# Layout summary
SUMMARY_LINES = {
    "design": re.compile(r"design (\S+)"),
    "clock": re.compile(rf"clock (\S+) period ({NUMBER})"),
    "corner": re.compile(rf"corner (\S+) setup ({NUMBER}) hold ({NUMBER})"),
    "nets": re.compile(r"nets (\d+) routed (\d+)"),
    "cells": re.compile(r"cells logic (\d+) macro (\d+) physical (\d+)"),
    "area": re.compile(rf"area logic ({NUMBER}) macro ({NUMBER}) core ({NUMBER}) die ({NUMBER})"),
}


def parse_summary(path: Path) -> dict:
    found: dict = {"corner": {}}
    for number, line in enumerate(read_lines(path), 1):
        key = line.split(" ", 1)[0]
        pattern = SUMMARY_LINES.get(key)
        match = pattern.fullmatch(line.strip()) if pattern else None
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if key == "corner":
            name = match.group(1)
            if name in found["corner"]:
                raise ReportError(f"{path}:{number}: corner {name} given twice")
            found["corner"][name] = (float(match.group(2)), float(match.group(3)))
        elif key in found:
            raise ReportError(f"{path}:{number}: second '{key}' line")
        else:
            found[key] = match.groups()
    for key in SUMMARY_LINES:
        if key not in found:
            raise ReportError(f"{path}: no '{key}' line")
    for corner in CORNERS:
        if corner not in found["corner"]:
            raise ReportError(f"{path}: no timing at corner {corner}")
    return found


# Router violations
# An empty report means a clean route. Each violation opens with its type
# and continues on indented lines.
DRC_START = re.compile(r"violation type: .+")
DRC_DETAIL = re.compile(r"(srcs: .*|bbox = .+|congestion information: .*|comment: .*)")
ROUTE_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


def parse_drc(path: Path, route_log: Path) -> int:
    violations = 0
    for number, line in enumerate(read_lines(path), 1):
        if DRC_START.fullmatch(line.strip()):
            violations += 1
        elif violations and line[:1].isspace() and DRC_DETAIL.fullmatch(line.strip()):
            pass
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    counts = [int(match.group(1)) for line in read_lines(route_log)
              if (match := ROUTE_COUNT.search(line))]
    if not counts:
        raise ReportError(f"{route_log}: no violation count from the router")
    if counts[-1] != violations:
        raise ReportError(f"{path}: {violations} violations listed, the router's log says {counts[-1]}")
    return violations


# Run times written by the make targets
TIME_LINE = re.compile(r"(synthesis|layout|equivalence) (\d+) s(?:, exit (\d+))?")


def parse_times(path: Path) -> dict[str, int]:
    times = {}
    for number, line in enumerate(read_lines(path), 1):
        match = TIME_LINE.fullmatch(line.strip())
        if not match or match.group(1) in times:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        times[match.group(1)] = int(match.group(2))
    for step in ("synthesis", "layout"):
        if step not in times:
            raise ReportError(f"{path}: no {step} time")
    return times


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, type=Path, help="folder of the unit's run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--period", type=float, default=1876.0, help="clock period target in ps")
    args = parser.parse_args()

    flow = args.run / FLOW_SUBDIR
    try:
        summary = parse_summary(flow / REPORTS / "6_summary.rpt")
        drc = parse_drc(flow / REPORTS / "5_route_drc.rpt", flow / LOGS / "5_2_route.log")
        times = parse_times(args.run / "run_time.rpt")
        if summary["design"][0] != args.top:
            raise ReportError(f"summary is of {summary['design'][0]}, expected {args.top}")
        if abs(float(summary["clock"][1]) - args.period) > 0.05:
            raise ReportError(f"clock period {summary['clock'][1]} ps, expected {args.period}")
    except (ReportError, OSError, ValueError) as error:
        print(f"layout_report: {error}", file=sys.stderr)
        return 2

    nets, routed = (int(value) for value in summary["nets"])
    logic, macros, physical = (int(value) for value in summary["cells"])
    logic_area, macro_area, core_area, die_area = (float(value) for value in summary["area"])
    misses = []
    if routed != nets:
        misses.append(f"{nets - routed} nets not routed")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        setup, hold = summary["corner"][corner]
        if setup < 0:
            misses.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            misses.append(f"hold slack {hold:.1f} ps at {corner}")

    print(f"unit                    {args.top}")
    print(f"routed nets             {routed} of {nets}")
    print(f"router DRC violations   {drc}")
    for corner in CORNERS:
        setup, hold = summary["corner"][corner]
        print(f"slack at {corner} (ps)        setup {setup:.1f}, hold {hold:.1f}")
    print(f"cells                   {logic} logic, {macros} macros, {physical} fill and tap")
    print(f"area (um^2)             {logic_area:.1f} cells, {macro_area:.1f} macros, "
          f"core {core_area:.1f}, die {die_area:.1f}")
    print(f"run time (s)            synthesis {times['synthesis']}, layout {times['layout']}")
    print(f"result                  {'; '.join(misses) if misses else 'pass'}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
