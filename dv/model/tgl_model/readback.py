import numpy as np

from .constants import MAX_LEVELS, bits_per_symbol

# CTX_ADDR
FIELD_Q, FIELD_TREE, FIELD_LLR, FIELD_ROT, FIELD_TINV, FIELD_STATUS = 0, 1, 2, 3, 4, 5
FIELD_WORDS = {FIELD_Q: 256, FIELD_TREE: 256, FIELD_LLR: 144, FIELD_ROT: 32, FIELD_TINV: 128, FIELD_STATUS: 1}
FIELD_STATE = 15
LAST_WORD = 0xFFF
STATES = {"FREE": 0, "BUSY": 1, "READY": 2}
FULL = 0xFFFFFFFF
NO_TAG = 0xFFFFFFFF
NEVER_OWNED = 0xFFFFFFFE  # owner slot 0, a context without an owner since reset
RACE_PAIRS = (((FIELD_Q, 0), (FIELD_ROT, 16)), ((FIELD_TREE, 15), (FIELD_Q, 255)), ((FIELD_LLR, 1), (FIELD_TREE, 31)))
STREAM_NAMES = {"s_ch": "CH", "s_re": "RE", "s_apr": "APR"}
# STATUS[6:4], what the oldest job waits on
WAITS = {"nothing": 0, "s_ch": 1, "s_re": 2, "s_apr": 3, "context": 4, "m_llr": 5}
# What a status step requires at every read: a beat held on m_llr, s_apr stopped at its hold target, an
# s_apr beat presented and not taken, or s_apr ready with no beat presented
HELD = {"m_llr": 1, "s_apr": 2, "s_apr_stalled": 4, "s_apr_waiting": 8}


def ctx_addr(bank, prb, field=0, word=0):
    return (int(prb) & 0x1FF) | ((int(bank) & 1) << 9) | ((int(field) & 0xF) << 12) | ((int(word) & 0xFFF) << 16)


def _half(value):
    return int(value) & 0xFFFF


def _byte(value):
    return int(value) & 0xFF


def _matrix_halves(matrix):
    """Word 8i + b holds entries 2b and 2b+1 of row i, 16 bits each."""
    return [_half(matrix[i][2 * b]) | (_half(matrix[i][2 * b + 1]) << 16)
            for i in range(MAX_LEVELS) for b in range(MAX_LEVELS // 2)]


# FIELDS

def q_words(q):
    return [_half(q[r][2 * k]) | (_half(q[r][2 * k + 1]) << 16) for r in range(MAX_LEVELS) for k in range(16)]


def tree_words(nr, r2, zmin, zmax):
    words = []
    for level in range(MAX_LEVELS):
        words += [_half(nr[i][level]) if i < level else 0 for i in range(15)]
        words.append(_half(r2[level]) | (_byte(zmin[level]) << 16) | (_byte(zmax[level]) << 24))
    return words


def perm_word(perm):
    return sum((int(p) & 7) << (3 * k) for k, p in enumerate(perm))


def llr_words(perm, sigma2, inv_s2, t):
    return [perm_word(perm), _half(sigma2), int(inv_s2) & 0xFFFFFF] + [0] * 13 + _matrix_halves(t)


def rot_words(d, recips):
    return [_half(v) for v in d] + [int(v) & 0xFFFFFF for v in recips]


def status_word(reduced):
    return (_byte(reduced["swaps"]) | (int(bool(reduced["cap_reached"])) << 8)
            | (int(bool(reduced["overflow"])) << 9) | (int(bool(reduced["degenerate"])) << 10))


def state_word(state, slot):
    return (int(state) & 3) | ((int(slot) & 0x1FF) << 16)


# IMAGE

def unlisted_words():
    """Words and fields that the register table does not list, which read 0."""
    words = [(field, count) for field, count in FIELD_WORDS.items()]
    words += [(field, LAST_WORD) for field in FIELD_WORDS]
    words += [(FIELD_STATE, 1), (FIELD_STATE, LAST_WORD)]
    words += [(field, 0) for field in range(6, FIELD_STATE)]
    return words


def image(ctx, lr=True):
    """Expected readback of a prepared context as (field, word, value, mask): fields 0 to 5, then a set of
    unlisted words.

    Without the reduction T and T^-1 read as the identity and the status as 0, whatever the context holds.
    """
    reduced = ctx["reduced"]
    eye = np.eye(MAX_LEVELS, dtype=np.int64)
    t = reduced["t"] if lr else eye
    tinv = reduced["tinv"] if lr else eye
    fields = {FIELD_Q: q_words(reduced["q"]),
              FIELD_TREE: tree_words(ctx["nr"], ctx["r2"], ctx["zmin"], ctx["zmax"]),
              FIELD_LLR: llr_words(ctx["perm"], ctx["sigma2"], ctx["inv_s2"], t),
              FIELD_ROT: rot_words(reduced["d"], reduced["recip"]),
              FIELD_TINV: _matrix_halves(tinv),
              FIELD_STATUS: [status_word(reduced) if lr else 0]}
    out = []
    for field, words in fields.items():
        assert len(words) == FIELD_WORDS[field]
        out += [(field, word, value, FULL) for word, value in enumerate(words)]
    out += [(field, word, 0, FULL) for field, word in unlisted_words()]
    return out


# HOST SCRIPT

class Plan:
    """Host commands of the readback steps of one phase.

    jobs maps a tag to its job, its prepared contexts and the s_ch and s_re beats of the phase before it.
    """

    def __init__(self, jobs, lr):
        self.jobs = jobs
        self.lr = lr

    def job(self, tag):
        if tag not in self.jobs:
            raise ValueError("readback names tag {}, which no job of the phase has".format(tag))
        return self.jobs[tag]

    def context(self, tag, prb):
        entry = self.job(tag)
        job = entry["job"]
        index = prb - job["first_prb"]
        if not 0 <= index < job["prb_count"]:
            raise ValueError("PRB {} is not a PRB of the job with tag {}".format(prb, tag))
        return job["bank"], entry["contexts"][index]

    def image_lines(self, tag, prb):
        bank, ctx = self.context(tag, prb)
        lines = ["CTX_READY {:08x}".format(ctx_addr(bank, prb))]
        lines.append("CTX_STATE {:08x} {:08x} {:08x}".format(ctx_addr(bank, prb), STATES["READY"], tag))
        for field, word, value, mask in image(ctx, self.lr):
            lines.append("CTX {:08x} {:08x} {:08x}".format(ctx_addr(bank, prb, field, word), value, mask))
        return lines

    def hold_count(self, step):
        stream = step["hold"]
        entry = self.job(step["tag"])
        units = int(step.get("units", 0))
        if stream == "s_re":
            count = entry["s_re_before"] + 2 * units
        elif stream == "s_ch":
            count = entry["s_ch_before"] + 17 * units
        elif stream == "s_apr":
            job = entry["job"]
            if job.get("pass") != 2:
                raise ValueError("s_apr is held only at a rescore job, not at tag {}".format(step["tag"]))
            if not 0 <= units <= job["prb_count"] * 12 * job["symbols"]:
                raise ValueError("the rescore job with tag {} has no RE {}".format(step["tag"], units))
            width = job["layers"] * bits_per_symbol(job["modulation"])
            count = entry["s_apr_before"] + (1 if width <= 32 else 2) * units
        else:
            raise ValueError("readback holds s_ch, s_re or s_apr, not {}".format(stream))
        if count == 0:
            raise ValueError("a hold before the first beat of the phase cannot stop a beat presented at its start")
        return "HOLD_{} {}".format(STREAM_NAMES[stream], count)

    def lines(self, steps):
        out = []
        for step in steps:
            keys = set(step)
            if step.get("hold") == "m_llr":
                out.append("HOLD_LLR")
            elif step.get("release") == "m_llr":
                out.append("RELEASE_LLR")
            elif "hold" in step:
                out.append(self.hold_count(step))
            elif "release" in step:
                if step["release"] not in STREAM_NAMES:
                    raise ValueError("readback releases s_ch, s_re or s_apr, not {}".format(step["release"]))
                out.append("RELEASE_{}".format(STREAM_NAMES[step["release"]]))
            elif "status" in step:
                if step["status"] not in WAITS:
                    raise ValueError("STATUS waits on {}, not {}".format(", ".join(WAITS), step["status"]))
                held = step.get("held", [])
                if any(name not in HELD for name in held):
                    raise ValueError("a status step holds {}, not {}".format(" or ".join(HELD), held))
                out.append("STATUS_WAIT {} {} {}".format(WAITS[step["status"]], int(step.get("steady", 0)),
                                                         sum(HELD[name] for name in held)))
            elif "left" in step:
                self.job(step["left"])
                out.append("WAIT_JOB {}".format(list(self.jobs).index(step["left"])))
            elif "ready" in step:
                for prb in step["prbs"]:
                    bank, _ = self.context(step["ready"], prb)
                    out.append("CTX_READY {:08x}".format(ctx_addr(bank, prb)))
            elif "image" in step:
                for prb in step["prbs"]:
                    out += self.image_lines(step["image"], prb)
            elif "watch" in step:
                to_tag, from_tag = step["watch"], step.get("from")
                owner = to_tag if to_tag is not None else from_tag
                bank, _ = self.context(owner, step["prb"])
                if from_tag is not None:
                    self.context(from_tag, step["prb"])
                out.append("CTX_WATCH {:08x} {:08x} {:08x}".format(
                    ctx_addr(bank, step["prb"]), NO_TAG if from_tag is None else from_tag,
                    NO_TAG if to_tag is None else to_tag))
            elif "reference" in step:
                bank, _ = self.context(step["reference"], step["prb"])
                out.append("CTX_REFERENCE {:08x}".format(ctx_addr(bank, step["prb"])))
            elif "unused" in step:
                bank, prb = step["unused"]
                out.append("CTX_STATE {:08x} {:08x} {:08x}".format(ctx_addr(bank, prb), STATES["FREE"], NEVER_OWNED))
            elif "race" in step:
                bank, _ = self.context(step["race"], step["prb"])
                for old, new in RACE_PAIRS:
                    out.append("CTX_RACE {:08x} {:08x}".format(ctx_addr(bank, step["prb"], *old),
                                                               ctx_addr(bank, step["prb"], *new)))
            elif "reach" in step:
                out.append("READBACK_REACH {}".format(int(step["reach"])))
            else:
                raise ValueError("unknown readback step {}".format(sorted(keys)))
        return out

    def free_lines(self):
        """Every context of the phase is FREE once its job has left m_llr, and shows its last owner."""
        owners = {}
        for tag, entry in self.jobs.items():
            job = entry["job"]
            if job.get("pass") == 2:
                continue
            for prb in range(job["first_prb"], job["first_prb"] + job["prb_count"]):
                owners[(job["bank"], prb)] = tag
        return ["CTX_STATE {:08x} {:08x} {:08x}".format(ctx_addr(bank, prb), STATES["FREE"], tag)
                for (bank, prb), tag in owners.items()]
