#!/usr/bin/env python3
"""Draw RTL lines for deliberate test bugs, and run each bug against its test."""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), (" > ", " >= "), (" < ", " <= "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + 1", " + 2"), (" - 1", " - 2"),
    (" + ", " - "), (" - ", " + "), (">>>", ">>"), ("~", ""), ("!", ""),
    (" & ", " | "), (" | ", " & "), (" ^ ", " & "),
]
CONTROL = re.compile(r"state|valid|ready|last|sof|eof|start|done|busy|req|take|pending|"
                     r"accept|drop|count|cnt|full|empty|hold|adv|en_|_en|seq|slot", re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|"
                  r"typedef|logic\s|assert|cover|\$)")
PROPERTY = re.compile(r"\|->|\|=>|\$past|\$stable|\$isunknown")
HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test", "result"]


def candidates(files):
    pool = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.match(text) or "FBK_" in text or PROPERTY.search(text):
                    continue
                for old, new in OPERATORS:
                    if old in text:
                        kind = "control" if CONTROL.search(text) else "data"
                        pool.append((path, number, kind, text.rstrip("\n"), old, new))
                        break
    return pool


def random_source(seed, path):
    """A fixed byte stream for shuf, made from the seed."""
    generator = random.Random(seed)
    with open(path, "wb") as handle:
        handle.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))


def shuf(items, count, source):
    """Pick count items with shuf and a fixed random source."""
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                         input=lines, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def draw(args):
    if os.path.exists(args.table):
        sys.exit(f"{args.table} exists: later draws only add rows (use --add)")
    files = sorted(f for f in args.files if not f.endswith("_table.sv"))
    pool = candidates(files)
    control = [p for p in pool if p[2] == "control"]
    data = [p for p in pool if p[2] == "data"]
    source = os.path.join(os.path.dirname(os.path.abspath(args.table)), ".random_source")
    random_source(args.seed, source)
    picked = shuf(control, args.count // 2, source) + shuf(data, args.count - args.count // 2, source)
    os.remove(source)
    with open(args.table, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL.\n")
        writer = csv.writer(handle, delimiter="\t")
        writer.writerow(HEADER)
        for number, (path, line, kind, text, old, new) in enumerate(picked, 1):
            unit = os.path.splitext(os.path.basename(path))[0]
            test = next((t for u, t in args.test_of.items() if re.fullmatch(u, unit)), "")
            writer.writerow([number, unit, path, line, kind, text.strip(),
                             text.strip().replace(old, new, 1), test, ""])


def read_table(path):
    with open(path) as handle:
        rows = [l for l in handle if not l.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def run_mutant(args, row):
    """Apply one fault to a copy of the tree and run its test there."""
    work = os.path.join(args.out, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line is gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    proc = subprocess.run(["make", "-C", work, "test-sim", f"ONLY={row['test']}", "BUILD=build",
                           "JOBS=2"], capture_output=True, text=True)
    failing = [l.split()[1] for l in proc.stdout.splitlines() if l.startswith("FAIL")]
    if "no test ran" in proc.stdout or not re.search(r"^\d+ passed, \d+ failed", proc.stdout, re.M):
        return row, "not run", proc.stdout[-400:]
    if proc.returncode != 0:
        return row, "killed", " ".join(failing)
    return row, "SURVIVED", ""


def run(args):
    rows = [r for r in read_table(args.table) if not args.only or r["id"] in args.only.split(",")]
    waived = [r for r in rows if r["result"].startswith("waived")]
    if len(waived) > 2:
        sys.exit("more than two mutants are waived")
    for row in waived:
        print(f"mutant {row['id']} {row['unit']}:{row['line']} {row['kind']}: {row['result']}")
    rows = [r for r in rows if r not in waived]
    killed = survived = known = other = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result, detail in pool.map(lambda r: run_mutant(args, r), rows):
            if result == "killed":
                killed += 1
            elif result == "SURVIVED" and row["result"].startswith("known"):
                known += 1
                detail = row["result"]
            elif result == "SURVIVED":
                survived += 1
            else:
                other += 1
            print(f"mutant {row['id']} {row['unit']}:{row['line']} {row['kind']}: {result} {detail}",
                  flush=True)
    if other:
        print(f"{other} mutants did not run to a verdict")
    if known:
        print(f"{known} survivors listed as known issues")
    print(f"{killed} passed, {survived + other} failed")
    return 1 if survived or other else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--table", required=True)
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, required=True, help="seed of shuf's random source")
    d.add_argument("--test", action="append", default=[], help="unit=test")
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run")
    r.add_argument("--table", required=True)
    r.add_argument("--out", required=True)
    r.add_argument("--only", default="")
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        args.test_of = dict(t.split("=", 1) for t in args.test)  # unit pattern = test pattern
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
