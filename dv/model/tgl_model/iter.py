import numpy as np

from .constants import FOUR_A2, LLR_CLAMP, LLR_SCALE_W, MAX_LAYERS, MAX_LEVELS, bits_per_symbol, \
    dimension_label, levels_per_dim
from .fixed import rnd, sat, usat

WINDOW_RES = 2048
DELTA_W = 24
PENALTY_CUT = 1 << 40
APRIORI_SHIFT = 21
LLR_SHIFT = 22
NONE_SCORE = -(1 << 62)
UNKNOWN = "unknown"

APRIORI_KINDS = {"zero": (0, 0.0), "weak": (8, 0.1), "strong": (100, 0.0), "strong_wrong": (100, 0.1),
                 "gaussian": (8, 0.0)}


# CANDIDATE LISTS TO WINDOW ENTRIES

def label_bits(values, modulation):
    """Label bits (b0, b2, ..) of odd amplitude levels, shape values.shape + (bits per dimension,)."""
    levels = levels_per_dim(modulation)
    table = np.array([dimension_label(level, modulation) for level in range(-(levels - 1), levels, 2)],
                     dtype=np.int64)
    return table[(np.asarray(values, dtype=np.int64) + levels - 1) // 2]


def back_transform(z, layers, t=None):
    """x = T z over the leading 2L real dimensions, (N, K, 16). Without T, x = z."""
    z = np.asarray(z, dtype=np.int64)
    if t is None:
        return z.copy()
    n = 2 * layers
    t = np.broadcast_to(np.asarray(t, dtype=np.int64), (z.shape[0], MAX_LEVELS, MAX_LEVELS))
    x = z.copy()
    x[:, :, :n] = np.einsum("nij,nkj->nki", t[:, :n, :n], z[:, :, :n])
    return x


def list_entries(valid, metric, z, layers, modulation, sigma2, inv_s2, t=None):
    """Window fields of N lists that share L and the modulation.

    valid (N, K), metric (N, K), z (N, K, 16) in survivor order, sigma2 and inv_s2 per RE or scalar,
    t (N, 16, 16) or None. Returns valid, bits (N, K, L * Qm) in sorted layer order, delta (N, K) and
    scale (N,).
    """
    valid = np.asarray(valid, dtype=bool)
    metric = np.asarray(metric, dtype=np.int64)
    count, k = valid.shape
    n = 2 * layers
    levels = levels_per_dim(modulation)
    qm = bits_per_symbol(modulation)

    x = back_transform(z, layers, t)[:, :, :n]
    e = sat(2 * x - 1, 9)
    v = np.clip(e, -(levels - 1), levels - 1)
    energy = (e * e).sum(axis=-1)
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=np.int64), (count,))
    corrected = metric - ((sigma2[:, None] * energy) >> 10)

    labels = label_bits(v, modulation)
    bits = np.zeros((count, k, layers, qm), dtype=np.int64)
    bits[:, :, :, 0::2] = labels[:, :, 0::2, :]
    bits[:, :, :, 1::2] = labels[:, :, 1::2, :]
    bits = np.where(valid[:, :, None, None], bits, 0).reshape(count, k, layers * qm)

    best = np.where(valid, corrected, 1 << 62).min(axis=1)
    delta = np.where(valid, usat(corrected - best[:, None], DELTA_W), 0)
    scale = usat((np.broadcast_to(np.asarray(inv_s2, dtype=np.int64), (count,)) * FOUR_A2[modulation]) >> 14,
                 LLR_SCALE_W)
    return {"valid": valid, "bits": bits, "delta": delta, "scale": scale}


def make_entries(fields, layers, modulation, k, perm, erased=None, sent_bits=None, marked=None):
    """One window entry per RE. perm is one permutation or one per RE.

    marked flags the REs whose context was marked in error. sent_bits holds the transmitted bits in NR order.
    They are not part of the entry and only let the decoder model derive a priori LLRs.
    """
    count = fields["valid"].shape[0]
    perm = np.broadcast_to(np.asarray(perm, dtype=np.int64), (count, MAX_LAYERS))
    erased = np.zeros(count, dtype=bool) if erased is None else np.asarray(erased, dtype=bool)
    marked = np.zeros(count, dtype=bool) if marked is None else np.asarray(marked, dtype=bool)
    entries = []
    for index in range(count):
        entry = {"erased": bool(erased[index]), "marked": bool(marked[index]), "layers": layers,
                 "modulation": modulation, "k": k, "perm": tuple(int(p) for p in perm[index]),
                 "sent_bits": None if sent_bits is None else np.asarray(sent_bits[index], dtype=np.int64)}
        if not entry["erased"]:
            entry.update({"valid": fields["valid"][index].copy(), "bits": fields["bits"][index].copy(),
                          "delta": fields["delta"][index].copy(), "scale": int(fields["scale"][index])})
        entries.append(entry)
    return entries


# CANDIDATE WINDOW

class Window:
    """The 2,048 window entries.

    None is an entry whose valid bit is clear. UNKNOWN stands for an entry that a store job cut short by a
    reset may or may not have written, and a rescore of it is refused.
    """

    def __init__(self):
        self.entries = [None] * WINDOW_RES
        self.writer = [None] * WINDOW_RES

    def write(self, base, entries, writer=None):
        for n, entry in enumerate(entries):
            self.entries[(base + n) % WINDOW_RES] = entry
            self.writer[(base + n) % WINDOW_RES] = writer

    def read(self, base, count):
        return [self.entries[(base + n) % WINDOW_RES] for n in range(count)]

    def writers(self, base, count):
        return [self.writer[(base + n) % WINDOW_RES] for n in range(count)]

    def forget(self, base=0, count=WINDOW_RES):
        for n in range(count):
            self.entries[(base + n) % WINDOW_RES] = UNKNOWN
            self.writer[(base + n) % WINDOW_RES] = None

    def clear(self):
        self.entries = [None] * WINDOW_RES
        self.writer = [None] * WINDOW_RES


def ranges_overlap(base_a, count_a, base_b, count_b):
    first = {(base_a + n) % WINDOW_RES for n in range(count_a)}
    return any((base_b + n) % WINDOW_RES in first for n in range(count_b))


# RESCORING

def rescore_lists(valid, bits, delta, scale, apriori):
    """Extrinsic list LLRs (N, B) in sorted layer order.

    valid (N, K), bits (N, K, B), delta (N, K), scale (N,), apriori (N, B) in sorted layer order.
    """
    valid = np.asarray(valid, dtype=bool)
    bits = np.asarray(bits, dtype=np.int64)
    apriori = np.asarray(apriori, dtype=np.int64)
    sign = 1 - 2 * bits
    penalty = np.minimum(np.asarray(delta, dtype=np.int64) * np.asarray(scale, dtype=np.int64)[:, None],
                         PENALTY_CUT)
    signed = sign * apriori[:, None, :]
    total = signed.sum(axis=-1)
    score = (total[:, :, None] - signed) * (1 << APRIORI_SHIFT) - penalty[:, :, None]

    max0 = np.where(valid[:, :, None] & (bits == 0), score, NONE_SCORE).max(axis=1)
    max1 = np.where(valid[:, :, None] & (bits == 1), score, NONE_SCORE).max(axis=1)
    has0 = max0 > NONE_SCORE
    has1 = max1 > NONE_SCORE
    difference = np.where(has0 & has1, max0 - max1, 0)
    out = np.clip(sat(rnd(difference, LLR_SHIFT), 8), -LLR_CLAMP, LLR_CLAMP)
    out = np.where(has0 & ~has1, LLR_CLAMP, out)
    return np.where(has1 & ~has0, -LLR_CLAMP, out)


def to_sorted(values_nr, perm, layers, qm):
    """Per-RE values in NR layer order (N, L * Qm) to sorted layer order: sorted layer k is NR layer perm[k]."""
    values_nr = np.asarray(values_nr, dtype=np.int64).reshape(-1, layers, qm)
    perm = np.asarray(perm, dtype=np.int64)[:, :layers]
    rows = np.arange(values_nr.shape[0])[:, None]
    return values_nr[rows, perm].reshape(-1, layers * qm)


def to_nr(values_sorted, perm, layers, qm):
    values_sorted = np.asarray(values_sorted, dtype=np.int64).reshape(-1, layers, qm)
    perm = np.asarray(perm, dtype=np.int64)[:, :layers]
    out = np.zeros_like(values_sorted)
    rows = np.arange(values_sorted.shape[0])[:, None]
    out[rows, perm] = values_sorted
    return out.reshape(-1, layers * qm)


def usable(entry, layers, modulation):
    """Whether an entry is rescored for a descriptor of the given L and modulation."""
    return (entry is not None and not entry["erased"] and entry["layers"] == layers
            and entry["modulation"] == modulation)


def rescore(entries, apriori, layers, modulation):
    """Rescored LLRs of window entries in NR layer order, for a rescore descriptor of L and modulation.

    apriori holds per RE the a priori LLRs in NR layer order (L * Qm values), or None when s_apr left the
    RE without them. Returns one LLR array per RE, the REs output as erasures (LLR 0) and the rescored REs
    whose entry carries the error mark. Both set tuser[8] on the RE's beats.
    """
    count = len(entries)
    qm = bits_per_symbol(modulation)
    out = [None] * count
    erased = np.zeros(count, dtype=bool)
    marked = np.zeros(count, dtype=bool)
    members = []
    for n, entry in enumerate(entries):
        if entry is UNKNOWN:
            raise ValueError("rescore of window entry {}, which a store job cut short may have written".format(n))
        if not usable(entry, layers, modulation) or apriori[n] is None:
            erased[n] = True
            out[n] = np.zeros(layers * qm, dtype=np.int64)
            continue
        marked[n] = entry["marked"]
        members.append(n)

    if members:
        # Entries of one descriptor can hold different K, so every list is padded with invalid candidates.
        chosen = [entries[n] for n in members]
        width = max(len(entry["valid"]) for entry in chosen)
        valid = np.zeros((len(chosen), width), dtype=bool)
        bits = np.zeros((len(chosen), width, layers * qm), dtype=np.int64)
        delta = np.zeros((len(chosen), width), dtype=np.int64)
        for row, entry in enumerate(chosen):
            k = len(entry["valid"])
            valid[row, :k] = entry["valid"]
            bits[row, :k] = entry["bits"]
            delta[row, :k] = entry["delta"]
        perm = np.array([entry["perm"] for entry in chosen], dtype=np.int64)
        apriori_nr = np.array([np.asarray(apriori[n], dtype=np.int64) for n in members])
        soft = rescore_lists(valid, bits, delta, np.array([entry["scale"] for entry in chosen], dtype=np.int64),
                             to_sorted(apriori_nr, perm, layers, qm))
        soft_nr = to_nr(soft, perm, layers, qm)
        for row, n in enumerate(members):
            out[n] = soft_nr[row]
    return out, erased, marked


def penalty_reach(entries, rescored):
    """How far the rescored candidates drive the penalty D * SC of rescoring step 1.

    delta_max and product_max are the largest D and uncut product. delta_max_uncut and product_max_uncut are
    the largest D and product below the cut. wide_uncut counts candidates with D of 1,024 or more whose product
    stays below the cut, and cut counts the products at or above it.
    """
    out = {"delta_max": 0, "product_max": 0, "delta_max_uncut": 0, "product_max_uncut": 0, "wide_uncut": 0,
           "cut": 0}
    for entry, used in zip(entries, rescored):
        if not used:
            continue
        for valid, delta in zip(entry["valid"], entry["delta"]):
            if not valid:
                continue
            delta = int(delta)
            product = delta * entry["scale"]
            out["delta_max"] = max(out["delta_max"], delta)
            out["product_max"] = max(out["product_max"], product)
            if product < PENALTY_CUT:
                out["delta_max_uncut"] = max(out["delta_max_uncut"], delta)
                out["product_max_uncut"] = max(out["product_max_uncut"], product)
                out["wide_uncut"] += int(delta >= 1 << 10)
            else:
                out["cut"] += 1
    return out


# A PRIORI LLRS OF THE DECODER

def apriori_values(rng, sent_bits, spec):
    """A priori LLRs (quarter nats, 8-bit) of transmitted bits (N, B), positive favouring 0.

    kind zero gives 0. weak, strong and strong_wrong draw each magnitude uniformly from
    [magnitude / 2, magnitude] and give a share wrong_share of the bits the wrong sign. gaussian is the
    consistent Gaussian model with mean magnitude.
    """
    kind = spec.get("kind", "zero")
    unknown = set(spec) - {"kind", "magnitude", "wrong_share"}
    if unknown:
        raise ValueError("unknown a priori keys: {}".format(", ".join(sorted(unknown))))
    if kind not in APRIORI_KINDS:
        raise ValueError("a priori kind {} not known".format(kind))
    magnitude, wrong_share = APRIORI_KINDS[kind]
    magnitude = int(spec.get("magnitude", magnitude))
    wrong_share = float(spec.get("wrong_share", wrong_share))
    sent_bits = np.asarray(sent_bits, dtype=np.int64)
    sign = 1 - 2 * sent_bits
    if kind == "zero":
        return np.zeros_like(sent_bits)
    if kind == "gaussian":
        mean = magnitude / 4.0
        value = sign * mean + np.sqrt(2.0 * mean) * rng.standard_normal(sent_bits.shape)
        return np.clip(np.round(4.0 * value), -128, 127).astype(np.int64)
    size = rng.integers((magnitude + 1) // 2, magnitude + 1, size=sent_bits.shape)
    wrong = rng.random(sent_bits.shape) < wrong_share
    return np.clip(np.where(wrong, -sign, sign) * size, -128, 127).astype(np.int64)


# STORE AND RESCORE JOBS

class DecoderPlan:
    """The a priori beats on s_apr and, per rescore job, what the decoder model waits for."""

    def __init__(self, settings=None):
        settings = settings or {}
        unknown = set(settings) - {"delay", "gap_percent"}
        if unknown:
            raise ValueError("unknown decoder keys: {}".format(", ".join(sorted(unknown))))
        self.delay = int(settings.get("delay", 0))
        self.gap_percent = int(settings.get("gap_percent", 0))
        self.beats = []
        self.jobs = []
        self.re_starts = {}

    def mark_job_start(self, phase, tag, s_re_beats):
        self.re_starts[(phase, tag)] = s_re_beats

    def add_beat(self, phase, last, keep, data):
        self.beats.append("{} 0 {} {:08x} {:064x}".format(phase, int(bool(last)), keep, data))

    def lines(self, phase_beats=None):
        """phase_beats gives the s_re beats of each phase, which bound a hold counted in REs."""
        out = ["delay {}".format(self.delay), "gap_percent {}".format(self.gap_percent)]
        for job in self.jobs:
            hold = -1
            if job["hold_tag"] is not None and job.get("hold_res") is not None:
                raise ValueError("rescore job {} sets both apr_hold_until and apr_hold_res".format(job["tag"]))
            if job["hold_tag"] is not None:
                key = (job["phase"], job["hold_tag"])
                if key not in self.re_starts:
                    raise ValueError("apr_hold_until names tag {} that has no later job in its phase".format(
                        job["hold_tag"]))
                hold = self.re_starts[key]
            elif job.get("hold_res") is not None:
                # The decoder releases once s_re has taken more beats than the hold, so the last RE counted
                # is whole. Every RE is two beats on s_re.
                start = self.re_starts[(job["phase"], job["tag"])]
                hold = start + 2 * job["hold_res"] - 1
                available = (phase_beats or {}).get(job["phase"], 0) - start
                if job["hold_res"] < 1 or 2 * job["hold_res"] > available:
                    raise ValueError("rescore job {} holds for {} REs, and the later jobs of its phase send {}".format(
                        job["tag"], job["hold_res"], available // 2))
            out.append("job {} {} {} {} {} {}".format(job["phase"], job["tag"], job["wait_tag"], hold, job["beats"],
                                                      job["res"]))
        return out


def store_job(window, job, result, phase, order):
    """Write a store job's entries into the window."""
    window.write(job["window_base"], result["entries"], (phase, job["tag"], order))


def apriori_beats(values, rng):
    """Beats of one RE's a priori LLRs in the m_llr packing, with junk above L * Qm."""
    count = len(values)
    padded = [int(value) & 0xFF for value in values] + [int(x) for x in rng.integers(0, 256, size=64 - count)]
    beats = []
    for beat in range(1 if count <= 32 else 2):
        data = 0
        for byte in range(32):
            data |= padded[32 * beat + byte] << (8 * byte)
        used = min(max(count - 32 * beat, 0), 32)
        beats.append(((1 << used) - 1, data))
    return beats


def rescore_job(rng, job, phase, window, plan):
    """Expected output of a rescore job, with its a priori beats added to the decoder plan."""
    res = job["prb_count"] * 12 * job["symbols"]
    layers, modulation = job["layers"], job["modulation"]
    width = layers * bits_per_symbol(modulation)
    entries = window.read(job["window_base"], res)
    for n, entry in enumerate(entries):
        if entry is UNKNOWN:
            raise ValueError("rescore job {} reads window entry {}, which a store job cut short by a reset may "
                             "have written".format(job["tag"], (job["window_base"] + n) % WINDOW_RES))
    rescored = [usable(entry, layers, modulation) for entry in entries]

    # A PRIORI LLRS
    # An entry that is not valid or was written for another L or modulation has no transmitted bits of the
    # descriptor's size, so its a priori LLRs are drawn for random bits. They still fill its s_apr beats.
    spec = dict(job.get("apriori") or {})
    spec.setdefault("kind", "weak")
    wait_tag = spec.pop("of_job", None)
    sized = [entry is not None and (entry["layers"], entry["modulation"]) == (layers, modulation)
             for entry in entries]
    sent_per_re = [entry["sent_bits"] if ok else None for entry, ok in zip(entries, sized)]
    for n, ok in enumerate(sized):
        if not ok:
            sent_per_re[n] = rng.integers(0, 2, size=width)
    sent = np.concatenate(sent_per_re)
    values = apriori_values(rng, sent, spec)
    apriori = [values[width * n:width * (n + 1)] for n in range(res)]

    # s_apr BEATS AND FRAMING
    framing = job.get("s_apr_framing")
    kind = framing.get("kind") if framing else None
    sent_res = framing["res"] if kind == "early" else res
    split = kind == "early" and framing.get("split", False)
    beat_lists = [apriori_beats(values_re, rng) for values_re in apriori]
    if kind == "early" and not (0 <= sent_res < res and (sent_res > 0 or split)):
        raise ValueError("rescore job {}: early TLAST after {} of {} REs".format(job["tag"], sent_res, res))
    if split and len(beat_lists[sent_res]) != 2:
        raise ValueError("rescore job {}: a split early TLAST needs a two-beat RE".format(job["tag"]))
    beats = [beat for n in range(sent_res) for beat in beat_lists[n]]
    if split:
        beats.append(beat_lists[sent_res][0])
    for index, (keep, data) in enumerate(beats):
        plan.add_beat(phase, index == len(beats) - 1 and kind != "late", keep, data)
    count = len(beats)
    if kind == "late":
        extra = framing.get("extra", 2)
        for index in range(extra):
            plan.add_beat(phase, index == extra - 1, 0xFFFFFFFF, int(rng.integers(0, 1 << 62)) << 128)
        count += extra
    received = [values_re if n < sent_res else None for n, values_re in enumerate(apriori)]

    # DECODER TIMING
    if wait_tag is None:
        writers = [writer for writer in window.writers(job["window_base"], res) if writer and writer[0] == phase]
        wait_tag = max(writers, key=lambda writer: writer[2])[1] if writers else -1
    plan.jobs.append({"phase": phase, "tag": job["tag"], "wait_tag": wait_tag, "hold_tag": job.get("apr_hold_until"),
                      "hold_res": job.get("apr_hold_res"), "beats": count, "res": res})

    # RESCORING
    soft, erased, marked = rescore(entries, received, layers, modulation)
    errors = set()
    if kind:
        errors.add("APR_EARLY_LAST" if kind == "early" else "APR_LATE_LAST")
    reach = penalty_reach(entries, [ok and values is not None for ok, values in zip(rescored, received)])
    hard = np.concatenate([values_re < 0 for values_re in soft]).astype(np.int64)
    checked = np.repeat(np.array(rescored), width)
    stats = {"rescore": True, "res": res, "erased": int(erased.sum()), "marked": int(marked.sum()),
             "not_rescored": int(res - sum(rescored)),
             "permuted_res": sum(1 for entry, ok in zip(entries, rescored)
                                 if ok and list(entry["perm"]) != list(range(MAX_LAYERS))),
             "bit_errors": int((hard != sent)[checked].sum()), "apriori_kind": spec["kind"], **reach}
    return {"llr": np.array(soft), "flags": erased | marked, "job_error": bool(kind), "errors": errors,
            "matrices": 0, "res": res, "stats": stats}
