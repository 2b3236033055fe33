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
    "reset": re.compile(rf"reset (\S+) recovery ({NUMBER}|none) removal ({NUMBER}|none)"),
    "reference": re.compile(rf"reference (\S+) late ({NUMBER}) early ({NUMBER})"),
    "nets": re.compile(r"nets (\d+) routed (\d+)"),
    "cells": re.compile(r"cells logic (\d+) macro (\d+) physical (\d+)"),
    "area": re.compile(rf"area logic ({NUMBER}) macro ({NUMBER}) core ({NUMBER}) die ({NUMBER})"),
}


def parse_summary(path: Path) -> dict:
    found: dict = {"corner": {}, "reset": {}}
    for number, line in enumerate(read_lines(path), 1):
        key = line.split(" ", 1)[0]
        pattern = SUMMARY_LINES.get(key)
        match = pattern.fullmatch(line.strip()) if pattern else None
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if key in ("corner", "reset"):
            name = match.group(1)
            if name in found[key]:
                raise ReportError(f"{path}:{number}: {key} of corner {name} given twice")
            if "none" in match.groups():
                raise ReportError(f"{path}:{number}: no recovery or removal check timed at {name}")
            found[key][name] = (float(match.group(2)), float(match.group(3)))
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
        if corner not in found["reset"]:
            raise ReportError(f"{path}: no recovery and removal timing at corner {corner}")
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


def parse_times(path: Path) -> tuple[dict[str, int], int | None]:
    times = {}
    equivalence_exit = None
    for number, line in enumerate(read_lines(path), 1):
        match = TIME_LINE.fullmatch(line.strip())
        if not match or match.group(1) in times:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if (match.group(1) == "equivalence") != (match.group(3) is not None):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        times[match.group(1)] = int(match.group(2))
        if match.group(3) is not None:
            equivalence_exit = int(match.group(3))
    for step in ("synthesis", "layout"):
        if step not in times:
            raise ReportError(f"{path}: no {step} time")
    return times, equivalence_exit


def read_run(run: Path, top: str, period: float) -> dict:
    flow = run / FLOW_SUBDIR
    summary = parse_summary(flow / REPORTS / "6_summary.rpt")
    drc = parse_drc(flow / REPORTS / "5_route_drc.rpt", flow / LOGS / "5_2_route.log")
    times, equivalence_exit = parse_times(run / "run_time.rpt")
    if summary["design"][0] != top:
        raise ReportError(f"summary is of {summary['design'][0]}, expected {top}")
    if abs(float(summary["clock"][1]) - period) > 0.05:
        raise ReportError(f"clock period {summary['clock'][1]} ps, expected {period}")
    nets, routed = (int(value) for value in summary["nets"])
    logic, macros, physical = (int(value) for value in summary["cells"])
    return {
        "top": top,
        "nets": nets,
        "routed": routed,
        "drc": drc,
        "corner": summary["corner"],
        "reset": summary["reset"],
        "reference": (summary["reference"][0], float(summary["reference"][1]),
                      float(summary["reference"][2])),
        "cells": (logic, macros, physical),
        "area": tuple(float(value) for value in summary["area"]),
        "times": times,
        "equivalence_exit": equivalence_exit,
    }


def layout_misses(result: dict) -> list[str]:
    misses = []
    if result["routed"] != result["nets"]:
        misses.append(f"{result['nets'] - result['routed']} nets not routed")
    if result["drc"]:
        misses.append(f"{result['drc']} router DRC violations")
    for corner in CORNERS:
        setup, hold = result["corner"][corner]
        recovery, removal = result["reset"][corner]
        for check, slack in (("setup", setup), ("hold", hold),
                             ("recovery", recovery), ("removal", removal)):
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")
    return misses


def print_unit(result: dict) -> None:
    logic, macros, physical = result["cells"]
    logic_area, macro_area, core_area, die_area = result["area"]
    times = result["times"]
    misses = layout_misses(result)
    print(f"unit                    {result['top']}")
    print(f"routed nets             {result['routed']} of {result['nets']}")
    print(f"router DRC violations   {result['drc']}")
    for corner in CORNERS:
        setup, hold = result["corner"][corner]
        recovery, removal = result["reset"][corner]
        print(f"slack at {corner} (ps)        setup {setup:.1f}, hold {hold:.1f}, "
              f"recovery {recovery:.1f}, removal {removal:.1f}")
    pin, late, early = result["reference"]
    print(f"port clock (ps)         {late:.1f} late, {early:.1f} early, at {pin}")
    print(f"cells                   {logic} logic, {macros} macros, {physical} fill and tap")
    print(f"area (um^2)             {logic_area:.1f} cells, {macro_area:.1f} macros, "
          f"core {core_area:.1f}, die {die_area:.1f}")
    print(f"run time (s)            synthesis {times['synthesis']}, layout {times['layout']}")
    print(f"result                  {'; '.join(misses) if misses else 'pass'}")


# Table of every unit for the README
# A unit whose reports cannot be read gets a row that says so, and the table
# then fails as a whole.
TABLE_HEADER = (
    "| Unit | WC setup / hold | BC setup / hold | WC recovery / removal "
    "| BC recovery / removal | Port clock WC / BC | Cells | Macros | Area, cells + macros "
    "| Nets routed, DRC | Time | Equivalence | Result | Target |"
)


def slack_pair(pair: tuple[float, float]) -> str:
    return " / ".join(f"{value:,.1f}".replace("-", "\u2212") for value in pair)


def table_row(result: dict) -> tuple[str, bool]:
    logic, macros, _ = result["cells"]
    logic_area, macro_area, _, _ = result["area"]
    times = result["times"]
    area = f"{logic_area:,.0f}" + (f" + {macro_area:,.0f}" if macros else "")
    time = f"{times['synthesis']:,} + {times['layout']:,}"
    exit_code = result["equivalence_exit"]
    if exit_code is None:
        equivalence = "not run"
    elif exit_code == 0:
        equivalence = f"proved, {times['equivalence']:,} s"
    else:
        equivalence = f"not proved (exit {exit_code}) after {times['equivalence']:,} s"
    misses = layout_misses(result)
    if exit_code is None:
        misses.append("equivalence not run")
    elif exit_code != 0:
        misses.append("equivalence not proved")
    cells = [
        f"`{result['top']}`",
        slack_pair(result["corner"]["WC"]),
        slack_pair(result["corner"]["BC"]),
        slack_pair(result["reset"]["WC"]),
        slack_pair(result["reset"]["BC"]),
        slack_pair(result["reference"][1:]),
        f"{logic:,}",
        f"{macros}",
        area,
        f"{result['routed']:,} of {result['nets']:,}, {result['drc']}",
        time,
        equivalence,
        "; ".join(misses) if misses else "pass",
        f"`make pnr-unit UNIT={result['top']}`",
    ]
    return "| " + " | ".join(cells) + " |", not misses


def print_table(runs: list[Path], period: float) -> int:
    print(TABLE_HEADER)
    print("|" + " --- |" * TABLE_HEADER.count(" | ") + " --- |")
    status = 0
    for run in runs:
        top = run.name
        try:
            row, passed = table_row(read_run(run, top, period))
        except (ReportError, OSError, ValueError) as error:
            row, passed = f"| `{top}` |" + " |" * 11 + f" no report: {error} | `make pnr-unit UNIT={top}` |", False
            status = 2
        print(row)
        if not passed and not status:
            status = 1
    return status


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", type=Path, help="folder of the unit's run")
    parser.add_argument("--top")
    parser.add_argument("--table", nargs="+", type=Path, metavar="RUN",
                        help="print one table row for each unit's run folder, named after the unit")
    parser.add_argument("--period", type=float, default=1876.0, help="clock period target in ps")
    args = parser.parse_args()

    if args.table:
        return print_table(args.table, args.period)
    if not args.run or not args.top:
        parser.error("give --run and --top, or --table")

    try:
        result = read_run(args.run, args.top, args.period)
    except (ReportError, OSError, ValueError) as error:
        print(f"layout_report: {error}", file=sys.stderr)
        return 2
    print_unit(result)
    return 1 if layout_misses(result) else 0


if __name__ == "__main__":
    sys.exit(main())
