#!/usr/bin/env python3
"""Draw RTL lines for deliberate test bugs, and run each bug against its test or
prove it equivalent to the original."""
import argparse
import concurrent.futures
import configparser
import csv
import os
import random
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
from run_tests import read_list  # noqa: E402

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


class Ambiguous(Exception):
    """The stated line has lost the row's old text, and the text stands on more
    than one other line, so no line can be chosen for the row."""


def locate(lines, row):
    """Index of the line holding the row's old text: the stated line, or else the
    one line of the file whose stripped text equals it. None when no line holds it.
    Raises Ambiguous when several lines hold it and the stated one does not."""
    stated = int(row["line"]) - 1
    if 0 <= stated < len(lines) and lines[stated].strip() == row["old"]:
        return stated
    found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None
    if len(found) > 1:
        where = ", ".join(str(i + 1) for i in found)
        raise Ambiguous(f"mutant {row['id']}: line {row['line']} of {row['file']} no longer holds "
                        f"'{row['old']}', which stands at lines {where}; state the line in the table")
    return found[0]


def mutate(path, row, rename=None):
    """Apply the row's fault to the file at path. Returns the 1-based line used,
    or None when no line holds the old text."""
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    if rename:
        pattern = re.compile(rf"^(\s*module\s+){re.escape(rename)}\b")
        lines = [pattern.sub(rf"\g<1>{rename}_mutant", text) for text in lines]
    with open(path, "w") as handle:
        handle.writelines(lines)
    return index + 1


def moved(row, line):
    return f" (old text found at line {line})" if line != int(row["line"]) else ""


def named_runs(row, lists):
    """The runs of the regression lists that a row's test pattern names, in list order."""
    pattern = re.compile(row["test"])
    names = []
    runs = [run for path in lists for run in read_list(path)]
    for _filelist, top, test, seed, *_rest in runs:
        name = f"{top}.{test}.{seed}"
        if pattern.search(name) and name not in names:
            names.append(name)
    return names


def run_mutant(args, row):
    """Apply one fault to a copy of the tree and run its tests there, one at a time.

    The first failing run kills the mutant, so the runs after it are skipped.
    """
    work = os.path.join(args.out, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    try:
        line = mutate(os.path.join(work, row["file"]), row)
    except Ambiguous as error:
        return row, "refused", str(error)
    if line is None:
        return row, "line is gone", ""
    names = named_runs(row, args.list)
    if not names:
        return row, "not run", f"no run of the list matches {row['test']}" + moved(row, line)
    for name in names:
        only = "^" + re.escape(name) + "$"
        proc = subprocess.run(["make", "-C", work, "test-sim", f"ONLY={only}", "BUILD=build", "JOBS=1"],
                              capture_output=True, text=True)
        if "no test ran" in proc.stdout or not re.search(r"^\d+ passed, \d+ failed", proc.stdout, re.M):
            return row, "not run", proc.stdout[-400:] + moved(row, line)
        if proc.returncode != 0:
            failing = [l.split()[1] for l in proc.stdout.splitlines() if l.startswith("FAIL")]
            return row, "killed", " ".join(failing) + moved(row, line)
    return row, "SURVIVED", moved(row, line)


# Equivalence proofs of surviving mutants. Each proved row has a file
# dv/mutants/eq/m<id>.ini that names the method and the unit.
PROOF_DIR = "dv/mutants/eq"
RAM_FILES = ("rtl/common/fbk_ram_1p.sv", "rtl/common/fbk_ram_2p.sv")
BLACKBOX = os.path.join(PROOF_DIR, "fbk_rams_blackbox.sv")
CHECKS = {"equiv": "equiv_induct", "reset_miter": "sby reset miter", "miter": "sby miter",
          "elaboration": "identical elaboration"}


def rtl_files(list_file="rtl/fbk.f"):
    """The RTL sources in compile order, RAM wrappers replaced by black boxes."""
    files = []
    with open(list_file) as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("//") or text.startswith("+"):
                continue
            if text.startswith("-f "):
                files += rtl_files(text[3:].strip())
            elif text in RAM_FILES:
                if BLACKBOX not in files:
                    files.append(BLACKBOX)
            else:
                files.append(text)
    return files


def read_side(side, top, files):
    sources = " ".join(f"{side}/{f}" for f in files)
    return "\n".join([
        f"read_slang --top {top} --empty-blackboxes -I {side}/rtl/common {sources}",
        f"prep -flatten -top {top}",
        "memory_map",
        "opt_clean",
    ])


def proof_scripts(config, row, files):
    """Yosys or SymbiYosys input for one proof, run from the proof's folder."""
    method = config["method"]
    top = config.get("top", row["unit"])
    if method == "equiv":
        # Every signal of the same name in both copies is proved equal, by
        # induction from equal states. For rows that change logic, not a reset
        # value, because the start state is not compared.
        return "yosys", "\n".join([
            read_side("gold", top, files), f"expose -evert {top}", f"rename {top} gold",
            "design -stash gold",
            read_side("gate", top, files), f"expose -evert {top}", f"rename {top} gate",
            "design -stash gate",
            "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
            "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
            "equiv_simple -undef", "equiv_induct -undef", "equiv_status -assert", ""])
    if method == "reset_miter":
        # Both copies start in reset and every register but the listed ones
        # must stay equal. The RAM black boxes become ports, so their inputs
        # are compared and their outputs shared.
        exclude = config.get("exclude", "").split()
        sides = []
        for side in ("gold", "gate"):
            sides += [read_side(side, top, files), *reset_state(top), f"rename {top} {side}",
                      f"design -stash {side}"]
        script = sides + ["design -copy-from gold -as gold gold",
                          "design -copy-from gate -as gate gate",
                          "expose -dff -shared gold gate"]
        for name in exclude:
            script += [f"select -assert-count 1 gold/{name}", f"select -assert-count 1 gate/{name}",
                       f"delete -port gold/{name} gate/{name}"]
        script += ["miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter"]
        return "sby", sby_text(config, script)
    if method == "miter":
        # A miter written for the row instantiates the original and the copy
        # whose module name ends in _mutant.
        miter = os.path.join(PROOF_DIR, config["miter"])
        sources = " ".join(f"gold/{f}" for f in files if f != row["file"] and f != BLACKBOX)
        script = [f"read_slang --top {top} -I gold/rtl/common {sources} gold/{row['file']} "
                  f"gate/{row['file']} gold/{miter}", f"prep -top {top}"]
        return "sby", sby_text(config, script)
    if method == "elaboration":
        # The synthesis front end writes both copies as word-level designs,
        # which must be the same file. Its command comes from the Makefile.
        return "ref", None
    raise ValueError(f"unknown proof method {method}")


def reset_state(top):
    """Yosys commands that leave a unit in the state its reset gives it."""
    return [
        # Bits that optimisation left without a driver, such as an unused field
        # of a register, are tied to zero. Otherwise the solver picks each copy's
        # bits on its own and the miter fails on them at once.
        f"setundef -undriven -zero {top}/w:*",
        f"expose -evert {top}",
        # rst_ni stays low over two rising edges and at the end, so the unit's
        # own reset stage still holds it. With a reset as long as the run, the
        # simulator releases it on the last edge and the copies leave reset
        # before the proof starts.
        f"sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -zinit -w {top}",
        f"setundef -init -zero {top}",
    ]


def sby_text(config, script):
    return "\n".join(["[options]", "mode prove", f"depth {config.get('depth', '3')}", "",
                      "[engines]", config.get("engine", "smtbmc yices"), "",
                      "[script]"] + script + ["", "[files]", "gold", "gate", ""])


def prove_mutant(args, row):
    """Prove one mutant equivalent to the original unit."""
    ini = os.path.join(PROOF_DIR, f"m{row['id']}.ini")
    if not os.path.exists(ini):
        return row, "not proved", f"{ini} is missing"
    parser = configparser.ConfigParser(inline_comment_prefixes=("#",))
    parser.read(ini)
    config = parser["proof"]
    work = os.path.abspath(os.path.join(args.out, f"eq{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(work, side))
        shutil.copytree("rtl", os.path.join(work, side, "rtl"))
        shutil.copytree(PROOF_DIR, os.path.join(work, side, PROOF_DIR))
    try:
        line = mutate(os.path.join(work, "gate", row["file"]), row,
                      rename=row["unit"] if config["method"] == "miter" else None)
    except Ambiguous as error:
        return row, "refused", str(error)
    if line is None:
        return row, "line is gone", ""
    tool, text = proof_scripts(config, row, rtl_files())
    limit = int(config.get("timeout", "1200"))
    try:
        if tool == "ref":
            proved, why = same_elaboration(args, config, row, work)
            if not proved:
                return row, "not proved", why + moved(row, line)
        elif tool == "yosys":
            with open(os.path.join(work, "proof.ys"), "w") as handle:
                handle.write(text)
            proc = subprocess.run(["yosys", "-q", "-l", "proof.log", "proof.ys"], cwd=work,
                                  capture_output=True, text=True, timeout=limit)
            log = open(os.path.join(work, "proof.log")).read()
            proved = proc.returncode == 0 and "Equivalence successfully proven!" in log
        else:
            with open(os.path.join(work, "proof.sby"), "w") as handle:
                handle.write(text)
            proc = subprocess.run(["sby", "-f", "proof.sby"], cwd=work, capture_output=True,
                                  text=True, timeout=limit)
            proved = proc.returncode == 0 and "DONE (PASS, rc=0)" in proc.stdout
    except subprocess.TimeoutExpired:
        return row, "not proved", f"time-out after {limit} s" + moved(row, line)
    except OSError as error:
        return row, "not proved", f"{error}" + moved(row, line)
    detail = f"by {CHECKS[config['method']]}" + moved(row, line)
    if proved:
        return row, "proved", detail
    return row, "not proved", f"{detail}, see {work}"


def same_elaboration(args, config, row, work):
    """Elaborate the original and the mutant and compare the written designs."""
    if not args.ref_cmd:
        return False, "no elaboration command given (--ref-cmd)"
    top = config.get("top", row["unit"])
    files = rtl_files()
    written = []
    for side in ("gold", "gate"):
        out = os.path.join(work, f"{side}_ref.v")
        command = args.ref_cmd.format(top=top, out=out).split() + files
        proc = subprocess.run(command, cwd=os.path.join(work, side), capture_output=True,
                              text=True, timeout=int(config.get("timeout", "1200")))
        with open(os.path.join(work, f"{side}_ref.log"), "w") as handle:
            handle.write(proc.stdout + proc.stderr)
        if proc.returncode != 0 or not os.path.exists(out):
            return False, f"elaboration of the {side} copy failed, see {work}"
        texts = []
        for path in (out, out + ".boxes"):
            if os.path.exists(path):
                with open(path) as handle:
                    texts.append(handle.read())
        written.append(texts)
    if written[0] != written[1]:
        return False, f"the elaborated designs differ, see {work}"
    return True, ""


def is_proof(row):
    return row["result"].startswith("equivalent: proved by")


def renumber(args):
    """Rewrite the line column with the line that holds each row's old text."""
    with open(args.table) as handle:
        raw = handle.readlines()
    header = None
    out = []
    missing = 0
    for text in raw:
        if text.startswith("#"):
            out.append(text)
            continue
        fields = text.rstrip("\n").split("\t")
        if header is None:
            header = fields
            out.append(text)
            continue
        row = dict(zip(header, fields))
        with open(row["file"]) as source:
            lines = source.readlines()
        try:
            index = locate(lines, row)
        except Ambiguous as error:
            print(error)
            missing += 1
            index = int(row["line"]) - 1
        if index is None:
            print(f"mutant {row['id']}: no line of {row['file']} holds the old text")
            missing += 1
        elif index + 1 != int(row["line"]):
            print(f"mutant {row['id']}: line {row['line']} -> {index + 1}")
            fields[header.index("line")] = str(index + 1)
        out.append("\t".join(fields) + "\n")
    with open(args.table, "w") as handle:
        handle.writelines(out)
    return 1 if missing else 0


def run(args):
    rows = [r for r in read_table(args.table) if not args.only or r["id"] in args.only.split(",")]
    waived = [r for r in rows if r["result"].startswith("waived")]
    if len(waived) > 2:
        sys.exit("more than two mutants are waived")
    for row in waived:
        print(f"mutant {row['id']} {row['unit']}:{row['line']} {row['kind']}: {row['result']}")
    proofs = [r for r in rows if is_proof(r)]
    rows = [r for r in rows if r not in waived and r not in proofs]

    # Refuse the whole run before any copy is made when a row's line is ambiguous
    refused = []
    for row in rows + proofs:
        with open(row["file"]) as source:
            try:
                locate(source.readlines(), row)
            except Ambiguous as error:
                refused.append(str(error))
    if refused:
        for text in refused:
            print(text)
        print(f"{len(refused)} rows refused, 0 mutants run")
        return 1
    killed = survived = known = other = proved = unproved = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result, detail in pool.map(lambda r: run_mutant(args, r), rows):
            if result == "killed":
                killed += 1
            elif result == "SURVIVED" and row["result"].startswith("known"):
                known += 1
                detail = row["result"] + detail
            elif result == "SURVIVED":
                survived += 1
            else:
                other += 1
            print(f"mutant {row['id']} {row['unit']}:{row['line']} {row['kind']}: {result} {detail}",
                  flush=True)
        # Proofs run one at a time, each on up to two cores
        for row in proofs:
            row, result, detail = prove_mutant(args, row)
            if result == "proved":
                proved += 1
                result = "equivalent, proved"
            else:
                unproved += 1
            print(f"mutant {row['id']} {row['unit']}:{row['line']} {row['kind']}: {result} {detail}",
                  flush=True)
    if other:
        print(f"{other} mutants did not run to a verdict")
    if known:
        print(f"{known} survivors listed as known issues")
    if proofs:
        print(f"{proved} of {len(proofs)} equivalence proofs passed")
    if waived:
        print(f"{len(waived)} mutants waived as equivalent")
    print(f"{killed + proved} passed, {survived + other + unproved} failed")
    return 1 if survived or other or unproved else 0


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
    r.add_argument("--ref-cmd", default="", help="elaboration command, {top} and {out} filled in")
    r.add_argument("--list", required=True, action="append", help="regression list that make test-sim runs")
    n = sub.add_parser("renumber", help="rewrite the line column to the lines found")
    n.add_argument("--table", required=True)
    argv = ["renumber" if a == "--renumber" else a for a in sys.argv[1:]]
    args = parser.parse_args(argv)
    if args.command == "renumber":
        return renumber(args)
    if args.command == "draw":
        args.test_of = dict(t.split("=", 1) for t in args.test)  # unit pattern = test pattern
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
