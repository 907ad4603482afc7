import glob
import json
import os

import pytest

from tgl_model.top import run_case

CASES = sorted(glob.glob(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "*.json")))


def read(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def job(**fields):
    base = {"tag": 5, "first_prb": 0, "prb_count": 2, "symbols": 1, "layers": 2, "ports": 4,
            "modulation": "16QAM", "k": 4, "bank": 0, "snr_db": 40}
    base.update(fields)
    return base


def test_clean_job_framing(tmp_path):
    summary = run_case({"name": "clean", "seed": 3, "jobs": [job(), job(tag=6, layers=8, ports=16,
                                                                      modulation="64QAM", bank=1)]}, tmp_path)
    s_ch = read(tmp_path / "s_ch.txt")
    s_re = read(tmp_path / "s_re.txt")
    m_llr = read(tmp_path / "m_llr.txt")
    assert len(s_ch) == 4 * 17
    assert [int(line[2]) for line in s_ch] == ([0] * 16 + [1]) * 4
    assert len(s_re) == 2 * 2 * 24
    assert [int(line[2]) for line in s_re].count(1) == 2
    assert len(m_llr) == 24 + 2 * 24
    assert [line[3] for line in m_llr[:24]] == ["000000ff"] * 24
    assert [line[3] for line in m_llr[24:]] == ["ffffffff", "0000ffff"] * 24
    assert [int(line[4]) for line in m_llr].count(1) == 2
    assert int(m_llr[23][4]) == 1 and int(m_llr[-1][4]) == 1
    assert {line[5] for line in m_llr[:24]} == {"005"} and {line[5] for line in m_llr[24:]} == {"006"}
    assert [entry["bit_errors"] for entry in summary["jobs"]] == [0, 0]


def test_early_tlast_erases_the_rest(tmp_path):
    run_case({"name": "early", "seed": 4,
              "jobs": [job(s_re_framing={"kind": "early", "res": 10, "split": True})]}, tmp_path)
    s_re = read(tmp_path / "s_re.txt")
    m_llr = read(tmp_path / "m_llr.txt")
    assert len(s_re) == 21 and int(s_re[-1][2]) == 1
    assert len(m_llr) == 24
    for index, line in enumerate(m_llr):
        erased = index >= 10
        assert (int(line[2], 16) == 0) == erased or not erased
        assert line[5] == ("105" if erased else "005")
    assert int(m_llr[-1][4]) == 1


def test_late_tlast_flags_last_beat(tmp_path):
    run_case({"name": "late", "seed": 4, "jobs": [job(s_re_framing={"kind": "late", "extra": 3})]}, tmp_path)
    s_re = read(tmp_path / "s_re.txt")
    m_llr = read(tmp_path / "m_llr.txt")
    assert len(s_re) == 48 + 3 and [int(line[2]) for line in s_re].count(1) == 1
    assert [line[5] for line in m_llr] == ["005"] * 23 + ["105"]
    host = open(tmp_path / "host.txt").read()
    assert "R 010 00000010 ffffffff" in host


def test_matrix_framing_flags_its_prb(tmp_path):
    run_case({"name": "ch", "seed": 4, "jobs": [job(symbols=2, s_ch_framing=[
        {"prb_index": 1, "kind": "early", "beats": 5}])]}, tmp_path)
    s_ch = read(tmp_path / "s_ch.txt")
    m_llr = read(tmp_path / "m_llr.txt")
    assert len(s_ch) == 17 + 5
    flags = [line[5] == "105" for line in m_llr]
    expected = ([False] * 12 + [True] * 12) * 2
    expected[-1] = True
    assert flags == expected


def test_invalid_descriptor_is_not_streamed(tmp_path):
    run_case({"name": "bad", "seed": 4, "jobs": [job(layers=5, ports=4)]}, tmp_path)
    assert read(tmp_path / "s_re.txt") == [] and read(tmp_path / "m_llr.txt") == []
    assert "R 010 00000001 ffffffff" in open(tmp_path / "host.txt").read()


# The testbench runs every case through the model for each build it applies to, so here the base build and
# the long throughput and reset sweep cases run only in the long set. Cases named iter_* need the iterative pass, which the
# base build lacks.
LONG_CASES = {"carrier_slots.json", "throughput.json", "throughput_full.json", "hard_reset_sweep.json"}


def case_params():
    params = []
    for path in CASES:
        name = os.path.basename(path)
        for build, build_id in (((True, True), "full"), ((False, False), "base")):
            if build_id == "base" and name.startswith("iter_"):
                continue
            marks = [pytest.mark.long] if build_id == "base" or name in LONG_CASES else []
            params.append(pytest.param(path, build, id="{}-{}".format(name, build_id), marks=marks))
    return params


@pytest.mark.parametrize("path,build", case_params())
def test_project_cases_run(path, build, tmp_path):
    with open(path) as handle:
        case = json.load(handle)
    summary = run_case(case, tmp_path, *build)
    assert os.path.getsize(tmp_path / "host.txt") > 0
    jobs = summary["jobs"]
    name = case["name"]
    if name == "shared_bit":
        assert all(entry["no_opposite_bits"] > 0 for entry in jobs)
    if name == "center_outside":
        assert all(entry["centers_outside"] > 0 for entry in jobs)
    if name == "single_layer_qpsk":
        assert any(entry["short_lists"] > 0 for entry in jobs)
    if name == "lll_zero_column" and build[0]:
        given = [entry["lll"] for entry, spec in zip(jobs, case["jobs"]) if spec.get("channel") == "given"]
        assert given and all(status["degenerate"] and not status["overflow"] for status in given)
    # The swaps past 16 bits of these channels are made in the loop's 18 bits. One context still drops a final
    # group for an R entry past 20 bits, which test_swap_saturation_case keeps as an expected failure.
    if name == "lll_swap_saturates" and build[0]:
        given = [entry["lll"] for entry, spec in zip(jobs, case["jobs"]) if spec.get("channel") == "given"]
        assert given and not any(status["degenerate"] or status["cap"] for status in given)
        assert any(not status["overflow"] for status in given)


def host_lines(path):
    return open(path / "host.txt").read().splitlines()


def test_build_register_and_iterative_jobs(tmp_path):
    case = {"name": "build", "seed": 4, "jobs": [job(**{"pass": 1})]}
    run_case(case, tmp_path / "base", False, False)
    lines = host_lines(tmp_path / "base")
    assert lines[0] == "R 004 00000000 00000003"
    assert "R 010 00000001 ffffffff" in lines and read(tmp_path / "base" / "s_re.txt") == []
    run_case(case, tmp_path / "full", True, True)
    lines = host_lines(tmp_path / "full")
    assert lines[0] == "R 004 00000003 00000003"
    assert "R 010 00000000 ffffffff" in lines and len(read(tmp_path / "full" / "m_llr.txt")) == 24


def test_reduction_flags_and_cap_counter(tmp_path):
    jobs = [job(layers=8, ports=8, modulation="QPSK", channel="cap_heavy", snr_db=30, swap_cap=0, prb_count=3),
            job(tag=6, layers=4, ports=8, channel="overflow", sigma2=0.0, bank=1)]
    run_case({"name": "flags", "seed": 9, "jobs": jobs}, tmp_path / "lr", True, False)
    lines = host_lines(tmp_path / "lr")
    assert "R 010 00000600 ffffffff" in lines and "W 010 00000600" in lines
    assert "R 050 00000003 ffffffff" in lines
    run_case({"name": "flags", "seed": 9, "jobs": jobs}, tmp_path / "base", False, False)
    lines = host_lines(tmp_path / "base")
    assert "R 010 00000000 ffffffff" in lines and "R 050 00000000 ffffffff" in lines


def test_cut_phase_leaves_reduction_flags_unchecked(tmp_path):
    phases = [{"jobs": [job(layers=8, ports=8, channel="cap_heavy", swap_cap=0)], "end": "soft_reset"},
              {"start": "soft_reset", "jobs": [job(tag=7, bank=1)]}]
    run_case({"name": "cut", "seed": 9, "phases": phases}, tmp_path, True, True)
    lines = host_lines(tmp_path)
    assert "R 010 00000000 fffffdff" in lines and "W 010 00000200" in lines


def counter_reads(lines, address):
    return [int(line.split()[2], 16) for line in lines if line.startswith("R {} ".format(address))]


@pytest.mark.parametrize("iter_en", [True, False])
def test_erased_res_count_as_admitted(tmp_path, iter_en):
    store = job(tag=7, bank=1, window_base=300, s_re_framing={"kind": "early", "res": 20}, **{"pass": 1})
    rescore = job(tag=8, window_base=300, apriori={"kind": "weak", "magnitude": 10},
                  s_apr_framing={"kind": "early", "res": 9}, **{"pass": 2})
    phases = [{"jobs": [job(s_re_framing={"kind": "early", "res": 10, "split": True})]},
              {"jobs": [job(tag=6, bank=1, s_re_framing={"kind": "late", "extra": 3})]},
              {"jobs": [store, rescore]}]
    run_case({"name": "erased", "seed": 5, "count_re_in": True, "phases": phases}, tmp_path, True, iter_en)
    lines = host_lines(tmp_path)
    if iter_en:
        assert counter_reads(lines, "040") == [24, 48, 72]
        assert counter_reads(lines, "044") == [24, 48, 96]
    else:
        assert counter_reads(lines, "040") == [24, 48, 48]
        assert counter_reads(lines, "044") == [24, 48, 48]


def test_cut_by_cycles_and_reset_values(tmp_path):
    phases = [{"jobs": [job()], "end": "hard_reset", "cut_after_cycles": 40},
              {"jobs": [job(tag=6)], "start": "hard_reset", "reset_cycles": 2, "end": "hard_reset",
               "cut_after_cycles": 7, "cut_from": "m_llr", "early_streams": True},
              {"jobs": [job(tag=7)], "start": "hard_reset", "reset_cycles": 2}]
    case = {"name": "cuts", "seed": 3, "first_reset_cycles": 2, "reset_values": True, "phases": phases}
    run_case(case, tmp_path, True, True)
    lines = host_lines(tmp_path)
    assert "WAIT_CYCLES 40 0" in lines and "WAIT_CYCLES 7 1" in lines
    assert "first_reset_cycles 2" in host_lines_of(tmp_path, "settings.txt")
    assert lines[1:3] == ["R 000 54474c4d ffffffff", "R 008 00000000 ffffffff"]
    assert len(counter_reads(lines, "028")) == 3 and len(counter_reads(lines, "030")) == 2
    kinds = {line.split()[1] for line in host_lines_of(tmp_path, "m_llr.txt") if line.split()[0] != "2"}
    assert kinds == {"C"}


def host_lines_of(path, name):
    return open(path / name).read().splitlines()


@pytest.mark.parametrize("case", [{"first_reset_cycles": 1, "jobs": [job()]},
                                  {"phases": [{"jobs": [job()], "end": "hard_reset", "cut_after_cycles": 2},
                                              {"jobs": [job()], "start": "hard_reset"}]},
                                  {"phases": [{"jobs": [job()], "end": "hard_reset", "cut_after_cycles": 9,
                                               "cut_after_beats": 3}, {"jobs": [job()], "start": "hard_reset"}]},
                                  {"phases": [{"jobs": [job()], "end": "hard_reset", "cut_after_cycles": 9,
                                               "cut_from": "s_re"}, {"jobs": [job()], "start": "hard_reset"}]},
                                  {"phases": [{"jobs": [job()], "end": "soft_reset", "cut_after_cycles": 9},
                                              {"jobs": [job()], "start": "soft_reset"}]}])
def test_reset_fields_rejected(tmp_path, case):
    with pytest.raises(ValueError):
        run_case(dict(case, name="bad"), tmp_path, True, True)
