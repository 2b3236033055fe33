#!/usr/bin/env python3
"""Run the top-level regression entries under the coverage build and report line and branch coverage."""
import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys

RESULT = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
ASSERTION = re.compile(r"Assertion failed in (\S+?):")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_runs(path, filelist):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if "--check" in words:
                words = words[:words.index("--check")]
            plusargs = [w for w in words if w.startswith("+")]
            random_start = "@random" in words
            words = [w for w in words if not w.startswith("+") and w != "@random"]
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected 'filelist top test seed...'")
            if words[0] != filelist:
                continue
            for seed in words[3:]:
                if not seed.isdigit():
                    sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
                runs.append((words[2], int(seed), plusargs, random_start))
    return runs


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or len(parts[1].strip()) < 10:
                sys.exit(f"{path}:{number}: every exclusion needs a pattern and a reason")
            rules.append((parts[0], parts[1].strip()))
    return rules


def function_lines(path, names):
    # Lines of the named functions, found by their text so that edits above them do not matter
    lines = set()
    with open(path) as handle:
        text = handle.read().splitlines()
    for name in names:
        start = next((i for i, l in enumerate(text, 1)
                      if re.search(rf"\bfunction\b.*\b{name}\s*\(", l)), None)
        if start is None:
            sys.exit(f"exclusion names function {name}, which {path} no longer has")
        end = next(i for i, l in enumerate(text[start:], start + 1) if "endfunction" in l)
        lines.update(range(start, end + 1))
    return lines


def excluded_by(rule, path, line):
    pattern, _, functions = rule[0].partition("@")
    if not fnmatch.fnmatch(path, pattern):
        return False
    if not functions:
        return True
    if (pattern, functions) not in excluded_by.cache:
        excluded_by.cache[(pattern, functions)] = function_lines(path, functions.split(","))
    return int(line or 0) in excluded_by.cache[(pattern, functions)]


excluded_by.cache = {}


def run_one(args, test, seed, plusargs, random_start):
    name = f"{test}.{seed}"
    data = os.path.join(args.out, "data", name + ".dat")
    log = os.path.join(args.out, "logs", name + ".log")
    if os.path.exists(data):
        os.remove(data)
    # Verilator's seed must be non-zero. A failed assertion must not stop the run before the
    # coverage data is written, so the error limit is raised and failures are read from the log.
    command = [args.binary, f"+TEST={test}", f"+SEED={seed}", f"+verilator+seed+{seed + 1}",
               "+verilator+error+limit+1000000",
               f"+DUMP={os.path.join(args.out, 'logs', name + '.dump')}",
               f"+verilator+coverage+file+{data}"] + plusargs
    if random_start:
        command.append("+verilator+rand+reset+2")
    try:
        proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=args.timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += "\nwall-clock time-out\n"
        code = None
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n" + output)
    checks = [m for m in (RESULT.match(l) for l in output.splitlines()) if m]
    fired = sorted(set(ASSERTION.findall(output)))
    passed = code == 0 and bool(checks) and int(checks[-1].group(2)) == 0 and not fired
    crashed = code is None or code < 0 or not os.path.exists(data)
    return name, passed, crashed, code, log, fired


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    # Points are merged over instances: one is covered when any instance hit it
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.rstrip("\n"))
            if not match:
                if line.startswith("C "):
                    sys.exit(f"{path}: unparsed coverage line: {line[:80]!r}")
                continue
            fields = parse_point(match.group(1))
            page = fields.get("page", "")
            kind = page.split("/", 1)[0]
            key = (kind, fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
                   fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--filelist", default="dv/tb/tb.f")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--only", default="")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data already in --out without running")
    args = parser.parse_args()

    if not args.report_only and not os.access(args.binary, os.X_OK):
        sys.exit(f"coverage build {args.binary} is missing")
    rules = read_exclusions(args.exclude)
    runs = read_runs(args.list, args.filelist)
    if args.only:
        runs = [r for r in runs if re.search(args.only, r[0])]
    if not runs:
        sys.exit("no top-level run found in the list")
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)

    # Runs
    failures = []
    crashes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [] if args.report_only else [pool.submit(run_one, args, *r) for r in runs]
        for future in concurrent.futures.as_completed(futures):
            name, passed, crashed, code, log, fired = future.result()
            tag = "CRASH" if crashed else ("pass" if passed else "FAIL")
            print(f"{tag:5} {name}  (exit {code}, {log})", flush=True)
            for assertion in fired:
                print(f"      assertion fired: {assertion}", flush=True)
            if crashed:
                crashes.append(name)
            elif not passed:
                failures.append(name)

    # Merge
    files = sorted(glob.glob(os.path.join(args.out, "data", "*.dat")))
    if not files:
        sys.exit("no coverage data was written")
    if len(files) < len(runs):
        print(f"coverage data of {len(files)} of {len(runs)} runs")
        status_missing = 1
    else:
        status_missing = 0
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    points = read_points(merged)

    # Per-file figures, excluded files apart
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "user": [0, 0]})
    excluded = collections.defaultdict(int)
    for (kind, path, line, _, _), count in points.items():
        kind = {"v_line": "line", "v_branch": "branch", "v_user": "user"}.get(kind)
        if kind is None:
            continue
        rule = next((r for r in rules if excluded_by(r, path, line)), None)
        if rule is not None:
            excluded[rule[0]] += 1
            continue
        per_file[path][kind][1] += 1
        per_file[path][kind][0] += count > 0

    print(f"\n{'file':48} {'lines':>15} {'branches':>15}")
    totals = {"line": [0, 0], "branch": [0, 0], "user": [0, 0]}
    for path in sorted(per_file):
        row = per_file[path]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        if row["line"][1] or row["branch"][1]:
            print(f"{path:48} {row['line'][0]:5}/{row['line'][1]:<5} {percent(*row['line']):5.1f}% "
                  f"{row['branch'][0]:5}/{row['branch'][1]:<5} {percent(*row['branch']):5.1f}%")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    print(f"{'RTL total':48} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_pct:5.1f}% "
          f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_pct:5.1f}%")
    print(f"cover points hit: {totals['user'][0]} of {totals['user'][1]}")
    for pattern, count in sorted(excluded.items()):
        print(f"excluded: {pattern} ({count} points)")

    # Verdict
    status = status_missing
    if crashes:
        print(f"crashed or wrote no data: {' '.join(sorted(crashes))}")
        status = 1
    if failures:
        print(f"failed under the coverage build: {' '.join(sorted(failures))}")
    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        print("no line or branch points counted")
        status = 1
    if line_pct < args.target or branch_pct < args.target:
        print(f"below the target of {args.target:.0f}% lines and branches")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
