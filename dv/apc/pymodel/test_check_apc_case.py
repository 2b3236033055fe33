"""Self-tests of check_apc_case.py on dumps made from the models."""
import os
import shutil
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "pymodel"))

import check_apc_case as cc  # noqa: E402
import check_case as dpc_check  # noqa: E402
import gen_apc_cases as gen  # noqa: E402


def small_case(kind, **changes):
    """Cut-down versions of the generated cases, so that the float model runs in a second."""
    if kind == "accuracy":
        fields = dict(name="t_acc", seed=11, n=8, k=2, alpha_half=1, gc=1, r0=5, cells=40, m=4, n_rec=50)
        fields.update(changes)
        return gen.accuracy_case(*fields.values(), pris=1)
    if kind == "noise":
        case = gen.Case("t_noise", 12, 16, 0, 0, 0, 10, 200, 10, 190)
        case.checks += ["accuracy", f"noise_rms {gen.NOISE_RMS!r}", "noise"]
        for _ in range(2):
            case.pri([case.record([]) for _ in range(gen.CHANNELS)])
        return case
    if kind == "pair":
        case = gen.Case("t_pair", 13, 9, 0, 0, 0, 4, 60, 8, 60, taps="code")
        case.dpc = ("t_pair_dpc", 256)
        case.checks.append("accuracy")
        case.pri([case.record(gen.accuracy_targets(case, 40.0)) for _ in range(gen.CHANNELS)])
        return case
    return gen.figure_case(kind, 16, changes.get("k", 2), 21)


def write(tmp_path, case):
    case.write(str(tmp_path), "--out test")
    return os.path.join(str(tmp_path), case.name)


def model_dump(folder, path, exact=None):
    args = [folder, path, "--exact-dump", str(exact)] if exact else [folder, path, "--model-dump"]
    assert cc.main(args) == 0
    return path


def score(folder, dump, capsys, *extra):
    code = cc.main([folder, dump, *extra])
    out = capsys.readouterr().out
    return code, out


def rewrite(path, change):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    change(rows)
    np.savetxt(path, rows, fmt="%d")


@pytest.fixture(scope="module")
def folders(tmp_path_factory):
    base = tmp_path_factory.mktemp("cases")
    made = {}
    for kind in ("accuracy", "sidelobes", "masking", "noise", "pair"):
        case = small_case(kind)
        made[kind] = write(base, case)
    made["sidelobes_k0"] = write(base, small_case("sidelobes", k=0))
    made["masking_k0"] = write(base, small_case("masking", k=0))
    return made


@pytest.mark.parametrize("kind", ["accuracy", "sidelobes", "sidelobes_k0", "masking", "masking_k0", "noise"])
def test_float_dump_passes(folders, tmp_path, capsys, kind):
    dump = model_dump(folders[kind], str(tmp_path / "float.dump"))
    code, out = score(folders[kind], dump, capsys)
    assert code == 0, out
    assert out.strip().endswith(" 0 failed")


def test_exact_dump_passes(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "exact.dump"), exact=24)
    code, out = score(folders["accuracy"], dump, capsys)
    assert code == 0, out


def test_missing_beat_fails(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "d"))
    lines = open(dump).readlines()
    open(dump, "w").writelines(lines[:-1])
    code, out = score(folders["accuracy"], dump, capsys)
    assert code == 1 and "FAIL  beat count" in out


def test_order_fails(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "d"))
    cells = 40

    def swap(rows):
        rows[:cells], rows[cells:2 * cells] = rows[cells:2 * cells].copy(), rows[:cells].copy()
    rewrite(dump, swap)
    code, out = score(folders["accuracy"], dump, capsys)
    assert code == 1 and "FAIL  records by PRI" in out


def test_sequence_and_index_fail(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "d"))

    def damage(rows):
        rows[-1, 1] += 1
        rows[3, 2] = 7
    rewrite(dump, damage)
    code, out = score(folders["accuracy"], dump, capsys)
    assert "FAIL  sequence numbers" in out and "FAIL  cells 0 .. L-1" in out


def test_stray_saturation_flag_fails(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "d"))
    rewrite(dump, lambda rows: rows.__setitem__((5, 5), 1))
    code, out = score(folders["accuracy"], dump, capsys)
    assert "FAIL  output fields" in out


def test_accuracy_fails(folders, tmp_path, capsys):
    dump = model_dump(folders["accuracy"], str(tmp_path / "d"))

    # about 60 dB below a record's peak on every cell of the first record
    def damage(rows):
        peak = np.max(np.abs(rows[:40, 3:5]))
        rows[:40, 3] += int(peak * 1e-3)
    rewrite(dump, damage)
    code, out = score(folders["accuracy"], dump, capsys)
    assert code == 1 and "FAIL  accuracy of" in out


def test_accuracy_scope_follows_scene_level(folders, tmp_path, capsys):
    """A record of a scene above 60 dB is reported, not scored."""
    folder = str(tmp_path / "loud")
    shutil.copytree(folders["accuracy"], folder)
    checks = open(os.path.join(folder, "checks.txt")).read().splitlines()
    checks = [" ".join(l.split()[:3] + ["78.0"]) if l.startswith("scene 0 0 ") else l for l in checks]
    open(os.path.join(folder, "checks.txt"), "w").write("\n".join(checks) + "\n")
    dump = model_dump(folder, str(tmp_path / "d"))

    def damage(rows):
        rows[:40, 3] += int(np.max(np.abs(rows[:40, 3:5])) * 1e-3)
    rewrite(dump, damage)
    code, out = score(folder, dump, capsys)
    assert code == 0 and "reported only: 1 records" in out


def test_sidelobes_fail(folders, tmp_path, capsys):
    folder = folders["sidelobes"]
    dump = model_dump(folder, str(tmp_path / "d"))
    # K = 0 records in a K = 2 case: the waveform's own sidelobes
    case = cc.Case(folder)
    cc.write_dump(case, cc.to_words(case.expected(stage=0)), dump)
    code, out = score(folder, dump, capsys)
    assert "FAIL  sidelobes after K = 2" in out


def test_sidelobes_k0_fails_when_suppressed(folders, tmp_path, capsys):
    folder = folders["sidelobes_k0"]
    case = cc.Case(folder)
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(case.expected(stage=2)), dump)
    code, out = score(folder, dump, capsys)
    assert "FAIL  K = 0 leaves the waveform's sidelobes" in out


def test_masking_fails(folders, tmp_path, capsys):
    folder = folders["masking"]
    case = cc.Case(folder)
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(case.expected(stage=0)), dump)
    code, out = score(folder, dump, capsys)
    assert "FAIL  masked target after K = 2" in out and "FAIL  masked target against the float64" in out


def test_masking_one_seed_off_fails(folders, tmp_path, capsys):
    folder = folders["masking"]
    case = cc.Case(folder)
    records = case.expected()
    pri, channel, cell, _ = case.checks["weak"][5]
    row = list(case.records()).index((pri, channel))
    records[row, cell - case.r0] *= 10 ** (0.3 / 20)
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(records), dump)
    code, out = score(folder, dump, capsys)
    assert code == 1 and "FAIL  masked target against the float64 model on every seed" in out
    assert "PASS  masked target after K = 2" in out


def test_masking_k0_fails_when_found(folders, tmp_path, capsys):
    folder = folders["masking_k0"]
    case = cc.Case(folder)
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(case.expected(stage=2)), dump)
    code, out = score(folder, dump, capsys)
    assert "FAIL  K = 0 misses the masked target" in out


def test_noise_fails(folders, tmp_path, capsys):
    folder = folders["noise"]
    case = cc.Case(folder)
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(case.expected() * 10 ** (0.1 / 20)), dump)
    code, out = score(folder, dump, capsys)
    assert "FAIL  noise power" in out


def test_noise_ignores_cells_past_the_kept_span(folders, tmp_path, capsys):
    folder = folders["noise"]
    case = cc.Case(folder)
    records = case.expected()
    records[:, ~case.kept_span()] = 0
    dump = str(tmp_path / "d")
    cc.write_dump(case, cc.to_words(records), dump)
    code, out = score(folder, dump, capsys)
    assert "PASS  noise power" in out


def dpc_dump(folder, path):
    assert dpc_check.main([folder, path, "--model-dump"]) == 0
    return path


def test_dpc_pair_passes_and_fails(folders, tmp_path, capsys):
    folder = folders["pair"]
    dpc_folder = os.path.join(os.path.dirname(folder), "t_pair_dpc")
    own = model_dump(folder, str(tmp_path / "apc.dump"))
    partner = dpc_dump(dpc_folder, str(tmp_path / "dpc.dump"))
    code, out = score(folder, own, capsys, "--dpc", dpc_folder, "dpc.dump")
    assert code == 0, out
    assert "PASS  K = 0 records equal the matched filter" in out

    rows = np.loadtxt(partner, dtype=np.int64, ndmin=2)
    rows[10:20, 4] += 300
    np.savetxt(partner, rows, fmt="%d")
    code, out = score(folder, own, capsys, "--dpc", dpc_folder, partner)
    assert code == 1 and "FAIL  K = 0 records equal the matched filter" in out


def test_dpc_pair_refuses_other_input(folders, tmp_path, capsys):
    folder = folders["pair"]
    dpc_folder = str(tmp_path / "other_dpc")
    shutil.copytree(os.path.join(os.path.dirname(folder), "t_pair_dpc"), dpc_folder)
    lines = open(os.path.join(dpc_folder, "input.txt")).read().splitlines()
    words = lines[20].split()
    words[2] = str(int(words[2]) + 1)
    lines[20] = " ".join(words)
    open(os.path.join(dpc_folder, "input.txt"), "w").write("\n".join(lines) + "\n")
    own = model_dump(folder, str(tmp_path / "apc.dump"))
    dpc_dump(dpc_folder, str(tmp_path / "dpc.dump"))
    code, out = score(folder, own, capsys, "--dpc", dpc_folder, str(tmp_path / "dpc.dump"))
    assert code == 1 and "input is not the same" in out


def test_unparsed_line_fails(folders, tmp_path, capsys):
    folder = str(tmp_path / "broken")
    shutil.copytree(folders["accuracy"], folder)
    with open(os.path.join(folder, "checks.txt"), "a") as handle:
        handle.write("sidelobe 3\n")
    dump = str(tmp_path / "d")
    open(dump, "w").close()
    code, out = score(folder, dump, capsys)
    assert code == 1 and "cannot parse check line" in out


def test_missing_dump_fails(folders, tmp_path, capsys):
    code, out = score(folders["accuracy"], str(tmp_path / "none"), capsys)
    assert code == 1 and out.strip().endswith("0 passed, 1 failed")
