#!/usr/bin/env python3
"""Run simulator tests from a list and summarize them."""
import argparse
import concurrent.futures
import itertools
import os
import re
import shlex
import subprocess
import sys

RESULT = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words, check = text.split(), []
            if "--check" in words:
                cut = words.index("--check")
                words, check = words[:cut], words[cut + 1:]
            plusargs = [w for w in words if w.startswith("+")]
            # @random starts fbk_top from random values, @random:MODULE another design
            marks = [w for w in words if w == "@random" or w.startswith("@random:")]
            random_start = marks[-1].partition(":")[2] or "fbk_top" if marks else ""
            words = [w for w in words if not w.startswith("+") and w not in marks]
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected 'filelist top test seed...'")
            filelist, top, test, seeds = words[0], words[1], words[2], words[3:]
            for seed in seeds:
                if not seed.isdigit():
                    sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
                runs.append((filelist, top, test, int(seed), plusargs, check, random_start))
    return runs


def read_known(path):
    known = set()
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                text = line.split("#", 1)[0].strip()
                if text:
                    known.add(text)
    return known


def run_command(command, timeout):
    try:
        proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        return proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        out = expired.stdout or ""
        if isinstance(out, bytes):
            out = out.decode(errors="replace")
        return out + "\nwall-clock time-out\n", -1


def passed_in(output, code):
    checks = [m for m in (RESULT.match(l) for l in output.splitlines()) if m]
    return code == 0 and bool(checks) and int(checks[-1].group(2)) == 0


def run_one(args, filelist, top, test, seed, plusargs, check, random_start):
    bench = os.path.splitext(os.path.basename(filelist))[0]
    name = f"{bench}.{test}.{seed}"
    log = os.path.join(args.out, name + ".log")
    dump = os.path.join(args.out, name + ".dump")
    command = shlex.split(args.sim) + [
        "-f", filelist, args.top_opt, top, args.seed_opt, str(seed),
        f"+TEST={test}", f"+DUMP={dump}",
    ] + plusargs + args.extra
    if random_start:
        options = args.random_start.replace("{seed}", str(seed)).replace("{design}", random_start)
        command += shlex.split(options)
    if args.cache_opt:
        command += [args.cache_opt, os.path.join(args.out, "cache", bench)]
    output, code = run_command(command, args.timeout)
    passed = passed_in(output, code)
    text = " ".join(command) + "\n" + output
    if passed and check:
        check_command = [w.replace("{dump}", dump) for w in check]
        output, code = run_command(check_command, args.timeout)
        passed = passed_in(output, code)
        text += "\n" + " ".join(check_command) + "\n" + output
    with open(log, "w") as handle:
        handle.write(text)
    return name, passed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, action="append")
    parser.add_argument("--known", default="")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--seed-opt", default="--seed")
    parser.add_argument("--top-opt", default="--top")
    parser.add_argument("--cache-opt", default="")
    parser.add_argument("--random-start", default="",
                        help="simulator options for a random initial state, {seed} and {design} replaced")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("extra", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Lists are taken in turn, run by run, so that the long runs at the head of
    # every list start first
    lists = [read_list(path) for path in args.list]
    runs = [run for group in itertools.zip_longest(*lists) for run in group if run is not None]
    if args.only:
        runs = [r for r in runs if re.search(args.only, f"{r[1]}.{r[2]}.{r[3]}")]
    if any(r[6] for r in runs) and not args.random_start:
        sys.exit("a run asks for a random start but no --random-start options were given")
    known = read_known(args.known)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args, *r) for r in runs]
        for future in concurrent.futures.as_completed(futures):
            name, passed, log = future.result()
            listed = name in known or name.rsplit(".", 1)[0] in known
            tag = "pass" if passed else ("known" if listed else "FAIL")
            print(f"{tag:5} {name}  ({log})", flush=True)
            results.append((name, passed, listed))

    passed = sum(1 for _, ok, _ in results if ok)
    known_failed = sum(1 for _, ok, k in results if not ok and k)
    failed = sum(1 for _, ok, k in results if not ok and not k)
    if not results:
        print("no test ran")
        return 1
    if known_failed:
        print(f"known issues: {known_failed} run(s) failed as listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
