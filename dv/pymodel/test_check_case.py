"""Checks of check_case.py on float-model dumps, clean and corrupted, and of the committed cases."""
import filecmp
import os
import shutil

import numpy as np
import pytest

import check_case
import gen_cases

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def run(capsys, case, dump):
    status = check_case.main([str(case), str(dump)])
    lines = capsys.readouterr().out.strip().splitlines()
    return status, lines


def summary(lines):
    passed, _, failed, _ = lines[-1].replace(",", "").split()
    return int(passed), int(failed)


@pytest.fixture(scope="module")
def small(tmp_path_factory):
    out = tmp_path_factory.mktemp("cases")
    gen_cases.main(["--out", str(out), "accuracy_mmax_u1", "noise_mf_u1"])
    for name in ("accuracy_mmax_u1", "noise_mf_u1"):
        assert check_case.main(["--model-dump", str(out / name), str(out / f"{name}.dump")]) == 0
    return out


def dump_lines(small, name="accuracy_mmax_u1"):
    return (small / f"{name}.dump").read_text().splitlines()


def write(tmp_path, lines):
    path = tmp_path / "bad.dump"
    path.write_text("\n".join(lines) + "\n")
    return path


def test_model_dump_passes(small, capsys):
    status, lines = run(capsys, small / "accuracy_mmax_u1", small / "accuracy_mmax_u1.dump")
    assert status == 0
    assert summary(lines)[1] == 0 and summary(lines)[0] > 0


def corrupt_value(lines, index, delta):
    words = lines[index].split()
    words[4] = str(int(words[4]) + delta)
    lines[index] = " ".join(words)


def move_last(lines):
    words = lines[0].split()
    words[3] = "1"
    lines[0] = " ".join(words)


def swap_channel(lines):
    words = lines[-1].split()
    words[0] = str((int(words[0]) + 1) % 8)
    lines[-1] = " ".join(words)


def skip_sequence(lines):
    for k in range(len(lines) // 2, len(lines)):
        words = lines[k].split()
        words[1] = str(int(words[1]) + 1)
        lines[k] = " ".join(words)


def set_saturation(lines):
    words = lines[3].split()
    words[2] = "1"
    lines[3] = " ".join(words)


def scale_all(lines, factor):
    for k, line in enumerate(lines):
        words = line.split()
        words[4] = str(round(int(words[4]) * factor))
        words[5] = str(round(int(words[5]) * factor))
        lines[k] = " ".join(words)


CORRUPTIONS = {
    "one beat missing": lambda lines: lines.pop(37),
    "one beat extra": lambda lines: lines.append(lines[-1]),
    "one record missing": lambda lines: [lines.pop(0) for _ in range(79)],
    "unparsable line": lambda lines: lines.__setitem__(5, "0 0 0 0 12 x"),
    "short line": lambda lines: lines.__setitem__(5, "0 0 0 0 12"),
    "bin off by 2^20": lambda lines: corrupt_value(lines, 100, 1 << 20),
    "every bin 1% high": lambda lines: scale_all(lines, 1.01),
    "TLAST moved": move_last,
    "channel wrong": swap_channel,
    "sequence gap": skip_sequence,
    "saturation flag set": set_saturation,
}


@pytest.mark.parametrize("name", list(CORRUPTIONS))
def test_corrupted_dump_fails(small, tmp_path, capsys, name):
    lines = dump_lines(small)
    CORRUPTIONS[name](lines)
    status, out = run(capsys, small / "accuracy_mmax_u1", write(tmp_path, lines))
    assert status != 0
    assert summary(out)[1] > 0


def test_noise_scaled_fails(small, tmp_path, capsys):
    lines = dump_lines(small, "noise_mf_u1")
    status, _ = run(capsys, small / "noise_mf_u1", small / "noise_mf_u1.dump")
    assert status == 0
    scale_all(lines, 10 ** (0.06 / 20))
    status, out = run(capsys, small / "noise_mf_u1", write(tmp_path, lines))
    assert status != 0
    assert any(line.startswith("FAIL  noise power") for line in out)


def test_missing_dump_fails(small, tmp_path, capsys):
    status, out = run(capsys, small / "accuracy_mmax_u1", tmp_path / "none.dump")
    assert status != 0 and summary(out)[1] > 0


@pytest.mark.parametrize("damage", ["missing input", "bad config", "beats past num_pri"])
def test_broken_case_fails(small, tmp_path, capsys, damage):
    case = tmp_path / "case"
    shutil.copytree(small / "accuracy_mmax_u1", case)
    if damage == "missing input":
        os.remove(case / "input.txt")
    elif damage == "bad config":
        with open(case / "config.txt", "a") as handle:
            handle.write("window mf\n")
    else:
        lines = (case / "input.txt").read_text().splitlines()
        (case / "input.txt").write_text("\n".join(lines + lines[:3]) + "\n")
    status, out = run(capsys, case, small / "accuracy_mmax_u1.dump")
    assert status != 0 and summary(out)[1] > 0


def test_umf_and_zmf_model_dumps_pass(tmp_path, capsys):
    for name, u, zmf in (("umf", 4, False), ("zmf", 1, True)):
        case = gen_cases.Case(name, 11, 256, 240, 80, "tutorial", u=u, zmf=zmf)
        case.checks.append("accuracy case")
        case.pri(case.noise(240) + case.echo(240, gen_cases.scattered_targets(case, 2, [30000, 100])))
        if not zmf:
            gen_cases.add_clean_pri(case, 1)
        case.write(str(tmp_path), name)
        dump = tmp_path / f"{name}.dump"
        assert check_case.main(["--model-dump", str(tmp_path / name), str(dump)]) == 0
        status, out = run(capsys, tmp_path / name, dump)
        assert status == 0, "\n".join(out)


# The committed cases are exactly what the generator writes, and the float model's dump passes
@pytest.mark.parametrize("name", list(gen_cases.CASES))
def test_committed_case(tmp_path, capsys, name):
    gen_cases.main(["--out", str(tmp_path), name])
    for file in ("config.txt", "replica.txt", "input.txt", "checks.txt"):
        assert filecmp.cmp(tmp_path / name / file, os.path.join(CASES, name, file), shallow=False), file
    dump = tmp_path / "model.dump"
    assert check_case.main(["--model-dump", os.path.join(CASES, name), str(dump)]) == 0
    status, out = run(capsys, os.path.join(CASES, name), dump)
    assert status == 0, "\n".join(out)


# Real and complex pair, dynamic range and blind-range gain
@pytest.fixture(scope="module")
def extra(tmp_path_factory):
    out = tmp_path_factory.mktemp("extra")
    names = ("real_equivalence_n512_u2", "real_equivalence_n512_u2_complex", "dynamic_range_n256",
             "zmf_gain_n512_u2")
    gen_cases.main(["--out", str(out), *names])
    for name in names:
        assert check_case.main(["--model-dump", str(out / name), str(out / f"{name}.dump")]) == 0
    return out


def pair(extra, capsys, real_dump):
    return run_args(capsys, [str(extra / "real_equivalence_n512_u2_complex"),
                             str(extra / "real_equivalence_n512_u2_complex.dump"),
                             "--pair", str(extra / "real_equivalence_n512_u2"), real_dump])


def run_args(capsys, argv):
    status = check_case.main(argv)
    return status, capsys.readouterr().out.strip().splitlines()


def test_pair_passes_with_a_dump_beside(extra, capsys):
    status, out = pair(extra, capsys, "real_equivalence_n512_u2.dump")
    assert status == 0, "\n".join(out)
    assert any(line.startswith("PASS  real and complex") for line in out)


def test_pair_offset_fails(extra, tmp_path, capsys):
    lines = (extra / "real_equivalence_n512_u2.dump").read_text().splitlines()
    for k in range(0, len(lines), 3):
        corrupt_value(lines, k, 256)
    status, out = pair(extra, capsys, str(write(tmp_path, lines)))
    assert status != 0
    assert any(line.startswith("FAIL  real and complex") for line in out)


def test_pair_needs_the_converted_input(extra, tmp_path, capsys):
    case = tmp_path / "complex"
    shutil.copytree(extra / "real_equivalence_n512_u2_complex", case)
    lines = (case / "input.txt").read_text().splitlines()
    words = lines[3].split()
    words[3] = str(int(words[3]) + 1)
    lines[3] = " ".join(words)
    (case / "input.txt").write_text("\n".join(lines) + "\n")
    status, out = run_args(capsys, [str(case), str(extra / "real_equivalence_n512_u2_complex.dump"),
                                    "--pair", str(extra / "real_equivalence_n512_u2"),
                                    str(extra / "real_equivalence_n512_u2.dump")])
    assert status != 0


def test_weak_target_off_fails(extra, tmp_path, capsys):
    case = extra / "dynamic_range_n256"
    weak = [line.split() for line in (case / "checks.txt").read_text().splitlines() if line.startswith("weak")]
    pri, channel, start = (int(w) for w in weak[0][1:4])
    width = 256
    model = check_case.Model(str(case))
    index = list(model.records()).index((pri, channel))
    lines = (extra / "dynamic_range_n256.dump").read_text().splitlines()
    row = index * width + start
    words = lines[row].split()
    words[4], words[5] = (str(round(int(w) * 10 ** (0.25 / 20))) for w in words[4:6])
    lines[row] = " ".join(words)
    status, out = run(capsys, case, write(tmp_path, lines))
    assert status != 0
    assert any(line.startswith("FAIL  weak target") for line in out)


def test_gain_table_checks(extra, tmp_path, capsys):
    case = tmp_path / "gain"
    shutil.copytree(extra / "zmf_gain_n512_u2", case)
    status, out = run(capsys, case, extra / "zmf_gain_n512_u2.dump")
    assert status == 0, "\n".join(out)
    entries = (case / "gain.txt").read_text().split()
    entries[100] = str(int(entries[100]) + 1)
    (case / "gain.txt").write_text("\n".join(entries) + "\n")
    status, out = run(capsys, case, extra / "zmf_gain_n512_u2.dump")
    assert any(line.startswith("FAIL  gain table") for line in out)


def test_blind_bins_scaled_fail(extra, tmp_path, capsys):
    lines = (extra / "zmf_gain_n512_u2.dump").read_text().splitlines()
    records = len(lines) // 1000
    for r in range(records):
        for k in range(160):
            words = lines[r * 1000 + k].split()
            words[4], words[5] = (str(round(int(w) * 1.02)) for w in words[4:6])
            lines[r * 1000 + k] = " ".join(words)
    status, out = run(capsys, extra / "zmf_gain_n512_u2", write(tmp_path, lines))
    assert status != 0
    assert any(line.startswith("FAIL  corrected blind-range gain") for line in out)
