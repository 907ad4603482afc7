import glob
import json
import os

import numpy as np
import pytest

from tgl_model import channel
from tgl_model import iter as iter_pass
from tgl_model.constants import FOUR_A2, MAX_LAYERS, QAM64, QAM256, QPSK, bits_per_symbol, dimension_label, \
    parse_modulation
from tgl_model.detector import detect_stacked, prepare_batch, stack_contexts, to_nr_order
from tgl_model.llr import llr
from tgl_model.top import descriptor_valid, job_defaults, run_case

CASE_DIR = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


# INDEPENDENT REFERENCE

def clamp(value, low, high):
    return max(low, min(high, value))


def reference_entry(valid, metric, z, layers, modulation, sigma2, inv_s2, t=None):
    """Window fields of one RE, one candidate and one dimension at a time."""
    levels = 2 << modulation
    scale = clamp((inv_s2 * FOUR_A2[modulation]) >> 14, 0, (1 << 32) - 1)
    corrected = []
    labels = []
    for c in range(len(valid)):
        energy = 0
        bits = [[0] * bits_per_symbol(modulation) for _ in range(layers)]
        for i in range(2 * layers):
            x = int(z[c][i]) if t is None else sum(int(t[i][j]) * int(z[c][j]) for j in range(2 * layers))
            e = clamp(2 * x - 1, -256, 255)
            energy += e * e
            label = dimension_label(clamp(e, 1 - levels, levels - 1), modulation)
            for position, bit in enumerate(label):
                bits[i // 2][2 * position + (i % 2)] = bit
        corrected.append(int(metric[c]) - ((sigma2 * energy) >> 10))
        labels.append([bit for layer in bits for bit in layer])
    best = min(corrected[c] for c in range(len(valid)) if valid[c])
    delta = [clamp(corrected[c] - best, 0, (1 << 24) - 1) if valid[c] else 0 for c in range(len(valid))]
    return labels, delta, scale


def reference_rescore(valid, bits, delta, scale, apriori):
    """Rescored LLRs of one RE in sorted order, with plain integers."""
    count = len(apriori)
    out = []
    for i in range(count):
        best = {0: None, 1: None}
        for c in range(len(valid)):
            if not valid[c]:
                continue
            penalty = min(delta[c] * scale, 1 << 40)
            others = 0
            for j in range(count):
                if j != i:
                    others += apriori[j] if bits[c][j] == 0 else -apriori[j]
            score = (others << 21) - penalty
            bit = bits[c][i]
            if best[bit] is None or score > best[bit]:
                best[bit] = score
        if best[1] is None:
            out.append(127)
        elif best[0] is None:
            out.append(-127)
        else:
            value = (best[0] - best[1] + (1 << 21)) >> 22
            out.append(clamp(value, -127, 127))
    return out


def random_lists(rng, count, k, layers, modulation):
    zmin = -((1 << modulation) - 1)
    zmax = 1 << modulation
    valid = rng.random((count, k)) < 0.8
    valid[:, 0] = True
    metric = rng.integers(0, 1 << 24, size=(count, k))
    metric[rng.random((count, k)) < 0.3] = rng.integers(0, 2000)
    z = np.zeros((count, k, 16), dtype=np.int64)
    z[:, :, :2 * layers] = rng.integers(zmin, zmax + 1, size=(count, k, 2 * layers))
    return valid, metric, z


# RESCORING AGAINST THE REFERENCE

@pytest.mark.parametrize("modulation", [0, 1, 2, 3])
def test_rescore_matches_reference(modulation):
    rng = np.random.default_rng(40 + modulation)
    for layers in (1, 3, 8):
        k = int(rng.integers(1, 9))
        count = 40
        valid, metric, z = random_lists(rng, count, k, layers, modulation)
        sigma2 = rng.integers(0, 1 << 16, size=count)
        inv_s2 = rng.integers(0, 1 << 24, size=count)
        inv_s2[:4] = (1 << 24) - 1
        t = np.zeros((count, 16, 16), dtype=np.int64)
        t[:, :2 * layers, :2 * layers] = rng.integers(-3, 4, size=(count, 2 * layers, 2 * layers))
        t[:count // 2] = np.eye(16, dtype=np.int64)
        fields = iter_pass.list_entries(valid, metric, z, layers, modulation, sigma2, inv_s2, t)
        width = layers * bits_per_symbol(modulation)
        apriori = rng.integers(-128, 128, size=(count, width))
        apriori[:5] = 0
        apriori[5:10] = rng.choice([-128, 127], size=(5, width))
        soft = iter_pass.rescore_lists(fields["valid"], fields["bits"], fields["delta"], fields["scale"], apriori)
        for n in range(count):
            labels, delta, scale = reference_entry(valid[n], metric[n], z[n], layers, modulation, int(sigma2[n]),
                                                   int(inv_s2[n]), t[n])
            assert fields["bits"][n].tolist() == [labels[c] if valid[n][c] else [0] * width for c in range(k)]
            assert fields["delta"][n].tolist() == delta
            assert int(fields["scale"][n]) == scale
            want = reference_rescore(valid[n].tolist(), labels, delta, scale, apriori[n].tolist())
            assert soft[n].tolist() == want, (layers, k, n)


def test_rescore_reaches_every_branch():
    rng = np.random.default_rng(7)
    valid, metric, z = random_lists(rng, 200, 8, 2, QAM64)
    metric[::3, 5] = (1 << 24) - 1
    fields = iter_pass.list_entries(valid, metric, z, 2, QAM64, (1 << 16) - 1, (1 << 24) - 1)
    soft = iter_pass.rescore_lists(fields["valid"], fields["bits"], fields["delta"], fields["scale"],
                                   rng.integers(-128, 128, size=(200, 12)))
    assert (soft == 127).any() and (soft == -127).any() and (np.abs(soft) < 127).any()
    assert (fields["delta"] == (1 << 24) - 1).any()


# ZERO A PRIORI GIVES THE FIRST PASS

def detected_lists(rng, count, layers, ports, modulation, k, sigma2, lr):
    h = channel.rayleigh(rng, ports, layers, count=count)
    bits = channel.random_bits(rng, (count, layers), modulation)
    y = np.stack([channel.receive(rng, h[n], bits[n:n + 1], modulation, max(sigma2, 1) / 16384.0)[0]
                  for n in range(count)])
    channels = [channel.pad_channel(*channel.quantize(h[n])) for n in range(count)]
    contexts = prepare_batch(channels, [sigma2] * count, layers, ports, modulation, lr)
    fields = stack_contexts(contexts, np.arange(count))
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    _, found = detect_stacked(fields, y_re, y_im, layers, ports, modulation, k)
    return contexts, fields, found["valid"], found["metric"], found["z"]


@pytest.mark.parametrize("lr", [False, True])
@pytest.mark.parametrize("sigma2", [0, 1, 300, 3000, 40000])
def test_zero_apriori_equals_first_pass(sigma2, lr):
    rng = np.random.default_rng(sigma2 + 11)
    clamped = 0
    for layers, ports, modulation, k in ((1, 1, QPSK, 1), (2, 4, 1, 4), (4, 8, QAM64, 8), (8, 16, QAM256, 8),
                                         (8, 8, QAM64, 3)):
        count = 30
        contexts, stacked, valid, metric, z = detected_lists(rng, count, layers, ports, modulation, k, sigma2, lr)
        inv_s2 = stacked["inv_s2"]
        first = llr(valid, metric, z, layers, modulation, sigma2, inv_s2, t=stacked["t"])
        fields = iter_pass.list_entries(valid, metric, z, layers, modulation, sigma2, inv_s2, stacked["t"])
        perm = [ctx["perm"] for ctx in contexts]
        entries = iter_pass.make_entries(fields, layers, modulation, k, perm)
        width = layers * bits_per_symbol(modulation)
        soft, erased, marked = iter_pass.rescore(entries, [np.zeros(width, dtype=np.int64)] * count, layers,
                                                 modulation)
        assert not erased.any() and not marked.any()
        for n in range(count):
            want = to_nr_order(first[n:n + 1], perm[n], layers)[0]
            assert soft[n].tolist() == want.tolist()
            clamped += int((np.abs(want) == 127).sum())
    assert clamped > 0
    if lr:
        assert not all(np.array_equal(ctx["t"], np.eye(16)) for ctx in contexts)


def test_zero_apriori_at_the_penalty_cut():
    rng = np.random.default_rng(3)
    valid, metric, z = random_lists(rng, 300, 8, 4, QAM64)
    first = llr(valid, metric, z, 4, QAM64, 0, (1 << 24) - 1)
    fields = iter_pass.list_entries(valid, metric, z, 4, QAM64, 0, (1 << 24) - 1)
    assert (np.minimum(fields["delta"] * fields["scale"][:, None], 1 << 41) > (1 << 40)).any()
    soft = iter_pass.rescore_lists(fields["valid"], fields["bits"], fields["delta"], fields["scale"],
                                   np.zeros((300, 24), dtype=np.int64))
    assert soft.tolist() == first[:, :4, :].reshape(300, -1).tolist()


# WINDOW

def test_window_wraps_forgets_and_clears():
    window = iter_pass.Window()
    assert window.read(0, 2048) == [None] * 2048
    entries = [{"tag": n} for n in range(20)]
    window.write(2040, entries, "first")
    assert window.read(2040, 8) == entries[:8]
    assert window.read(0, 12) == entries[8:]
    assert window.read(2044, 10) == entries[4:14]
    assert window.writers(2047, 2) == ["first", "first"]
    window.write(5, [{"tag": 99}])
    assert window.read(2047, 10)[6] == {"tag": 99}
    window.forget(2046, 4)
    assert window.read(2045, 5) == [entries[5]] + [iter_pass.UNKNOWN] * 4
    assert window.read(2, 1) == [entries[10]]
    window.clear()
    assert window.read(2040, 20) == [None] * 20 and window.writers(2040, 20) == [None] * 20
    assert iter_pass.ranges_overlap(2040, 20, 0, 1) and iter_pass.ranges_overlap(2047, 1, 0, 2048)
    assert not iter_pass.ranges_overlap(2040, 8, 0, 2040)


def test_entries_that_are_not_rescored():
    rng = np.random.default_rng(9)
    valid, metric, z = random_lists(rng, 5, 4, 2, 1)
    fields = iter_pass.list_entries(valid, metric, z, 2, 1, 100, 5000)
    entries = iter_pass.make_entries(fields, 2, 1, 4, list(range(8)), erased=[False, True, False, False, False],
                                     marked=[False, False, False, True, False])
    entries.append(None)
    other = iter_pass.make_entries(fields, 2, QPSK, 4, list(range(8)))
    entries.append(other[0])
    other = iter_pass.make_entries(fields, 3, 1, 4, list(range(8)))
    entries.append(other[0])
    apriori = ([np.ones(8, dtype=np.int64) * 20, np.ones(8, dtype=np.int64), None,
                rng.integers(-40, 40, size=8), np.zeros(8, dtype=np.int64)] + [np.ones(8, dtype=np.int64) * 5] * 3)
    soft, erased, marked = iter_pass.rescore(entries, apriori, 2, 1)
    assert erased.tolist() == [False, True, True, False, False, True, True, True]
    assert marked.tolist() == [False, False, False, True, False, False, False, False]
    for n in (1, 2, 5, 6, 7):
        assert soft[n].tolist() == [0] * 8
    for n in (0, 3, 4):
        labels, delta, scale = reference_entry(valid[n], metric[n], z[n], 2, 1, 100, 5000)
        assert soft[n].tolist() == reference_rescore(valid[n].tolist(), labels, delta, scale, apriori[n].tolist())
    with pytest.raises(ValueError):
        iter_pass.rescore([iter_pass.UNKNOWN], [None], 2, 1)


def test_entries_of_different_k_in_one_rescore():
    rng = np.random.default_rng(21)
    layers, modulation = 3, QAM64
    width = layers * bits_per_symbol(modulation)
    entries, want = [], []
    for k in (1, 8, 3, 5):
        valid, metric, z = random_lists(rng, 2, k, layers, modulation)
        fields = iter_pass.list_entries(valid, metric, z, layers, modulation, 300, 70000)
        for n, entry in enumerate(iter_pass.make_entries(fields, layers, modulation, k, list(range(8)))):
            apriori = rng.integers(-128, 128, size=width)
            labels, delta, scale = reference_entry(valid[n], metric[n], z[n], layers, modulation, 300, 70000)
            entries.append((entry, apriori))
            want.append(reference_rescore(valid[n].tolist(), labels, delta, scale, apriori.tolist()))
    soft, erased, marked = iter_pass.rescore([entry for entry, _ in entries], [a for _, a in entries], layers,
                                             modulation)
    assert not erased.any() and not marked.any()
    assert [values.tolist() for values in soft] == want


def test_permutation_maps_apriori_and_output():
    rng = np.random.default_rng(12)
    layers, modulation = 3, QPSK
    valid, metric, z = random_lists(rng, 1, 6, layers, modulation)
    fields = iter_pass.list_entries(valid, metric, z, layers, modulation, 50, 9000)
    perm = [2, 0, 1, 3, 4, 5, 6, 7]
    entry = iter_pass.make_entries(fields, layers, modulation, 6, perm)
    apriori_nr = rng.integers(-60, 60, size=6)
    soft, _, _ = iter_pass.rescore(entry, [apriori_nr], layers, modulation)
    apriori_sorted = [apriori_nr[2 * perm[k] + b] for k in range(layers) for b in range(2)]
    labels, delta, scale = reference_entry(valid[0], metric[0], z[0], layers, modulation, 50, 9000)
    want_sorted = reference_rescore(valid[0].tolist(), labels, delta, scale, apriori_sorted)
    want_nr = [0] * 6
    for k in range(layers):
        want_nr[2 * perm[k]:2 * perm[k] + 2] = want_sorted[2 * k:2 * k + 2]
    assert soft[0].tolist() == want_nr


# A PRIORI LLRS

def test_apriori_kinds():
    rng = np.random.default_rng(1)
    bits = rng.integers(0, 2, size=(400, 24))
    sign = 1 - 2 * bits
    assert (iter_pass.apriori_values(rng, bits, {"kind": "zero"}) == 0).all()
    strong = iter_pass.apriori_values(rng, bits, {"kind": "strong", "magnitude": 128})
    assert (strong * sign > 0).all() and strong.min() == -128 and strong.max() == 127
    wrong = iter_pass.apriori_values(rng, bits, {"kind": "strong_wrong", "wrong_share": 0.25})
    share = (wrong * sign < 0).mean()
    assert 0.2 < share < 0.3
    weak = iter_pass.apriori_values(rng, bits, {"kind": "weak", "magnitude": 6})
    assert np.abs(weak).max() <= 6 and np.abs(weak).min() >= 3
    with pytest.raises(ValueError):
        iter_pass.apriori_values(rng, bits, {"kind": "weak", "strength": 3})


# CASES

def read(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def job_beats(m_llr, tag):
    return [line for line in m_llr if int(line[5], 16) & 0xFF == tag]


ITER_CASES = sorted(glob.glob(os.path.join(CASE_DIR, "iter_*.json")))


@pytest.mark.parametrize("path", ITER_CASES, ids=[os.path.basename(p) for p in ITER_CASES])
def test_iter_cases_run(path, tmp_path):
    with open(path) as handle:
        case = json.load(handle)
    summary = run_case(case, tmp_path)
    m_llr = read(tmp_path / "m_llr.txt")
    decoder = read(tmp_path / "decoder.txt")
    s_apr = read(tmp_path / "s_apr.txt")
    rescores = [job for job in summary["jobs"] if job.get("rescore")]
    assert rescores
    assert sum(int(line[5]) for line in decoder if line[0] == "job") == len(s_apr)
    name = case["name"]
    if name in ("iter_dr7", "iter_truncated_store"):
        jobs = case.get("jobs") or [job for phase in case["phases"] for job in phase["jobs"]]
        for index, job in enumerate(jobs):
            if job.get("pass") != 2:
                continue
            store = [other for other in jobs[:index] if other.get("pass") == 1
                     and other["window_base"] == job["window_base"]][-1]
            first = job_beats(m_llr, store["tag"])
            second = job_beats(m_llr, job["tag"])
            if name == "iter_dr7":
                assert [line[2:5] for line in first] == [line[2:5] for line in second]
            else:
                assert [line[5][0] for line in first[:-1]] == [line[5][0] for line in second[:-1]]
                erased = [line for line in second if line[5][0] == "1"]
                assert all(int(line[2], 16) == 0 for line in erased[:-1])
                assert bool(erased) == bool(store.get("s_re_framing"))
    if name == "iter_dr4":
        assert all(job["permuted_res"] > 0 for job in rescores)
    if name == "iter_dr8":
        assert any(int(line[4]) >= 0 for line in decoder if line[0] == "job")
    if name == "iter_apr_early_last":
        assert any(job["erased"] > 0 for job in rescores)
    if name == "iter_store_rescore":
        kinds = {job["apriori_kind"] for job in rescores}
        assert kinds >= {"zero", "weak", "strong", "strong_wrong"}
    if name == "iter_ch_error":
        check_ch_error(case, m_llr)
    if name == "iter_unwritten":
        check_unwritten(case, m_llr, summary)
    if name == "iter_window_wrap":
        check_window_wrap(case, m_llr, summary)


def case_jobs(case):
    return case.get("jobs") or [job for phase in case["phases"] for job in phase["jobs"]]


def re_beats(lines, layers, modulation):
    """Beats of a job grouped per RE."""
    per_re = 1 if layers * bits_per_symbol(parse_modulation(modulation)) <= 32 else 2
    return [lines[n:n + per_re] for n in range(0, len(lines), per_re)]


def flagged(beats):
    return [line[5][0] == "1" for line in beats]


def check_ch_error(case, m_llr):
    jobs = {job["tag"]: job for job in case_jobs(case)}
    for store_tag, rescore_tag in ((1, 17), (2, 18)):
        store = jobs[store_tag]
        bad_prb = store["s_ch_framing"][0]["prb_index"]
        prb_of = [p for _ in range(store["symbols"]) for p in range(store["prb_count"]) for _ in range(12)]
        first = re_beats(job_beats(m_llr, store_tag), store["layers"], store["modulation"])
        second = re_beats(job_beats(m_llr, rescore_tag), store["layers"], store["modulation"])
        assert len(first) == len(second) == len(prb_of)
        for n, p in enumerate(prb_of):
            last = n == len(prb_of) - 1
            # The store job had a framing error, so its last beat carries tuser[8] whatever its RE.
            want = [p == bad_prb or (last and b == len(first[n]) - 1) for b in range(len(first[n]))]
            assert flagged(first[n]) == want
            assert flagged(second[n]) == [p == bad_prb] * len(second[n])
        marked = [beats for n, beats in enumerate(second) if prb_of[n] == bad_prb]
        assert any(int(line[2], 16) != 0 for beats in marked for line in beats)


def check_unwritten(case, m_llr, summary):
    not_rescored = {job["tag"]: job["not_rescored"] for job in summary["jobs"] if job.get("rescore")}
    expected_zero = {16: range(12), 17: range(24), 18: range(24), 19: range(12, 24), 20: (), 21: range(24),
                     22: list(range(6)) + list(range(18, 24))}
    for phase, item in enumerate(case["phases"]):
        for job in item["jobs"]:
            if job.get("pass") != 2:
                continue
            zero = set(expected_zero[job["tag"]])
            lines = [line for line in job_beats(m_llr, job["tag"]) if int(line[0]) == phase]
            assert not_rescored[job["tag"]] == len(zero)
            for n, beats in enumerate(re_beats(lines, job["layers"], job["modulation"])):
                assert flagged(beats) == [n in zero] * len(beats)
                if n in zero:
                    assert all(int(line[2], 16) == 0 for line in beats)
                else:
                    assert any(int(line[2], 16) != 0 for line in beats)


def check_window_wrap(case, m_llr, summary):
    jobs = case_jobs(case)
    assert any(job.get("pass") == 1 and job["window_base"] + job["prb_count"] * 12 * job["symbols"] > 2048
               for job in jobs)
    assert any(job.get("rejected") == "DESC_INVALID" for job in summary["jobs"])
    assert all(line[5][0] == "0" for line in m_llr)


def test_apr_hold_in_res(tmp_path):
    store = {"tag": 1, "prb_count": 1, "layers": 2, "ports": 2, "modulation": "QPSK", "k": 2, "pass": 1,
             "window_base": 0}
    rescore = dict(store, tag=2)
    rescore["pass"] = 2
    later = {"tag": 3, "first_prb": 4, "prb_count": 2, "layers": 1, "ports": 1, "bank": 1}
    case = {"name": "hold", "seed": 1, "jobs": [store, dict(rescore, apr_hold_res=24), later]}
    run_case(case, tmp_path)
    jobs = [line for line in read(tmp_path / "decoder.txt") if line[0] == "job"]
    assert [int(line[4]) for line in jobs] == [24 + 2 * 24 - 1]
    case["jobs"][1]["apr_hold_res"] = 25
    with pytest.raises(ValueError):
        run_case(case, tmp_path)
    case["jobs"][1]["apr_hold_until"] = 3
    case["jobs"][1]["apr_hold_res"] = 4
    with pytest.raises(ValueError):
        run_case(case, tmp_path)


def test_rescore_after_a_cut_is_refused(tmp_path):
    store = {"tag": 1, "prb_count": 1, "layers": 2, "ports": 2, "modulation": "QPSK", "k": 2, "pass": 1,
             "window_base": 0}
    rescore = dict(store, tag=2, bank=1)
    rescore["pass"] = 2
    case = {"name": "cut", "seed": 1, "phases": [{"jobs": [store], "end": "soft_reset"}, {"jobs": [rescore]}]}
    with pytest.raises(ValueError):
        run_case(case, tmp_path)
    case["phases"][1]["start"] = "soft_reset"
    run_case(case, tmp_path)
    lines = read(tmp_path / "m_llr.txt")
    assert [line[5] for line in lines if line[0] == "1"] == ["102"] * 12
    assert all(int(line[2], 16) == 0 for line in lines if line[0] == "1")


@pytest.mark.parametrize("base", [0, 2040, 2047])
def test_window_descriptor_validation(base):
    job = job_defaults({"pass": 1, "window_base": base, "prb_count": 170})
    assert descriptor_valid(job)
    for prb_count, symbols in ((171, 1), (57, 3), (13, 14)):
        job.update({"prb_count": prb_count, "symbols": symbols})
        for pass_type in (1, 2):
            job["pass"] = pass_type
            assert not descriptor_valid(job)
            job["pass"] = 0
            assert descriptor_valid(job)
    job.update({"pass": 2, "prb_count": 85, "symbols": 2})
    assert descriptor_valid(job) and not descriptor_valid(job, iter_en=False)


def test_apr_framing_in_the_model(tmp_path):
    store = {"tag": 1, "prb_count": 1, "symbols": 2, "layers": 8, "ports": 8, "modulation": "64QAM", "k": 4,
             "pass": 1, "window_base": 30, "snr_db": 12}
    early = dict(store, tag=2)
    early.update({"pass": 2, "apriori": {"kind": "strong"}, "s_apr_framing": {"kind": "early", "res": 5,
                                                                               "split": True}})
    late = dict(early, tag=3, s_apr_framing={"kind": "late", "extra": 3})
    run_case({"name": "apr", "seed": 2, "jobs": [store, early, late]}, tmp_path)
    s_apr = read(tmp_path / "s_apr.txt")
    m_llr = read(tmp_path / "m_llr.txt")
    assert len(s_apr) == 2 * 5 + 1 + 2 * 24 + 3
    assert [int(line[2]) for line in s_apr].count(1) == 2
    assert [line[3] for line in s_apr[:2]] == ["ffffffff", "0000ffff"]
    early_beats = job_beats(m_llr, 2)
    assert all(line[5] == "002" for line in early_beats[:10])
    assert all(line[5] == "102" and int(line[2], 16) == 0 for line in early_beats[10:])
    late_beats = job_beats(m_llr, 3)
    assert [line[5] for line in late_beats] == ["003"] * 47 + ["103"]
    host = open(tmp_path / "host.txt").read()
    assert "R 010 00000180 ffffffff" in host


# PENALTY RANGE

def test_wide_penalty_reach(tmp_path):
    """Every modulation reaches D of 1,024 and more below the cut, and one job straddles the cut."""
    with open(os.path.join(CASE_DIR, "iter_wide_penalty.json")) as handle:
        case = json.load(handle)
    summary = run_case(case, tmp_path)
    modulation = {job["tag"]: parse_modulation(job["modulation"]) for job in case["jobs"]}
    rescores = [job for job in summary["jobs"] if job.get("rescore")]
    widest = {}
    for job in rescores:
        key = modulation[job["tag"]]
        widest[key] = max(widest.get(key, 0), job["delta_max_uncut"])
        assert job["product_max_uncut"] < iter_pass.PENALTY_CUT
    assert widest[QPSK] >= 1 << 13
    assert all(widest[key] >= 1 << 15 for key in widest if key != QPSK)
    assert len(widest) == 4
    assert max(job["product_max_uncut"] for job in rescores) >= 1 << 39
    assert any(job["cut"] > 0 and job["delta_max_uncut"] >= 1 << 18 for job in rescores)
    assert summary["reach"]["delta_max_uncut"] >= 1 << 19


def test_reach_fails_below_its_range(tmp_path):
    with open(os.path.join(CASE_DIR, "iter_wide_penalty.json")) as handle:
        case = json.load(handle)
    case["reach"]["lr"]["delta_max_uncut"] = 1 << 24
    case["jobs"] = case["jobs"][:2]
    with pytest.raises(ValueError, match="delta_max_uncut"):
        run_case(case, tmp_path)
