#!/usr/bin/env python3
"""Summarize the timing and area reports of one synthesis run."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
MEMORY_FLOP_LIMIT = 4096


class ReportError(Exception):
    pass


def read_lines(path: Path) -> list[str]:
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def body(lines: list[str]) -> list[tuple[int, str]]:
    """Numbered lines without stamps and blank lines."""
    return [(number, line) for number, line in enumerate(lines, 1)
            if line.strip() and not line.startswith("#")]


def one_value(path: Path, key: str) -> float:
    rows = body(read_lines(path))
    if len(rows) != 1:
        raise ReportError(f"{path}: expected one line '{key} <value>', found {len(rows)}")
    number, line = rows[0]
    match = re.fullmatch(rf"{key} ({NUMBER})", line.strip())
    if not match:
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return float(match.group(1))


def liberty_cells(paths: list[Path]) -> set[str]:
    names = set()
    for path in paths:
        text = "\n".join(read_lines(path))
        found = re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", text, re.MULTILINE)
        if not found:
            raise ReportError(f"{path}: no cell in this Liberty file")
        names.update(found)
    return names


# Cell usage
CELL_HEADER = re.compile(r"=== (\S+) ===")
CELL_PORTS = re.compile(r"(\d+)\s+- (ports|port bits)")
CELL_TOTAL = re.compile(rf"(\d+)\s+({NUMBER}) cells")
CELL_ROW = re.compile(rf"(\d+)\s+({NUMBER})\s+(\S+)")
CELL_AREA = re.compile(rf"Chip area for module '\\?(\S+)': ({NUMBER})")
CELL_SEQ = re.compile(rf"of which used for sequential elements: ({NUMBER}) \(({NUMBER})%\)")


def parse_cells(path: Path, top: str) -> dict:
    total = area = chip_area = None
    header = None
    usage = Counter()
    for number, line in body(read_lines(path)):
        text = line.strip()
        if match := CELL_HEADER.fullmatch(text):
            if header is not None:
                raise ReportError(f"{path}:{number}: second module {match.group(1)}; expected a flat report")
            header = match.group(1)
        elif CELL_PORTS.fullmatch(text):
            pass
        elif match := CELL_TOTAL.fullmatch(text):
            total, area = int(match.group(1)), float(match.group(2))
        elif match := CELL_ROW.fullmatch(text):
            usage[match.group(3)] += int(match.group(1))
        elif match := CELL_AREA.fullmatch(text):
            chip_area = float(match.group(2))
        elif CELL_SEQ.fullmatch(text):
            pass
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if header != top:
        raise ReportError(f"{path}: module {header}, expected {top}")
    if total is None or chip_area is None:
        raise ReportError(f"{path}: cell total or chip area missing")
    if sum(usage.values()) != total:
        raise ReportError(f"{path}: cell rows add up to {sum(usage.values())}, total says {total}")
    if abs(chip_area - area) > 0.01:
        raise ReportError(f"{path}: chip area {chip_area} differs from total {area}")
    return {"cells": total, "area": chip_area, "usage": usage}


# Paths
PATH_END = re.compile(rf"Endpoint (\S+), slack ({NUMBER})")
PATH_START = re.compile(r"Startpoint (\S+), (rising|falling) edge of (\S+)")
PATH_COLUMNS = re.compile(r"delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net")
PATH_CELL = re.compile(rf"({NUMBER})\s+({NUMBER}) [v^]\s+(\d+)\s+({NUMBER})\s+({NUMBER})\s+"
                       r"(\S+) -> (\S+) \((\S+)\) (\S+)")
PATH_PORT = re.compile(rf"({NUMBER})\s+({NUMBER}) [v^]\s+(\d+)\s+({NUMBER})\s+({NUMBER})\s+"
                       r"(\S+) \(port\) (\S+)")
PATH_ARRIVAL = re.compile(rf"({NUMBER})\s+arrival at (\S+) \((\S+)\)")
PATH_REQUIRED = re.compile(rf"({NUMBER})\s+required")
PATH_SLACK = re.compile(rf"({NUMBER})\s+slack \((met|violated)\)")
PATH_STEP = re.compile(rf"({NUMBER})\s+({NUMBER})\s+([a-z][a-z ]+)")


def parse_paths(path: Path) -> list[dict]:
    paths = []
    current = None
    for number, line in body(read_lines(path)):
        text = line.strip()
        where = f"{path}:{number}"
        if match := PATH_END.fullmatch(text):
            current = {"end": match.group(1), "slack": float(match.group(2)),
                       "start": None, "cells": [], "fanout": 0, "closed": False}
            paths.append(current)
            continue
        if current is None or current["closed"]:
            raise ReportError(f"{where}: line outside a path: '{line}'")
        if match := PATH_START.fullmatch(text):
            current["start"] = match.group(1)
        elif PATH_COLUMNS.fullmatch(text) or PATH_PORT.fullmatch(text):
            pass
        elif match := PATH_CELL.fullmatch(text):
            if match.group(6) == current["start"]:
                continue
            current["cells"].append(match.group(8))
            current["fanout"] = max(current["fanout"], int(match.group(3)))
        elif PATH_ARRIVAL.fullmatch(text) or PATH_REQUIRED.fullmatch(text):
            pass
        elif match := PATH_SLACK.fullmatch(text):
            if abs(float(match.group(1)) - current["slack"]) > 0.05:
                raise ReportError(f"{where}: slack differs from the endpoint line")
            current["closed"] = True
        elif PATH_STEP.fullmatch(text):
            pass
        else:
            raise ReportError(f"{where}: cannot parse '{line}'")
    if not paths:
        raise ReportError(f"{path}: no timed path")
    for item in paths:
        if item["start"] is None or not item["closed"]:
            raise ReportError(f"{path}: path to {item['end']} is cut short")
    return paths


ENDPOINT = re.compile(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)")


def parse_endpoints(path: Path) -> list[tuple[str, float, str]]:
    ends = []
    for number, line in body(read_lines(path)):
        match = ENDPOINT.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


ESTIMATE_PATH = re.compile(rf"Path from (\S+) to (\S+): starts at ({NUMBER}), arrives at ({NUMBER}), "
                           rf"is needed at ({NUMBER}), slack ({NUMBER})")


def parse_estimate(path: Path) -> list[tuple[float, str, str]]:
    """Latest paths under the layout estimate. The report wraps them in prose,
    so only the path headings are read, and at least one must be there."""
    found = []
    for _, line in body(read_lines(path)):
        if match := ESTIMATE_PATH.fullmatch(line.strip()):
            found.append((float(match.group(6)), match.group(1), match.group(2)))
    if not found:
        raise ReportError(f"{path}: no estimated path")
    return sorted(found)


MEMORY = re.compile(r"(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, .+")


def parse_memories(path: Path) -> list[tuple[str, str, int]]:
    arrays = []
    for number, line in body(read_lines(path)):
        match = MEMORY.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        arrays.append((match.group(1), match.group(2), int(match.group(5))))
    return arrays


def signal(name: str) -> str:
    """Register or port name without the cell tag and pin."""
    name = re.sub(r"/[A-Za-z0-9_]+$", "", name)
    return re.sub(r"\$_\w+$", "", name)


def logic_summary(cells: list[str]) -> str:
    kinds = Counter(re.sub(r"_ASAP7_\w+$", "", cell) for cell in cells)
    listed = ", ".join(f"{kind} x{count}" for kind, count in kinds.most_common(4))
    return f"{len(cells)} cells ({listed})" if cells else "no cells"


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="folder of the reports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro-lib", action="append", default=[], type=Path,
                        help="Liberty file of a macro, repeated")
    parser.add_argument("--paths", type=int, default=10, help="worst paths to print")
    parser.add_argument("--require-met", action="store_true",
                        help="exit 1 on negative setup slack")
    args = parser.parse_args()

    stem = args.dir / args.top
    try:
        wns = one_value(stem.with_suffix(".wns.rpt"), "worst slack")
        tns = one_value(stem.with_suffix(".tns.rpt"), "tns")
        cells = parse_cells(stem.with_suffix(".cells.rpt"), args.top)
        paths = parse_paths(stem.with_suffix(".paths.rpt"))
        ends = parse_endpoints(stem.with_suffix(".ends.rpt"))
        arrays = parse_memories(stem.with_suffix(".memories.rpt"))
        estimate = parse_estimate(stem.with_suffix(".estimate.rpt"))
        macro_names = liberty_cells(args.macro_lib)
        if not macro_names:
            raise ReportError("no macro Liberty file given")
        if abs(paths[0]["slack"] - wns) > 0.05:
            raise ReportError(f"worst path slack {paths[0]['slack']} differs from {wns}")
        if (wns < 0) != bool(ends) or (tns < 0) != bool(ends):
            raise ReportError(f"{len(ends)} failing endpoints listed beside slack {wns} and TNS {tns}")
    except (ReportError, OSError, ValueError) as error:
        print(f"timing_report: {error}", file=sys.stderr)
        return 2

    macros = {name: count for name, count in cells["usage"].items() if name in macro_names}
    flop_arrays = [item for item in arrays if item[2] > MEMORY_FLOP_LIMIT]

    print(f"top                     {args.top}")
    print(f"worst setup slack (ps)  {wns:.1f} before repair, {estimate[0][0]:.1f} by the layout estimate")
    print(f"total negative slack    {tns:.1f} before repair")
    print(f"failing endpoints       {len(ends)} before repair")
    print(f"cells                   {cells['cells']}")
    print(f"cell area (um^2)        {cells['area']:.1f}")
    print(f"macros                  {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:<22}{count}")
    print(f"arrays in flops         {len(arrays)}, {len(flop_arrays)} over {MEMORY_FLOP_LIMIT} bits")
    for module, name, bits in flop_arrays:
        print(f"  {module}.{name}: {bits} bits")

    print()
    print(f"latest path by the layout estimate: {estimate[0][0]:.1f}  "
          f"{signal(estimate[0][1])} -> {signal(estimate[0][2])}")
    print(f"worst {min(args.paths, len(paths))} paths before repair")
    for item in paths[:args.paths]:
        print(f"  {item['slack']:8.1f}  {signal(item['start'])} -> {signal(item['end'])}")
        print(f"            {logic_summary(item['cells'])}, largest fanout {item['fanout']}")

    if args.require_met and min(wns, estimate[0][0]) < 0:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
