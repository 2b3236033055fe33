#!/usr/bin/env python3
"""Build every testbench of the regression list under Verilator, run the list and report coverage."""
import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import json
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import read_known, read_list  # noqa: E402

RESULT = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
ASSERTION = re.compile(r"Assertion failed in (\S+?):")
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_POINT = re.compile(r"`FBK_COVER\(\s*(\w+)\s*,")
SECTIONS = ("Runs", "Files", "Totals", "Cover points", "Exclusions")


def read_runs(path):
    runs = []
    for filelist, top, test, seed, plusargs, _check, random_start in read_list(path):
        bench = os.path.splitext(os.path.basename(filelist))[0]
        runs.append({"bench": bench, "filelist": filelist, "top": top, "test": test,
                     "seed": seed, "plusargs": plusargs, "random": random_start,
                     "name": f"{bench}.{test}.{seed}"})
    return runs


def read_overrides(path):
    # Lines of 'test.seed +PLUSARG=value... reason': the plusargs replace those of the same name
    overrides = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            plusargs = [w for w in words[1:] if w.startswith("+")]
            reason = " ".join(w for w in words[1:] if not w.startswith("+"))
            if not plusargs or len(reason) < 10:
                sys.exit(f"{path}:{number}: every override needs a run, plusargs and a reason")
            overrides[words[0]] = plusargs
    return overrides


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


def read_unreachable(path):
    # Lines of 'file point reason': cover points shown unreachable, which leave the plan
    points = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or len(parts[2].strip()) < 10:
                sys.exit(f"{path}:{number}: every unreachable point needs a file, a point and a reason")
            points[(parts[0], parts[1])] = parts[2].strip()
    return points


def list_files(path):
    # Source files of a file list, nested lists expanded
    files = []
    with open(path) as handle:
        for line in handle:
            text = line.split("//", 1)[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-f "):
                files += list_files(text[3:].strip())
            elif text not in files:
                files.append(text)
    return files


def read_plan(rtl_list):
    # Every cover point written in the RTL of the measured design, by file name and point name
    plan = set()
    for path in list_files(rtl_list):
        with open(path) as handle:
            for line in handle:
                if "`define" in line:
                    continue
                for name in PLAN_POINT.findall(line):
                    plan.add((os.path.basename(path), name))
    return plan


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


def run_command(command, log, timeout, env=None):
    try:
        proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout, env=env)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += "\nwall-clock time-out\n"
        code = None
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n" + output)
    return output, code


def build_one(args, bench, filelist, top, jobs):
    folder = os.path.join(args.out, "obj", bench)
    os.makedirs(folder, exist_ok=True)
    command = ["verilator"] + shlex.split(args.vflags) + [
        "--top-module", top, args.vlt, "-f", filelist, "-Mdir", folder, "-o", "Vcov",
        "-j", str(jobs), "--build-jobs", str(jobs)]
    if args.make_flags:
        command += ["-MAKEFLAGS", args.make_flags]
    start = time.time()
    _, code = run_command(command, os.path.join(args.out, "logs", f"build.{bench}.log"), args.build_timeout)
    return bench, code, time.time() - start


def run_one(args, run, binary, overrides):
    name = run["name"]
    data = os.path.join(args.out, "data", name + ".dat")
    log = os.path.join(args.out, "logs", name + ".log")
    if os.path.exists(data):
        os.remove(data)
    plusargs = list(run["plusargs"])
    for extra in overrides.get(f"{run['test']}.{run['seed']}", []):
        key = extra.split("=", 1)[0] + "="
        plusargs = [p for p in plusargs if not p.startswith(key)] + [extra]
    # Verilator's seed must be non-zero. A failed assertion must not stop the run before the
    # coverage data is written, so the error limit is raised and failures are read from the log.
    command = [binary, f"+TEST={run['test']}", f"+SEED={run['seed']}",
               f"+verilator+seed+{run['seed'] + 1}", "+verilator+error+limit+1000000",
               f"+DUMP={os.path.join(args.out, 'logs', name + '.dump')}",
               f"+verilator+coverage+file+{data}"] + plusargs
    if run["random"]:
        command.append("+verilator+rand+reset+2")
    start = time.time()
    output, code = run_command(command, log, args.timeout)
    seconds = time.time() - start
    checks = [m for m in (RESULT.match(l) for l in output.splitlines()) if m]
    fired = sorted(set(ASSERTION.findall(output)))
    passed = code == 0 and bool(checks) and int(checks[-1].group(2)) == 0 and not fired
    crashed = code is None or code < 0 or not os.path.exists(data)
    return name, passed, crashed, code, log, fired, seconds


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
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--overrides", required=True)
    parser.add_argument("--unreachable", required=True)
    parser.add_argument("--rtl-list", default="rtl/fbk.f",
                        help="file list of the measured design, whose cover points form the plan")
    parser.add_argument("--vlt", default="dv/coverage/coverage.vlt")
    parser.add_argument("--vflags", default="")
    parser.add_argument("--make-flags", default="")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--only", default="")
    parser.add_argument("--reuse", action="store_true", help="keep a testbench build that already exists")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data already in --out without building or running")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    overrides = read_overrides(args.overrides)
    known = read_known(args.known)
    plan = read_plan(args.rtl_list)
    unreachable = read_unreachable(args.unreachable)
    stale = sorted(p for p in unreachable if p not in plan)
    if stale:
        sys.exit("listed as unreachable but not in the RTL: " + " ".join(f"{f} {n}" for f, n in stale))
    plan -= set(unreachable)
    runs = read_runs(args.list)
    if args.only:
        runs = [r for r in runs if re.search(args.only, r["name"])]
    if not runs:
        sys.exit("no run found in the list")
    if not plan:
        sys.exit(f"no cover point found in the files of {args.rtl_list}")
    for folder in ("data", "logs", "obj"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)
    report = []

    def say(text=""):
        print(text, flush=True)
        report.append(text)

    # Builds, one per testbench, the top level taking most of the jobs
    benches = {}
    for run in runs:
        benches.setdefault(run["bench"], (run["filelist"], run["top"]))
    binaries = {b: os.path.join(args.out, "obj", b, "Vcov") for b in benches}
    status = 0
    if not args.report_only:
        # The top level takes most jobs. The small unit testbenches get one job each, side by side
        # when there are jobs enough, else one after another.
        wanted = [b for b in benches if not (args.reuse and os.access(binaries[b], os.X_OK))]
        units = [b for b in wanted if b != "tb"]
        lanes = min(len(units), max(1, args.jobs // 3)) if units else 0
        groups = [units[i::lanes] for i in range(lanes)]

        def build_group(group):
            return [build_one(args, b, *benches[b], 1) for b in group]

        with concurrent.futures.ThreadPoolExecutor(max_workers=lanes + 1) as pool:
            futures = [pool.submit(build_group, g) for g in groups]
            if "tb" in wanted:
                futures.append(pool.submit(lambda: [build_one(args, "tb", *benches["tb"],
                                                              max(1, args.jobs - lanes))]))
            for future in concurrent.futures.as_completed(futures):
                for bench, code, seconds in future.result():
                    print(f"build {bench}: exit {code} in {seconds:.0f} s", flush=True)
                    if code != 0 or not os.access(binaries[bench], os.X_OK):
                        sys.exit(f"coverage build of {bench} failed, see {args.out}/logs/build.{bench}.log")

    # Runs, the longest first by the previous run's times
    times_path = os.path.join(args.out, "times.json")
    times = {}
    if os.path.exists(times_path):
        with open(times_path) as handle:
            times = json.load(handle)
    runs.sort(key=lambda r: -times.get(r["name"], 1e9 if r["test"] == "mission_latency" else 0))
    results = []
    if not args.report_only:
        for path in glob.glob(os.path.join(args.out, "data", "*.dat")):
            os.remove(path)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_one, args, r, binaries[r["bench"]], overrides) for r in runs]
            for future in concurrent.futures.as_completed(futures):
                name, passed, crashed, code, log, fired, seconds = future.result()
                listed = name in known or name.rsplit(".", 1)[0] in known
                tag = "CRASH" if crashed else ("pass" if passed else ("known" if listed else "FAIL"))
                print(f"{tag:5} {name}  ({seconds:.0f} s, exit {code}, {log})", flush=True)
                for assertion in fired:
                    print(f"      assertion fired: {assertion}", flush=True)
                results.append((name, tag, seconds, fired))
                times[name] = seconds
        with open(times_path, "w") as handle:
            json.dump(times, handle, indent=1, sort_keys=True)

    say("Runs")
    if results:
        for tag in ("pass", "known", "FAIL", "CRASH"):
            names = sorted(n for n, t, _, _ in results if t == tag)
            if names:
                say(f"  {tag}: {len(names)}  {' '.join(names) if tag != 'pass' else ''}".rstrip())
        say(f"  longest run: {max(s for _, _, s, _ in results):.0f} s")
    else:
        say("  report only, runs not repeated")

    # Merge
    files = sorted(glob.glob(os.path.join(args.out, "data", "*.dat")))
    if not files:
        sys.exit("no coverage data was written")
    if len(files) < len(runs):
        say(f"  coverage data of {len(files)} of {len(runs)} runs")
        status = 1
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    points = read_points(merged)

    # Per-file figures, excluded files apart
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    excluded = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for (kind, path, line, _, comment), count in points.items():
        if kind == "v_user":
            user[(os.path.basename(path), comment)] += count
            continue
        kind = {"v_line": "line", "v_branch": "branch"}.get(kind)
        if kind is None:
            continue
        rule = next((r for r in rules if excluded_by(r, path, line)), None)
        if rule is not None:
            excluded[rule[0]] += 1
            continue
        per_file[path][kind][1] += 1
        per_file[path][kind][0] += count > 0

    say("Files")
    say(f"  {'file':46} {'lines':>17} {'branches':>17}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(per_file):
        row = per_file[path]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        if row["line"][1] or row["branch"][1]:
            say(f"  {path:46} {row['line'][0]:5}/{row['line'][1]:<5} {percent(*row['line']):5.1f}% "
                f"{row['branch'][0]:5}/{row['branch'][1]:<5} {percent(*row['branch']):5.1f}%")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])

    say("Totals")
    say(f"  RTL lines    {totals['line'][0]}/{totals['line'][1]}  {line_pct:.1f}%")
    say(f"  RTL branches {totals['branch'][0]}/{totals['branch'][1]}  {branch_pct:.1f}%")

    # Cover points of the plan; one absent from the data was compiled out, which also fails
    say("Cover points")
    hit = sorted(p for p in plan if user.get(p, 0) > 0)
    missed = sorted(p for p in plan if p in user and user[p] == 0)
    absent = sorted(p for p in plan if p not in user)
    say(f"  hit {len(hit)} of {len(plan)}")
    for file_name, name in missed:
        say(f"  not hit: {file_name} {name}")
    for file_name, name in absent:
        say(f"  not in the coverage data: {file_name} {name}")
    reached = sorted(p for p in unreachable if user.get(p, 0) > 0)
    for (file_name, name), reason in sorted(unreachable.items()):
        say(f"  out of the plan: {file_name} {name} ({user.get((file_name, name), 0)} hits), {reason}")

    say("Exclusions")
    for pattern, count in sorted(excluded.items()):
        say(f"  {pattern} ({count} points)")
    if not excluded:
        say("  none applied")

    # Verdict
    failed = [n for n, t, _, _ in results if t in ("FAIL", "CRASH")]
    if failed:
        say(f"failed or crashed under the coverage build: {' '.join(sorted(failed))}")
        status = 1
    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        say("no line or branch points counted")
        status = 1
    if line_pct < args.target or branch_pct < args.target:
        say(f"below the target of {args.target:.0f}% of lines and of branches")
        status = 1
    if missed or absent:
        say(f"{len(missed) + len(absent)} cover point(s) of the plan not hit")
        status = 1
    if reached:
        say("hit although listed as unreachable: " + " ".join(f"{f} {n}" for f, n in reached))
        status = 1
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    lines = set(report)
    lost = [s for s in SECTIONS if s not in lines]
    if lost:
        print(f"report sections missing: {', '.join(lost)}")
        status = 1
    print("coverage " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
