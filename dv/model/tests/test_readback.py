import json
import os

import numpy as np
import pytest

from tgl_model import channel
from tgl_model.detector import prepare
from tgl_model.readback import FIELD_WORDS, Plan, ctx_addr, image, state_word, status_word, unlisted_words
from tgl_model.top import run_case

CASE_DIR = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def words_of(ctx, lr):
    listed = image(ctx, lr)
    words = {(field, word): value for field, word, value, _ in listed}
    masks = {(field, word): mask for field, word, _, mask in listed}
    assert len(words) == len(listed)
    return words, masks


def context(seed, layers, ports, modulation, kind="rayleigh", sigma2=0.01, lr=True, cap=16):
    rng = np.random.default_rng(seed)
    if kind == "cap_heavy":
        h = channel.cap_heavy(rng, ports, layers)
    elif kind == "overflow":
        h = channel.overflow_channel(rng, ports, layers)
    else:
        h = channel.rayleigh(rng, ports, layers)
        if kind == "equal_columns":
            h[:, 1] = h[:, 0]
        elif kind == "zero_column":
            h[:, 1] = 0.0
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    return prepare(h_re, h_im, channel.quantize_sigma2(sigma2), layers, ports, modulation, lr, cap)


def matrix_from_halves(words, field, first):
    return np.array([[signed(words[(field, first + 8 * i + b)] >> (16 * m), 16) for b in range(8) for m in range(2)]
                     for i in range(16)], dtype=np.int64)


def test_address_fields():
    assert ctx_addr(1, 272, 15, 4095) == 0x0FFF_F310
    assert ctx_addr(0, 5, 2, 17) == 0x0011_2005


def test_word_counts_and_masks():
    ctx = context(3, 4, 8, 1, "cap_heavy")
    words, masks = words_of(ctx, True)
    for field, count in FIELD_WORDS.items():
        assert sorted(word for f, word in words if f == field and word < count) == list(range(count))
    assert set(masks.values()) == {0xFFFFFFFF}


def test_unlisted_words_read_zero():
    ctx = context(3, 4, 8, 1, "cap_heavy")
    words, _ = words_of(ctx, True)
    unlisted = unlisted_words()
    assert len(unlisted) == len(set(unlisted)) == len(words) - sum(FIELD_WORDS.values())
    for field, word in unlisted:
        assert field in range(6, 15) or field == 15 or word >= FIELD_WORDS[field]
        assert words[(field, word)] == 0
    assert {field for field, _ in unlisted} == set(range(16))


@pytest.mark.parametrize("seed,layers,ports,modulation", [(3, 4, 8, 1), (5, 8, 16, 2), (7, 1, 2, 0), (9, 3, 3, 3)])
def test_fields_decode_to_the_context(seed, layers, ports, modulation):
    ctx = context(seed, layers, ports, modulation, "cap_heavy", sigma2=0.001)
    reduced = ctx["reduced"]
    words, _ = words_of(ctx, True)

    # Q rows, two entries a word
    for r in range(16):
        for k in range(16):
            word = words[(0, 16 * r + k)]
            assert signed(word, 16) == reduced["q"][r][2 * k]
            assert signed(word >> 16, 16) == reduced["q"][r][2 * k + 1]

    # tree data, with the words above the diagonal empty
    for level in range(16):
        for i in range(15):
            word = words[(1, 16 * level + i)]
            assert word == ((int(ctx["nr"][i][level]) & 0xFFFF) if i < level else 0)
        word = words[(1, 16 * level + 15)]
        assert word & 0xFFFF == ctx["r2"][level]
        assert signed(word >> 16, 8) == ctx["zmin"][level]
        assert signed(word >> 24, 8) == ctx["zmax"][level]

    # LLR data, perm[k] in [3k+2:3k]
    assert [(words[(2, 0)] >> (3 * k)) & 7 for k in range(8)] == list(ctx["perm"])
    assert words[(2, 0)] >> 24 == 0
    assert words[(2, 1)] == ctx["sigma2"]
    assert words[(2, 2)] == ctx["inv_s2"]
    assert all(words[(2, word)] == 0 for word in range(3, 16))
    assert np.array_equal(matrix_from_halves(words, 2, 16), reduced["t"])

    # rotation data, signed values in the low half with the high half empty
    for level in range(16):
        assert words[(3, level)] >> 16 == 0
        assert signed(words[(3, level)], 16) == reduced["d"][level]
        assert words[(3, 16 + level)] == reduced["recip"][level]

    # T^-1, and T T^-1 = I from the words alone
    tinv = matrix_from_halves(words, 4, 0)
    assert np.array_equal(tinv, reduced["tinv"])
    assert np.array_equal(matrix_from_halves(words, 2, 16) @ tinv, np.eye(16, dtype=np.int64))

    # reduction status
    status = words[(5, 0)]
    assert status & 0xFF == reduced["swaps"]
    assert (status >> 8) & 7 == (int(reduced["cap_reached"]) | (int(reduced["overflow"]) << 1)
                                 | (int(reduced["degenerate"]) << 2))
    assert status >> 11 == 0


def test_transform_words_layout():
    t = np.arange(256, dtype=np.int64).reshape(16, 16) * 131 - 16000
    t[3][5], t[7][0], t[15][15] = 32767, -32767, -1
    tinv = -t
    ctx = context(3, 4, 8, 1, "cap_heavy")
    ctx["reduced"] = dict(ctx["reduced"], t=t, tinv=tinv)
    words, _ = words_of(ctx, True)
    assert np.array_equal(matrix_from_halves(words, 2, 16), t)
    assert np.array_equal(matrix_from_halves(words, 4, 0), tinv)
    assert words[(2, 16 + 8 * 3 + 2)] == (t[3][4] & 0xFFFF) | (32767 << 16)
    assert words[(2, 16 + 8 * 7)] == (-32767 & 0xFFFF) | ((int(t[7][1]) & 0xFFFF) << 16)
    assert words[(4, 127)] == (-int(t[15][14]) & 0xFFFF) | (1 << 16)
    assert words[(2, 143)] >> 16 == 0xFFFF and words[(2, 144)] == 0 and words[(4, 128)] == 0
    assert FIELD_WORDS[2] == 144 and FIELD_WORDS[4] == 128


def test_reduction_changes_the_image():
    ctx = context(5, 8, 16, 2, "cap_heavy", sigma2=0.001)
    assert ctx["reduced"]["swaps"] > 0
    words, _ = words_of(ctx, True)
    assert not np.array_equal(matrix_from_halves(words, 2, 16), np.eye(16, dtype=np.int64))
    assert not np.array_equal(matrix_from_halves(words, 4, 0), np.eye(16, dtype=np.int64))


def test_without_reduction_transform_is_identity():
    ctx = context(5, 8, 16, 2, "cap_heavy", sigma2=0.001, lr=False)
    words, _ = words_of(ctx, False)
    eye = np.eye(16, dtype=np.int64)
    assert np.array_equal(matrix_from_halves(words, 2, 16), eye)
    assert np.array_equal(matrix_from_halves(words, 4, 0), eye)
    assert words[(5, 0)] == 0
    real = ctx["real"]
    assert all(signed(words[(3, level)], 16) == real["d"][level] for level in range(16))
    assert all(words[(3, 16 + level)] == real["recip"][level] for level in range(16))

    # Omega' on every level
    for level in range(16):
        word = words[(1, 16 * level + 15)]
        assert (signed(word >> 16, 8), signed(word >> 24, 8)) == (-3, 4)

    # The reduction's own fields are ignored without it, even when the context carries them.
    reduced = context(5, 8, 16, 2, "cap_heavy", sigma2=0.001, lr=True)
    words, _ = words_of(reduced, False)
    assert np.array_equal(matrix_from_halves(words, 4, 0), eye)
    assert words[(5, 0)] == 0


@pytest.mark.parametrize("flags,expected", [((0, False, False, False), 0x000), ((3, True, False, False), 0x103),
                                            ((200, False, True, False), 0x2C8), ((0, False, False, True), 0x400),
                                            ((255, True, True, True), 0x7FF)])
def test_status_bits(flags, expected):
    swaps, cap, overflow, degenerate = flags
    assert status_word({"swaps": swaps, "cap_reached": cap, "overflow": overflow, "degenerate": degenerate}) == expected


def test_flagged_contexts():
    capped = context(11, 4, 8, 1, "cap_heavy", sigma2=0.0001, cap=0)["reduced"]
    assert capped["cap_reached"] and status_word(capped) & 0x100
    overflow = context(13, 4, 8, 3, "overflow", sigma2=0.0)["reduced"]
    assert overflow["overflow"] and status_word(overflow) & 0x200
    # A zero column without noise leaves a zero diagonal with a nonzero entry in its row.
    degenerate = context(17, 3, 3, 0, "zero_column", sigma2=0.0)["reduced"]
    assert degenerate["degenerate"] and status_word(degenerate) & 0x400
    assert not capped["overflow"] and not capped["degenerate"] and status_word(capped) & 0x600 == 0
    assert not overflow["cap_reached"] and status_word(overflow) & 0x100 == 0


def test_state_word():
    assert state_word(2, 511) == 0x01FF_0002
    assert state_word(1, 0) == 1


def read_script(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


@pytest.mark.parametrize("lr", [True, False])
def test_case_script(lr, tmp_path):
    with open(os.path.join(CASE_DIR, "ctx_readback.json")) as handle:
        case = json.load(handle)
    run_case(case, tmp_path, lr, True)
    script = read_script(tmp_path / "host.txt")
    ops = [line[0] for line in script]
    pushes = [index for index, line in enumerate(script) if line[:2] == ["W", "034"]]
    assert all(script[index + 1][0] == "SLOT" for index in pushes)
    assert ops.count("CTX") == 6 * (sum(FIELD_WORDS.values()) + len(unlisted_words()))
    assert "CTX_RACE" not in ops
    assert ops.index("HOLD_RE") == ops.index("PHASE") + 1 and script[ops.index("HOLD_RE")][1] == "2"
    assert ops.index("RELEASE_RE") < ops.index("WAIT_DONE")
    free = [line for line in script[ops.index("WAIT_DONE"):] if line[0] == "CTX_STATE"]
    assert len(free) == 6 and all(line[2] == "00000000" for line in free)
    assert sorted(int(line[3], 16) for line in free) == [1, 1, 2, 2, 3, 4]
    unused = [line for line in script if line[0] == "CTX_STATE" and line[3] == "fffffffe"]
    assert [line[1] for line in unused] == ["000002c8", "00000110"]

    # Without the reduction the T^-1 words are the identity, one diagonal half in each of 16 words.
    tinv = {int(line[1], 16): int(line[2], 16) for line in script
            if line[0] == "CTX" and (int(line[1], 16) >> 12) & 0xF == 4}
    nonzero = [word for word in tinv.values() if word]
    if not lr:
        assert sorted(nonzero) == sorted([1 << (16 * (i % 2)) for i in range(16)] * 6)
    else:
        assert len(nonzero) > 16 * 6


def test_race_script(tmp_path):
    with open(os.path.join(CASE_DIR, "ctx_readback_race.json")) as handle:
        case = json.load(handle)
    run_case(case, tmp_path, True, True)
    script = read_script(tmp_path / "host.txt")
    ops = [line[0] for line in script]
    races = [line for line in script if line[0] == "CTX_RACE"]
    assert len(races) == 6
    read = {line[1] for line in script if line[0] == "CTX"}
    for _, old, new in races:
        assert old in read and new in read and old != new
        assert ops.index("CTX_RACE") > max(index for index, line in enumerate(script) if line[1:2] == [new])


def test_apr_hold_script(tmp_path):
    with open(os.path.join(CASE_DIR, "iter_status_apr_drop.json")) as handle:
        case = json.load(handle)
    run_case(case, tmp_path, True, True)
    script = read_script(tmp_path / "host.txt")
    steps = [line for line in script if line[0] in ("HOLD_APR", "RELEASE_APR", "STATUS_WAIT", "WAIT_JOB")]
    # The late job sends 12 beats and 3 more up to its TLAST, so the next job starts at beat 15.
    assert steps == [["HOLD_APR", "12"], ["WAIT_JOB", "1"], ["STATUS_WAIT", "3", "0", "2"], ["HOLD_APR", "15"],
                     ["STATUS_WAIT", "3", "0", "2"], ["RELEASE_APR"]]

    with open(os.path.join(CASE_DIR, "iter_status_apr_held.json")) as handle:
        case = json.load(handle)
    run_case(case, tmp_path, True, True)
    script = read_script(tmp_path / "host.txt")
    holds = [line for line in script if line[0] == "HOLD_APR"]
    # 8 layers of 64-QAM take two beats per RE.
    assert holds == [["HOLD_APR", "6"], ["HOLD_APR", "10"]]
    assert ["STATUS_WAIT", "3", "0", "3"] in script


def test_plan_rejects_bad_apr_steps():
    rescore = {"first_prb": 0, "prb_count": 1, "symbols": 1, "bank": 0, "pass": 2, "layers": 2, "modulation": 0}
    plan = Plan({2: {"job": rescore, "contexts": [], "s_ch_before": 0, "s_re_before": 0, "s_apr_before": 0}}, True)
    assert plan.lines([{"hold": "s_apr", "tag": 2, "units": 12}]) == ["HOLD_APR 12"]
    with pytest.raises(ValueError):
        plan.lines([{"hold": "s_apr", "tag": 2, "units": 13}])
    with pytest.raises(ValueError):
        plan.lines([{"status": "s_apr", "held": ["s_re"]}])


def test_plan_rejects_bad_steps(tmp_path):
    plan = Plan({1: {"job": {"first_prb": 0, "prb_count": 1, "bank": 0}, "contexts": [None],
                     "s_ch_before": 0, "s_re_before": 0}}, True)
    with pytest.raises(ValueError):
        plan.lines([{"hold": "s_re", "tag": 1, "units": 0}])
    with pytest.raises(ValueError):
        plan.lines([{"image": 2, "prbs": [0]}])
    with pytest.raises(ValueError):
        plan.lines([{"image": 1, "prbs": [1]}])
    with pytest.raises(ValueError):
        plan.lines([{"hold": "s_apr", "tag": 1, "units": 1}])
    with pytest.raises(ValueError):
        run_case({"name": "cut", "phases": [{"jobs": [{"tag": 1}], "end": "soft_reset", "readback": [{"reach": 1}]},
                                            {"jobs": [{"tag": 2}], "start": "soft_reset"}]}, tmp_path)
