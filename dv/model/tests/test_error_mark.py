import json
import os

import numpy as np
import pytest
from lll_reference import lll as reference_lll
from test_lll import build

from tgl_model import channel, lll, prep
from tgl_model.constants import MAX_LEVELS
from tgl_model.detector import prepare_batch
from tgl_model.fixed import recip
from tgl_model.top import ERROR_BITS, run_case

CASE = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "lll_wide_row.json")
LLL_OVERFLOW = 1 << ERROR_BITS["LLL_OVERFLOW"]


def real_upper_form(upper):
    """A real form from a real upper-triangular code matrix, 1024 on the diagonal past its size."""
    size = len(upper)
    r = np.eye(MAX_LEVELS, dtype=np.int64) * 1024
    r[:size, :size] = np.array(upper, dtype=np.int64)
    return {"r": r, "q": np.zeros((MAX_LEVELS, 32), dtype=np.int64), "d": np.zeros(MAX_LEVELS, dtype=np.int64),
            "recip": np.array([recip(int(v), 10, 14, 24) for v in np.diagonal(r)])}


def reduce_both(real, layers, cap):
    reduced = lll.reduce(real, layers, 0, cap)
    expected = reference_lll(real["r"], real["q"], real["d"], layers, 0, cap)
    for key in ("skipped", "cleanup_skipped", "d_saturated", "overflow"):
        assert reduced[key] == expected[key], key
    assert np.array_equal(reduced["r"], np.array(expected["r"], dtype=np.int64))
    return reduced


# CONSTRUCTED BASES

def test_skipped_group_leaves_its_row_as_the_groups_above_left_it():
    # Group 2 takes R[1][3] to -60000 and group 1, with a zero diagonal, is not made, so the context
    # gets the low 16 bits of that entry.
    reduced = reduce_both(real_upper_form([[1000, 0, 0, 0], [0, 0, 3000, 0], [0, 0, 1000, 20000],
                                           [0, 0, 0, 1000]]), 2, 16)
    assert reduced["skipped"] == [1] and reduced["overflow"]
    assert reduced["r"][1][3] == -60000 + 65536

    # Only the final size reduction sees the zero diagonal of row 0. Group 2 takes R[0][4] to -60000.
    reduced = reduce_both(real_upper_form([[0, 0, 3000, 0, 0, 0], [0, 1000, 0, 0, 0, 0], [0, 0, 1000, 0, 20000, 0],
                                           [0, 0, 0, 1000, 0, 0], [0, 0, 0, 0, 1000, 0],
                                           [0, 0, 0, 0, 0, 1000]]), 3, 16)
    assert reduced["skipped"] == [0]
    assert reduced["r"][0][4] == -60000 + 65536


def test_skipped_group_whose_row_fits():
    # The cap of 0 stops the loop at k = 1. Group 2 would take R[0][3] to -600000, so it is not made,
    # and row 2 keeps 20000, which is not size reduced against R[2][2] = 1000.
    reduced = reduce_both(real_upper_form([[1000, 0, 30000, 0], [0, 100, 0, 0], [0, 0, 1000, 20000],
                                           [0, 0, 0, 1000]]), 2, 0)
    assert reduced["overflow"] and reduced["skipped"] == [2]
    assert reduced["r"][2][3] == 20000

    # The loop leaves T[0][1] = -32767, so group 1 would take T[0][3] to 65534. Row 1 keeps the loop's 2000.
    reduced = reduce_both(real_upper_form([[1, 32767, 0, 0], [0, 1000, 0, 2000], [0, 0, 1000, 0],
                                           [0, 0, 0, 1000]]), 2, 16)
    assert reduced["skipped"] == [1] and reduced["r"][1][3] == 2000


def test_row_brought_back_by_a_lower_group_skips_nothing():
    real = prep.real_form(prepare_batch([channel.wide_row_channel()], [channel.WIDE_ROW_SIGMA2], [8], [8])[0])
    reduced = lll.reduce(real, 8, 0, 16)
    assert not reduced["overflow"] and not reduced["skipped"]


def test_build_without_reduction_skips_nothing():
    real = real_upper_form([[1000, 0, 0, 0], [0, 0, 3000, 0], [0, 0, 1000, 20000], [0, 0, 0, 1000]])
    assert not lll.identity(real)["skipped"]


# POPULATIONS

def overflow_runs():
    """Contexts of overflow_channel at sigma^2 = 0, which drop final groups where the random populations
    no longer do."""
    rng = np.random.default_rng(19)
    shapes = [(3, 3), (3, 8), (4, 8), (6, 12), (8, 16)] * 2
    contexts = prepare_batch([channel.pad_channel(*channel.quantize(channel.overflow_channel(rng, ports, layers)))
                              for layers, ports in shapes], [0] * len(shapes), [layers for layers, _ in shapes],
                             [ports for _, ports in shapes])
    return [(ctx, prep.real_form(ctx), 2, 16) for ctx in contexts]


@pytest.mark.parametrize("name", ["short", pytest.param("full", marks=pytest.mark.long)])
def test_skipped_groups_agree_with_element_loop(name):
    """Every run that skips a group skips the same groups in the element loop, and leaves OVERFLOW."""
    skipped = 0
    runs = [(ctx, real, modulation, cap) for ctx, real, modulation, cap, _, _ in build(name)] + overflow_runs()
    for ctx, real, modulation, cap in runs:
        reduced = lll.reduce(real, ctx["layers"], modulation, cap)
        if not reduced["skipped"]:
            continue
        skipped += 1
        assert reduced["overflow"]
        expected = reference_lll(real["r"], real["q"], real["d"], ctx["layers"], modulation, cap)
        assert reduced["skipped"] == expected["skipped"], (ctx["layers"], cap, reduced["skipped"])
        assert reduced["cleanup_skipped"] == expected["cleanup_skipped"]
    assert skipped >= 5, skipped


# TOP-LEVEL CASE

def read(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def codes_of(h):
    re, im = channel.quantize(h)
    return [[[int(a) / 2048.0, int(b) / 2048.0] for a, b in zip(row_re, row_im)] for row_re, row_im in zip(re, im)]


def case_jobs():
    """The wide-row case with the matrices of its first job replaced, at sigma^2 = 0 and a cap of 16, by a
    channel of overflow_channel, a Rayleigh channel and another of overflow_channel."""
    with open(CASE) as handle:
        case = json.load(handle)
    first = case["jobs"][0]
    rng = np.random.default_rng(31)
    shape = (first["ports"], first["layers"])
    matrices = [channel.overflow_channel(rng, *shape), channel.rayleigh(rng, *shape),
                channel.overflow_channel(rng, *shape)]
    case["jobs"][0] = dict(first, sigma2=0.0, swap_cap=16, matrices=[codes_of(h) for h in matrices])
    return case


def contexts_of(job):
    h = [np.array([[complex(*entry) for entry in row] for row in matrix]) for matrix in job["matrices"]]
    contexts = prepare_batch([channel.pad_channel(*channel.quantize(matrix)) for matrix in h],
                             [channel.quantize_sigma2(job["sigma2"])] * len(h), job["layers"], job["ports"])
    return [lll.reduce(prep.real_form(ctx), job["layers"], 1, job["swap_cap"]) for ctx in contexts]


def test_marked_case_holds_each_kind():
    """PRB 0 and PRB 2 drop final groups and are marked, and PRB 1 has no flag."""
    runs = contexts_of(case_jobs()["jobs"][0])
    assert [run["end"] for run in runs] == ["done", "done", "done"]
    assert [bool(run["skipped"]) for run in runs] == [True, False, True]
    assert [lll.marks_error(run) for run in runs] == [True, False, True]
    outside = [any(not -32768 <= int(value) <= 32767 for row in run["r"] for value in row) for run in runs]
    assert not any(outside)  # R leaves as its low 16 bits
    assert not any(runs[1][flag] for flag in ("overflow", "cap_reached", "degenerate"))
    assert not any(run["cap_reached"] or run["degenerate"] for run in runs)


@pytest.mark.parametrize("lr", [True, False])
def test_marked_case_flags_only_its_contexts(tmp_path, lr):
    case = case_jobs()
    run_case(case, tmp_path, lr, False)
    m_llr = read(tmp_path / "m_llr.txt")
    first = case["jobs"][0]
    per_symbol = 12 * first["prb_count"]
    res = per_symbol * first["symbols"]
    flags = [line[5] == "101" for line in m_llr[:res]]
    assert all(line[5] in ("001", "101") for line in m_llr[:res])
    marked = [lr and ((index % per_symbol) // 12 != 1 or index == res - 1) for index in range(res)]
    assert flags == marked
    assert {line[5] for line in m_llr[res:]} == {"002"}
    error = "R 010 {:08x} ffffffff".format(LLL_OVERFLOW if lr else 0)
    assert error in open(tmp_path / "host.txt").read().splitlines()


def test_store_of_marked_context_marks_its_entries(tmp_path):
    first = dict(case_jobs()["jobs"][0], tag=7, window_base=100, **{"pass": 1})
    rescore = {"tag": 8, "first_prb": 0, "prb_count": first["prb_count"], "symbols": first["symbols"],
               "layers": first["layers"], "ports": first["ports"], "modulation": first["modulation"],
               "k": first["k"], "bank": 1, "window_base": 100, "pass": 2, "apriori": {"kind": "weak"}}
    run_case({"name": "store", "seed": 5, "jobs": [first, rescore]}, tmp_path)
    m_llr = read(tmp_path / "m_llr.txt")
    per_symbol = 12 * first["prb_count"]
    res = per_symbol * first["symbols"]
    # A rescore job takes its marks from the window, and they do not flag its last beat.
    marked = [(index % per_symbol) // 12 != 1 for index in range(res)]
    stored = [line[5] == "107" for line in m_llr[:res]]
    rescored = [line[5] == "108" for line in m_llr[res:]]
    assert stored == marked[:-1] + [True] and rescored == marked
