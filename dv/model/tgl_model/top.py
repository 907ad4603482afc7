import argparse
import json
import os
import sys

import numpy as np

from . import channel
from . import iter as iter_pass
from . import lll
from .constants import OMEGA, bits_per_symbol, levels_per_dim, parse_modulation
from .context import bounds
from .detector import detect_stacked, prepare_batch, stack_contexts, to_nr_order
from .fixed import rnd
from .llr import back_transform, candidate_bits
from .pack import complex_word, hex_word, pack_words
from .readback import Plan as ReadbackPlan

# REGISTER MAP
ADDR = {"ID": 0x000, "BUILD": 0x004, "CTRL": 0x008, "STATUS": 0x00C, "ERROR": 0x010, "EVENT": 0x014,
        "IRQ_ERR_EN": 0x018, "IRQ_EVT_EN": 0x01C, "JOB_PRB": 0x020, "JOB_CFG": 0x024, "JOB_LLL": 0x028,
        "JOB_WIN": 0x02C, "JOB_TAG": 0x030, "JOB_PUSH": 0x034, "JOB_LAST": 0x038, "CNT_RE_IN": 0x040,
        "CNT_RE_OUT": 0x044, "CNT_MATRIX": 0x048, "CNT_JOB_DONE": 0x04C, "CNT_LLL_CAP": 0x050,
        "CTX_ADDR": 0x060, "CTX_DATA": 0x064, "CTX_STATE": 0x068}
ID_VALUE = 0x54474C4D
ERROR_BITS = {"DESC_INVALID": 0, "TABLE_FULL": 1, "PUSH_BLOCKED": 2, "RE_EARLY_LAST": 3, "RE_LATE_LAST": 4,
              "CH_EARLY_LAST": 5, "CH_LATE_LAST": 6, "APR_EARLY_LAST": 7, "APR_LATE_LAST": 8, "LLL_CAP": 9,
              "LLL_OVERFLOW": 10, "LLL_DEGENERATE": 11}
LLL_ERRORS = (1 << ERROR_BITS["LLL_CAP"]) | (1 << ERROR_BITS["LLL_OVERFLOW"]) | (1 << ERROR_BITS["LLL_DEGENERATE"])
NUM_PRB = 273
SEARCH_KEYS = ("sic_outside", "sic_outside_moved", "shared_bits_list", "quantized")
BEAT_BYTES = 32


# JOB DESCRIPTOR

JOB_KEYS = {"tag", "first_prb", "prb_count", "symbols", "layers", "ports", "modulation", "k", "bank", "pass",
            "swap_cap", "window_base", "snr_db", "sigma2", "channel", "gain", "sigma2_spread", "sample_gain",
            "s_re_framing", "s_ch_framing", "samples", "apriori", "apr_hold_until", "apr_hold_res", "s_apr_framing",
            "matrix", "matrices"}
CASE_KEYS = {"name", "seed", "jobs", "phases", "sink", "s_re_gap_percent", "s_ch_gap_percent", "measure",
             "decoder", "reach", "count_re_in", "overlaps", "steady", "first_reset_cycles", "reset_values",
             "sweep"}
PHASE_KEYS = {"jobs", "start", "end", "cut_after_beats", "cut_after_cycles", "cut_from", "reset_cycles",
              "cut_in_prep", "stall_inputs", "early_streams", "readback", "push_first"}
STREAM_BITS = {"s_ch": 1, "s_re": 2, "s_apr": 4}
CUT_FROM = ("s_ch", "m_llr")  # the first beat of the phase that a cut by cycles counts from
EARLY_RESET_TAG = 0xA5  # JOB_TAG that the testbench writes through an early hard reset
SHADOW_RESET = {"JOB_PRB": 0, "JOB_CFG": 0, "JOB_LLL": 16, "JOB_WIN": 0, "JOB_TAG": 0}
RESET_VALUES = [("ID", ID_VALUE), ("CTRL", 0), ("STATUS", 0x4), ("ERROR", 0), ("EVENT", 0), ("IRQ_ERR_EN", 0),
                ("IRQ_EVT_EN", 0), ("JOB_PRB", 0), ("JOB_CFG", 0), ("JOB_LLL", 16), ("JOB_WIN", 0), ("JOB_TAG", 0),
                ("JOB_PUSH", 0), ("JOB_LAST", 0), ("CNT_RE_IN", 0), ("CNT_RE_OUT", 0), ("CNT_MATRIX", 0),
                ("CNT_JOB_DONE", 0), ("CNT_LLL_CAP", 0), ("CTX_ADDR", 0)]


def job_defaults(job):
    unknown = set(job) - JOB_KEYS
    if unknown:
        raise ValueError("unknown job keys: {}".format(", ".join(sorted(unknown))))
    out = {"tag": 0, "first_prb": 0, "prb_count": 1, "symbols": 1, "layers": 1, "ports": 1,
           "modulation": "QPSK", "k": 1, "bank": 0, "pass": 0, "swap_cap": 16, "window_base": 0,
           "snr_db": 20.0, "channel": "rayleigh", "gain": 1.0}
    out.update(job)
    out["modulation"] = parse_modulation(out["modulation"])
    return out


def descriptor_valid(job, iter_en=True):
    res = job["prb_count"] * 12 * job["symbols"]
    checks = [job["prb_count"] != 0, job["first_prb"] + job["prb_count"] <= NUM_PRB,
              1 <= job["symbols"] <= 14, 1 <= job["layers"] <= 8, 1 <= job["ports"] <= 16,
              job["layers"] <= job["ports"], 1 <= job["k"] <= 8, job["pass"] in ((0, 1, 2) if iter_en else (0,))]
    if job["pass"] in (1, 2):
        checks.append(res <= iter_pass.WINDOW_RES)
    return all(checks)


def descriptor_writes(job):
    prb = (job["first_prb"] & 0x1FF) | ((job["prb_count"] & 0x1FF) << 16)
    cfg = ((job["layers"] & 0xF) | ((job["ports"] & 0x1F) << 4) | ((job["modulation"] & 3) << 12)
           | ((job["k"] & 0xF) << 16) | ((job["pass"] & 3) << 20) | ((job["bank"] & 1) << 24)
           | ((job["symbols"] & 0xF) << 28))
    return [("JOB_PRB", prb), ("JOB_CFG", cfg), ("JOB_LLL", job["swap_cap"] & 0xFF),
            ("JOB_WIN", job["window_base"] & 0x7FF), ("JOB_TAG", job["tag"] & 0xFF), ("JOB_PUSH", 1)]


# CHANNELS AND SAMPLES

def draw_channels(rng, job):
    """Float channels (PRBs, ports, layers) and the float noise variance of a job."""
    count, ports, layers = job["prb_count"], job["ports"], job["layers"]
    h = channel.rayleigh(rng, ports, layers, count=count, gain=job["gain"])
    kind = job["channel"]
    if kind == "equal_columns" and layers >= 2:
        h[:, :, 1] = h[:, :, 0]
    elif kind == "cap_heavy":
        h = np.stack([channel.cap_heavy(rng, ports, layers) for _ in range(count)])
    elif kind == "overflow":
        h = np.stack([channel.overflow_channel(rng, ports, layers) for _ in range(count)])
    elif kind == "identity":
        h[:] = 0
        for j in range(layers):
            h[:, j, j] = job["gain"]
    elif kind == "given":
        # The same matrix for every PRB, or the matrices in turn, one [I, Q] pair per port and layer.
        matrices = job["matrices"] if "matrices" in job else [job["matrix"]]
        for p, matrix in enumerate(matrices):
            given = np.array([[complex(*entry) for entry in row] for row in matrix])
            if given.shape != (ports, layers):
                raise ValueError("matrix is {} by {}, the job has {} ports and {} layers".format(
                    *given.shape, ports, layers))
            h[p::len(matrices)] = given
    if "sigma2" in job:
        sigma2 = float(job["sigma2"])
    else:
        sigma2 = float(job["gain"] ** 2 * 10 ** (-job["snr_db"] / 10.0))
    return h, sigma2


def junk(rng, shape):
    return rng.integers(-32768, 32768, size=shape, dtype=np.int64)


class Stream:
    def __init__(self, rng, gap_percent=0, max_gap=4):
        self.rng = rng
        self.gap_percent = gap_percent
        self.max_gap = max_gap
        self.lines = []

    def beat(self, phase, last, data):
        gap = 0
        if self.gap_percent and self.rng.random() * 100 < self.gap_percent:
            gap = int(self.rng.integers(1, self.max_gap + 1))
        self.lines.append("{} {} {} {}".format(phase, gap, int(bool(last)), hex_word(data, 256)))


def matrix_beats(stream, phase, rng, sigma2_code, h_re, h_im, ports, layers, framing):
    """Beats of one matrix, returns the number of port rows the block receives."""
    header = (sigma2_code & 0xFFFF) | (int(rng.integers(0, 1 << 62)) << 16)
    rows_re = junk(rng, (16, 8))
    rows_im = junk(rng, (16, 8))
    rows_re[:ports, :layers] = h_re[:ports, :layers]
    rows_im[:ports, :layers] = h_im[:ports, :layers]
    beats = [header] + [pack_words([complex_word(rows_re[k][j], rows_im[k][j]) for j in range(8)], 32)
                        for k in range(16)]

    kind = framing.get("kind") if framing else None
    if kind == "early":
        count = framing["beats"]
        for index in range(count):
            stream.beat(phase, index == count - 1, beats[index])
        return max(count - 1, 0)
    for index, data in enumerate(beats):
        stream.beat(phase, index == 16 and kind != "late", data)
    if kind == "late":
        extra = framing.get("extra", 2)
        for index in range(extra):
            stream.beat(phase, index == extra - 1, int(rng.integers(0, 1 << 62)) << 100)
    return 16


# ONE JOB

def run_job(rng, job, phase, s_ch, s_re, lr=True, search_stats=False):
    """Stimulus beats of a job and its expected output REs.

    With search_stats the job also counts the corners that its search and LLRs reach (see search_figures).
    """
    layers, ports, modulation = job["layers"], job["ports"], job["modulation"]
    h, sigma2 = draw_channels(rng, job)
    sigma2_code = channel.quantize_sigma2(sigma2)
    sigma2_codes = [sigma2_code] * job["prb_count"]
    if job.get("sigma2_spread"):
        sigma2_codes = [channel.quantize_sigma2(sigma2 * 10 ** rng.uniform(-1, 1)) for _ in sigma2_codes]
    channels = [channel.pad_channel(*channel.quantize(h[p])) for p in range(job["prb_count"])]

    # s_ch
    ch_framing = {item["prb_index"]: item for item in job.get("s_ch_framing", [])}
    ch_error = set()
    used = []
    for p, (h_re, h_im) in enumerate(channels):
        framing = ch_framing.get(p)
        received = matrix_beats(s_ch, phase, rng, sigma2_codes[p], h_re, h_im, ports, layers, framing)
        if framing:
            ch_error.add(p)
        h_re = h_re.copy()
        h_im = h_im.copy()
        h_re[received:, :] = 0
        h_im[received:, :] = 0
        used.append((h_re, h_im))
    contexts = prepare_batch(used, sigma2_codes, layers, ports, modulation, lr, job["swap_cap"])

    # REs in stream order
    res = job["prb_count"] * 12 * job["symbols"]
    order = [(symbol, p, sc) for symbol in range(job["symbols"]) for p in range(job["prb_count"])
             for sc in range(12)]
    prb_of = np.array([p for _, p, _ in order])
    bits = channel.random_bits(rng, (res, layers), modulation)
    y = np.zeros((res, ports), dtype=complex)
    for p in range(job["prb_count"]):
        mask = prb_of == p
        y[mask] = channel.receive(rng, h[p], bits[mask], modulation, sigma2_codes[p] / 16384.0)
    if job.get("sample_gain"):
        y = y * job["sample_gain"]
    # Fixed samples replace the received ones, port by port and RE after RE, for directed cases.
    if job.get("samples"):
        fixed = [complex(re_part, im_part) for re_part, im_part in job["samples"]]
        for index in range(res):
            for port in range(ports):
                y[index, port] = fixed[(index * ports + port) % len(fixed)]
    y_re, y_im = channel.quantize(y)
    full_re = junk(rng, (res, 16))
    full_im = junk(rng, (res, 16))
    full_re[:, :ports] = y_re
    full_im[:, :ports] = y_im

    # s_re
    framing = job.get("s_re_framing")
    erased = np.zeros(res, dtype=bool)
    re_error = False
    sent = res
    if framing and framing["kind"] == "early":
        sent = framing["res"]
        erased[sent:] = True
        re_error = True

    def halves(n):
        first = pack_words([complex_word(full_re[n][k], full_im[n][k]) for k in range(8)], 32)
        second = pack_words([complex_word(full_re[n][k], full_im[n][k]) for k in range(8, 16)], 32)
        return first, second

    early = bool(framing) and framing["kind"] == "early"
    split = early and framing.get("split", False)
    for n in range(sent):
        first, second = halves(n)
        s_re.beat(phase, False, first)
        s_re.beat(phase, (n == res - 1 and not framing) or (early and not split and n == sent - 1), second)
    if split:
        s_re.beat(phase, True, halves(sent)[0])
    if framing and framing["kind"] == "late":
        re_error = True
        extra = framing.get("extra", 2)
        for index in range(extra):
            s_re.beat(phase, index == extra - 1, int(rng.integers(0, 1 << 62)) << 64)

    # detection, vectorized over the job
    stacked = stack_contexts(contexts, prb_of)
    trace = [] if search_stats else None
    soft, found = detect_stacked(stacked, full_re, full_im, layers, ports, modulation, job["k"], erased, trace)
    centers, valid, metric, z = found["centers"], found["valid"], found["metric"], found["z"]
    sigma2_re, inv_s2_re, t_re = stacked["sigma2"], stacked["inv_s2"], stacked["t"]
    zmin, zmax = bounds(modulation)
    nr_order = np.zeros((res, layers * bits_per_symbol(modulation)), dtype=np.int64)
    for p in range(job["prb_count"]):
        mask = prb_of == p
        nr_order[mask] = to_nr_order(soft[mask], contexts[p]["perm"], layers)

    # A context whose final size reduction dropped a group is marked in error as for a framing error of its
    # matrix, and the job's last beat then carries the flag as well.
    marked = ch_error | {p for p, ctx in enumerate(contexts) if lll.marks_error(ctx["reduced"])}
    flags = erased | np.isin(prb_of, sorted(marked))
    entries = None
    if job["pass"] == 1:
        perm_re = np.array([contexts[p]["perm"] for p in prb_of], dtype=np.int64)
        fields = iter_pass.list_entries(valid, metric, z, layers, modulation, sigma2_re, inv_s2_re, t_re)
        entries = iter_pass.make_entries(fields, layers, modulation, job["k"], perm_re, erased,
                                         bits.reshape(res, -1), flags & ~erased)

    job_error = re_error or bool(marked)
    errors = set()
    if framing:
        errors.add("RE_EARLY_LAST" if framing["kind"] == "early" else "RE_LATE_LAST")
    for item in job.get("s_ch_framing", []):
        errors.add("CH_EARLY_LAST" if item["kind"] == "early" else "CH_LATE_LAST")
    status = [ctx["reduced"] for ctx in contexts]
    for flag, name in (("cap_reached", "LLL_CAP"), ("overflow", "LLL_OVERFLOW"), ("degenerate", "LLL_DEGENERATE")):
        if any(item[flag] for item in status):
            errors.add(name)

    stats = {"no_opposite": int(_no_opposite(valid, z, layers, modulation, t_re)),
             "centers_outside": int((centers[:, :2 * layers] < (int(zmin[0]) << 8) - 128).sum()
                                    + (centers[:, :2 * layers] > (int(zmax[0]) << 8) + 128).sum()),
             "bits": bits.reshape(res, -1), "valid_counts": valid.sum(axis=1),
             "lll": {"swaps": [item["swaps"] for item in status],
                     "cap": sum(item["cap_reached"] for item in status),
                     "overflow": sum(item["overflow"] for item in status),
                     "degenerate": sum(item["degenerate"] for item in status)}}
    if search_stats:
        stats.update(search_figures(trace, found, stacked, layers, modulation, erased))
    return {"llr": nr_order, "flags": flags, "job_error": job_error, "errors": errors,
            "matrices": job["prb_count"], "res": res, "stats": stats, "entries": entries, "contexts": contexts}


def _no_opposite(valid, z, layers, modulation, t=None):
    bits, _ = candidate_bits(z, layers, modulation, t)
    v = valid[:, :, None, None]
    ones = (bits == 1) & v
    zeros = (bits == 0) & v
    return (~ones.any(axis=1) | ~zeros.any(axis=1))[:, :layers].sum()


def search_figures(trace, found, stacked, layers, modulation, erased):
    """Corners reached by the search and LLRs of a job, counted over its REs that are not erased.

    sic_outside counts SIC centers of live parents that round outside their level's bounds, and
    sic_outside_moved those among them at a level whose bounds the reduction moved off the constellation's.
    shared_bits_list counts bits that every candidate of a list of two or more shares, whose LLR is clamped.
    quantized counts candidate dimensions whose back-transformed amplitude lies outside the constellation.
    """
    valid, z, centers = found["valid"], found["z"], found["centers"]
    count = valid.shape[0]
    live_re = ~np.asarray(erased, dtype=bool)
    zmin = np.broadcast_to(stacked["zmin"], (count, 16))
    zmax = np.broadcast_to(stacked["zmax"], (count, 16))
    wmin, wmax = OMEGA[modulation]
    moved = (zmin != wmin) | (zmax != wmax)

    # SIC CENTERS
    top = 2 * layers - 1
    places = [(top, centers[:, None, top], np.ones((count, 1), dtype=bool))]
    for level, survivors, _, _, path_centers in trace:
        if level > 0:
            places.append((level - 1, path_centers[:, :, level - 1], survivors))
    outside = outside_moved = 0
    for level, center, live in places:
        rounded = rnd(center, 8)
        out = live & live_re[:, None] & ((rounded < zmin[:, level, None]) | (rounded > zmax[:, level, None]))
        outside += int(out.sum())
        outside_moved += int((out & moved[:, level, None]).sum())

    # SHARED BITS AND QUANTIZED CANDIDATES
    listed = live_re & (valid.sum(axis=1) >= 2)
    shared = _no_opposite(valid[listed], z[listed], layers, modulation, stacked["t"][listed])
    amplitude = 2 * back_transform(z, layers, stacked["t"]) - 1
    beyond = (np.abs(amplitude) > levels_per_dim(modulation) - 1) & valid[:, :, None] & live_re[:, None, None]
    return {"sic_outside": outside, "sic_outside_moved": outside_moved, "shared_bits_list": int(shared),
            "quantized": int(beyond.sum())}


# EGRESS PACKING

def output_beats(result, tag):
    """Expected m_llr beats of a job as (tdata, tkeep, tlast, tuser) hex fields."""
    lines = []
    per_re = result["llr"].shape[1]
    beats_per_re = 1 if per_re <= BEAT_BYTES else 2
    for n in range(result["res"]):
        values = result["llr"][n]
        for beat in range(beats_per_re):
            chunk = values[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
            last = n == result["res"] - 1 and beat == beats_per_re - 1
            user_error = bool(result["flags"][n]) or (last and result["job_error"])
            user = (tag & 0xFF) | (int(user_error) << 8)
            keep = (1 << len(chunk)) - 1
            lines.append("{} {} {} {}".format(hex_word(pack_words(chunk, 8), 256), hex_word(keep, 32), int(last),
                                              hex_word(user, 9)))
    return lines


# CASE

def host_read(host, name, value, mask=0xFFFFFFFF):
    host.append("R {:03x} {:08x} {:08x}".format(ADDR[name], value, mask))


def host_write(host, name, value):
    host.append("W {:03x} {:08x}".format(ADDR[name], value))


def run_case(case, out_dir, lr=True, iter_en=True):
    """Write the stimulus, host script and expected beats of one case into out_dir.

    lr and iter_en select the build: with or without the reduction and the iterative pass.
    """
    unknown = set(case) - CASE_KEYS
    if unknown:
        raise ValueError("unknown case keys: {}".format(", ".join(sorted(unknown))))
    if case.get("first_reset_cycles", 2) < 2:
        raise ValueError("rst_n must be held low for at least two cycles")
    rng = np.random.default_rng(case.get("seed", 1))
    os.makedirs(out_dir, exist_ok=True)
    s_ch = Stream(rng, case.get("s_ch_gap_percent", 0))
    s_re = Stream(rng, case.get("s_re_gap_percent", 0))
    host, expected = [], []
    window = iter_pass.Window()
    decoder = iter_pass.DecoderPlan(case.get("decoder"))
    summary = {"name": case.get("name", ""), "jobs": []}
    phases = case.get("phases") or [{"jobs": case["jobs"]}]
    check_phases(phases, "first_reset_cycles" in case)

    # A first phase that presents its beats through the power-up reset pushes its first job before any read.
    power_up_early = bool(phases[0].get("early_streams"))
    if power_up_early and case.get("reset_values"):
        raise ValueError("the reset values cannot be read before the pushes of a phase presented at power-up")
    first_reads = []
    host_read(first_reads, "BUILD", int(lr) | (int(iter_en) << 1), 0x3)
    if case.get("reset_values"):
        reset_reads(first_reads)
    if not power_up_early:
        host.extend(first_reads)
    totals = {"res_out": 0, "jobs_done": 0, "matrices": 0, "error": 0, "accepted": 0, "lll_cap": 0, "unknown": 0,
              "res_in": 0}
    counters_known = True
    shadows = dict(SHADOW_RESET)
    for phase_index, phase in enumerate(phases):
        start = phase.get("start")
        # The testbench starts a first phase early through the power-up reset from its settings.
        if phase.get("early_streams") and start:
            host.append("EARLY")
        after_pushes = []
        if start == "hard_reset":
            host.append("HARD_RESET {}".format(phase.get("reset_cycles", 8)))
            # A phase that pushes first reads after its pushes, so that its first push follows the reset closely.
            reads = after_pushes if phase.get("push_first") else host
            host_read(reads, "ID", ID_VALUE)
            if case.get("reset_values"):
                # The testbench writes JOB_TAG while an early reset is still low.
                reset_reads(reads, skip=("ID", "JOB_TAG") if phase.get("early_streams") else ("ID",))
            totals = {key: 0 for key in totals}
            counters_known = True
            shadows = dict(SHADOW_RESET)
            if phase.get("early_streams"):
                shadows["JOB_TAG"] = EARLY_RESET_TAG
            window.clear()
        elif phase_index == 0 and power_up_early:
            after_pushes = first_reads
        elif start == "soft_reset":
            host.append("SOFT_RESET")
            window.clear()
        cut = phase.get("end") in ("soft_reset", "hard_reset")
        mode = "C" if cut else "E"

        prepared = None
        readback_jobs = {}
        # The job registers survive a soft reset, so the first job after one writes only those that differ and
        # its push can go out in the first cycle after the restart. A phase that pushes first does the same after
        # a hard reset, whose values of the job registers are known.
        only_changes = (start == "soft_reset" and phase.get("early_streams")) or phase.get("push_first")
        for raw in phase["jobs"]:
            job = job_defaults(raw)
            for name, value in descriptor_writes(job):
                if only_changes and name in SHADOW_RESET and shadows[name] == value:
                    continue
                host_write(host, name, value)
                if name in SHADOW_RESET:
                    shadows[name] = value
            only_changes = False
            if not descriptor_valid(job, iter_en):
                totals["error"] |= 1 << ERROR_BITS["DESC_INVALID"]
                summary["jobs"].append({"tag": job["tag"], "rejected": "DESC_INVALID"})
                continue
            totals["accepted"] += 1
            if phase.get("readback"):
                host.append("SLOT {}".format(job["tag"]))
                readback_jobs[job["tag"]] = {"job": job, "s_ch_before": _phase_beats(s_ch, phase_index),
                                             "s_re_before": _phase_beats(s_re, phase_index),
                                             "s_apr_before": _phase_beats(decoder.beats, phase_index)}
            decoder.mark_job_start(phase_index, job["tag"], sum(1 for line in s_re.lines
                                                                if line.startswith("{} ".format(phase_index))))
            if job["pass"] == 2:
                result = iter_pass.rescore_job(rng, job, phase_index, window, decoder)
            else:
                result = run_job(rng, job, phase_index, s_ch, s_re, lr, search_stats="reach" in case)
                prepared = job
            if job["tag"] in readback_jobs:
                readback_jobs[job["tag"]]["contexts"] = result.get("contexts", [])
            if job["pass"] == 1:
                iter_pass.store_job(window, job, result, phase_index, totals["accepted"])
            for line in output_beats(result, job["tag"]):
                expected.append("{} {} {}".format(phase_index, mode, line))
            if cut:
                counters_known = False
            else:
                totals["res_out"] += result["res"]
                # CNT_RE_IN takes the erasures of an early TLAST and none of the beats a late one drops, so a
                # detect or store job adds its full RE count. A rescore job admits no RE to detection.
                if job["pass"] != 2:
                    totals["res_in"] += result["res"]
                totals["jobs_done"] += 1
                totals["matrices"] += result["matrices"]
                totals["lll_cap"] += result["stats"].get("lll", {}).get("cap", 0)
            # A context of a cut job may not have been written, so its reduction flags are not checked.
            for name in result["errors"]:
                bit = 1 << ERROR_BITS[name]
                totals["unknown" if cut and bit & LLL_ERRORS else "error"] |= bit
            stats = result["stats"]
            if job["pass"] == 2:
                summary["jobs"].append(dict(tag=job["tag"], **stats))
                continue
            summary["jobs"].append({"tag": job["tag"], "layers": job["layers"], "ports": job["ports"],
                                    "modulation": job["modulation"], "k": job["k"], "res": result["res"],
                                    "no_opposite_bits": stats["no_opposite"],
                                    "centers_outside": stats["centers_outside"],
                                    "bit_errors": int(((result["llr"] < 0).astype(int) != stats["bits"]).sum()),
                                    "short_lists": int((stats["valid_counts"] < job["k"]).sum()),
                                    "lll": stats["lll"]})
            summary["jobs"][-1].update({key: stats[key] for key in SEARCH_KEYS if key in stats})

        host.append("PHASE {}".format(phase_index))
        host.extend(after_pushes)
        readback = ReadbackPlan(readback_jobs, lr)
        if phase.get("readback"):
            host.extend(readback.lines(phase["readback"]))
        if cut:
            # Entries written before the cut are not known until a reset clears them.
            window.forget()
            if "cut_after_cycles" in phase:
                host.append("WAIT_CYCLES {} {}".format(phase["cut_after_cycles"],
                                                       CUT_FROM.index(phase.get("cut_from", "s_ch"))))
            else:
                host.append("WAIT_BEATS {}".format(phase.get("cut_after_beats", 4)))
            if phase.get("cut_in_prep"):
                host.append("WAIT_BUSY {} {} {}".format(prepared["bank"], prepared["first_prb"],
                                                        prepared["prb_count"]))
            if phase.get("stall_inputs"):
                host.append("STALL {}".format(sum(STREAM_BITS[name] for name in phase["stall_inputs"])))
            continue
        host.append("WAIT_DONE")
        host_read(host, "ERROR", totals["error"], 0xFFFFFFFF & ~totals["unknown"])
        if totals["error"] | totals["unknown"]:
            host_write(host, "ERROR", totals["error"] | totals["unknown"])
            host_read(host, "ERROR", 0)
            totals["error"] = totals["unknown"] = 0
        if counters_known:
            host_read(host, "CNT_RE_OUT", totals["res_out"])
            host_read(host, "CNT_JOB_DONE", totals["jobs_done"])
            host_read(host, "CNT_MATRIX", totals["matrices"])
            host_read(host, "CNT_LLL_CAP", totals["lll_cap"])
            if case.get("count_re_in"):
                host_read(host, "CNT_RE_IN", totals["res_in"])
        host_read(host, "STATUS", 0x4, 0x03FF007F)
        if totals["accepted"]:
            host_read(host, "EVENT", 1, 1)
        if phase.get("readback"):
            host.extend(readback.free_lines())

    if case.get("reach"):
        summary["reach"] = check_reach(case["reach"], summary["jobs"], lr)

    phase_beats = {}
    for line in s_re.lines:
        beat_phase = int(line.split(None, 1)[0])
        phase_beats[beat_phase] = phase_beats.get(beat_phase, 0) + 1
    sink = case.get("sink", {})
    settings = ["ready_percent {}".format(sink.get("ready_percent", 100)), "seed {}".format(sink.get("seed", 1)),
                "measure {}".format(case.get("measure", "none")), "overlaps {}".format(case.get("overlaps", 0)),
                "steady {}".format(int(bool(case.get("steady"))))]
    if "first_reset_cycles" in case:
        settings.append("first_reset_cycles {}".format(case["first_reset_cycles"]))
    if power_up_early:
        settings.append("first_early 1")
    if case.get("sweep"):
        settings.append("sweep 1")
    files = {"host.txt": host, "s_ch.txt": s_ch.lines, "s_re.txt": s_re.lines, "m_llr.txt": expected,
             "s_apr.txt": decoder.beats, "decoder.txt": decoder.lines(phase_beats), "settings.txt": settings}
    for name, lines in files.items():
        with open(os.path.join(out_dir, name), "w") as handle:
            handle.write("".join(line + "\n" for line in lines))
    with open(os.path.join(out_dir, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    return summary


def reset_reads(host, skip=()):
    for name, value in RESET_VALUES:
        if name not in skip:
            host_read(host, name, value)


def _phase_beats(stream, phase_index):
    prefix = "{} ".format(phase_index)
    lines = stream if isinstance(stream, list) else stream.lines
    return sum(1 for line in lines if line.startswith(prefix))


def check_phases(phases, power_up_reset=False):
    """Reset options of the phases: the phase that a reset cuts names what it waits for, and the next one how
    it starts. With power_up_reset the first phase may present its beats through the power-up reset."""
    for index, phase in enumerate(phases):
        unknown = set(phase) - PHASE_KEYS
        if unknown:
            raise ValueError("unknown phase keys: {}".format(", ".join(sorted(unknown))))
        following = phases[index + 1].get("start") if index + 1 < len(phases) else None
        if phase.get("end") and phase.get("end") != following:
            raise ValueError("phase {} ends with {} and the next starts with {}".format(index, phase.get("end"),
                                                                                      following))
        power_up = index == 0 and power_up_reset and not phase.get("start")
        if phase.get("early_streams") and phase.get("start") not in ("hard_reset", "soft_reset") and not power_up:
            raise ValueError("phase {} presents its beats early but follows no reset".format(index))
        if phase.get("stall_inputs") and following != "soft_reset":
            raise ValueError("phase {} stalls its inputs but no soft reset follows".format(index))
        if phase.get("push_first") and not phase.get("early_streams"):
            raise ValueError("phase {} pushes first but presents no beats early".format(index))
        if phase.get("readback") and (phase.get("end") or phase.get("early_streams")):
            raise ValueError("phase {} reads contexts back, so it must run to the end without a reset".format(index))
        if ("cut_after_cycles" in phase or "cut_from" in phase) and phase.get("end") != "hard_reset":
            raise ValueError("phase {} is cut by cycles but no hard reset follows".format(index))
        if phase.get("cut_from", "s_ch") not in CUT_FROM:
            raise ValueError("phase {} counts its cut from {}, not from one of {}".format(index, phase["cut_from"],
                                                                                       ", ".join(CUT_FROM)))
        if "cut_after_cycles" in phase and "cut_after_beats" in phase:
            raise ValueError("phase {} is cut both after beats and after cycles".format(index))
        if phase.get("cut_after_cycles", 3) < 3:
            raise ValueError("phase {} is cut less than 3 cycles after the beat it counts from".format(index))
        if phase.get("cut_in_prep") and not any(job.get("pass", 0) != 2 for job in phase["jobs"]):
            raise ValueError("phase {} waits for a preparation but has no job with matrices".format(index))
        for name in phase.get("stall_inputs", []):
            if name not in STREAM_BITS:
                raise ValueError("unknown input {}".format(name))


def check_reach(reach, jobs, lr):
    """The range that a case must reach in the build, against the largest figure of its jobs.

    Rescore jobs give the rescoring figures, and detect jobs the search figures and no_opposite_bits.
    """
    wanted = reach.get("lr" if lr else "no_lr", {})
    reached = {key: max((job.get(key, 0) for job in jobs), default=0) for key in wanted}
    for key, least in wanted.items():
        if reached[key] < least:
            raise ValueError("the case reaches {} = {} and asks for {} or more".format(key, reached[key], least))
    return reached


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m tgl_model.top")
    parser.add_argument("cases", nargs="+", help="case files (JSON)")
    parser.add_argument("--out", required=True, help="output folder, one subfolder per case")
    parser.add_argument("--lr", type=int, choices=(0, 1), default=1, help="build with the lattice reduction")
    parser.add_argument("--iter", type=int, choices=(0, 1), default=1, help="build with the iterative pass")
    args = parser.parse_args(argv)
    for path in args.cases:
        with open(path) as handle:
            case = json.load(handle)
        case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
        summary = run_case(case, os.path.join(args.out, case["name"]), bool(args.lr), bool(args.iter))
        print(json.dumps(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())
