import argparse
import os
import sys

import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.constants import (MAX_LAYERS, MAX_LEVELS, MAX_PORTS, MOD_BY_NAME, QAM16, QAM64, QAM256, QPSK,
                                 RECIP_FRAC, RECIP_W, R_FRAC)
from tgl_model.detector import prepare_batch
from tgl_model.fixed import recip
from tgl_model.ingress import pack_perm
from tgl_model.pack import complex_word, hex_word, mat_hdr, pack_words

CAPS = (0, 1, 16, 255)
SIGMA2_CODES = (0, 1, 16, 164, 1638, 16384, 65535)
IN_BEAT_W = 520  # kind [518:516], index [515:512], data
OUT_BEAT_W = 532  # status [530:520], kind, index, data
COLUMN_NORM_MAX = 20.0  # keeps R inside S5.10
SLOW_ITERATIONS = 46  # of at most 48 loop passes at 8 layers and a cap of 16
SLOW_CONTEXTS = 24
WORST_DRAWS = 96  # cap-heavy channels searched for the longest latency
WORST_CONTEXTS = 4
GRID_ROUNDS = 3
SIGMA_PART_FRAC = 20

# Given R blocks replace the array's R. Those with a zero or tiny diagonal count as singular.
# Only the final size reduction sees the zero diagonal of row 0. Group 2 takes R[0][4] to -60000, so
# group 0 overflows on its own row and sets DEGENERATE too, and R[0][4] leaves as its low 16 bits.
ZERO_ROW_UPPER = [[0, 0, 3000, 0, 0, 0], [0, 1000, 0, 0, 0, 0], [0, 0, 1000, 0, 20000, 0], [0, 0, 0, 1000, 0, 0],
                  [0, 0, 0, 0, 1000, 0], [0, 0, 0, 0, 0, 1000]]

# The loop keeps every pass, and group 2 of the final size reduction takes R[0][5] to -1000000, past
# 20 bits, so that group is not made.
SKIPPED_UPPER = [[8, 0, 1000, 0, 0, 0], [0, 12, 0, 0, 0, 0], [0, 0, 16, 0, 0, 16000], [0, 0, 0, 24, 0, 0],
                 [0, 0, 0, 0, 32, 0], [0, 0, 0, 0, 0, 48]]

# Nearly rank-deficient bases drawn at random, of which about 3 in 100 had an update or a group that only
# T^-1 stopped. Three layers, where pass 28 cannot reduce column 1 by column 0 with mu = 678, because row 0
# of T^-1 would reach 123277 while T stays within 2816. The clean-up then cannot make group 4 for a T entry
# of 46098, so the loop ends with OVERFLOW.
TINV_LOOP_UPPER = [[14190, -2794, 3570, -2089, 5968, -234], [0, 2, -5, -3, -5, -6], [0, 0, 3, 5, -4, -1],
                   [0, 0, 0, 2, -3, -1], [0, 0, 0, 0, 4, 6], [0, 0, 0, 0, 0, 1]]

# Four layers at a cap of 255. The loop makes 51 swaps, and at pass 101 its clean-up cannot make group 4 for
# T, which ends it. Group 4 of the final size reduction would then take row 4 of T^-1 to 114893 with T in
# range, so it is not made either.
FINAL_TINV_UPPER = [[10952, -5092, 378, -37, 3880, 6632, 1540, -1751], [0, 24508, -4048, 534, -271, 22148, -1030, 8473],
                    [0, 0, 214, -508, 136, 956, 147, 106], [0, 0, 0, 43, -10, -78, -17, -11],
                    [0, 0, 0, 0, 9, 55, 2, 2], [0, 0, 0, 0, 0, 12, -4, -2], [0, 0, 0, 0, 0, 0, 6, -1],
                    [0, 0, 0, 0, 0, 0, 0, 1]]

# Draws a round for a want. An overflow or a clean-up that drops a group comes in about 1 of 150 cap-heavy
# draws.
TRIES = {None: 1, "slow": 8, "overflow": 32, "cleanup_kept": 16, "cleanup_drops": 32, "degenerate_pair": 48}
EVENT_ONE_LAYER = 8  # a context of each engine at every slot wait
SLOT_WAITS = 4

PHASES = ("random", "interval", "back_to_back", "hard_reset", "datapath_reset", "events")

# Four layers on 8 ports, a Rayleigh channel times a unimodular matrix whose codes were perturbed at random
# and rerun on the model until pass 28 of its loop, a swap at k = 2, rotates R[2][7] = -130037 and
# R[3][7] = 21570 into -131082, past the loop's 18 bits. None of 65,536 random draws of cap-heavy, strong,
# nearly rank-deficient and near-full-scale channels at caps 16 and 255 had such a swap. The clean-up that
# follows makes every group, and the loop ends after 15 swaps with no flag set.
SWAP_CLEANUP_CODES = (
    ((-2384, -5026), (-4737, 15112), (4543, 5226), (-341, 744)),
    ((-4651, 13341), (6171, -9510), (3514, -18996), (1249, -1623)),
    ((-3343, -2773), (2999, -1763), (5016, 3426), (443, 575)),
    ((-14086, 1624), (118, -6002), (19583, -4924), (1770, 270)),
    ((-673, -13170), (2691, 500), (3657, 18085), (-1237, 1787)),
    ((2354, -270), (-2928, -3526), (-3223, 904), (-676, 431)),
    ((10857, 1974), (-3697, 9083), (-15076, -1366), (-2024, -1143)),
    ((9167, 5711), (-10212, 2281), (-13641, -6302), (-404, -859)),
)
SWAP_CLEANUP_JOB = {"layers": 4, "ports": 8, "sigma2": 16, "modulation": "64QAM", "cap": 16}

# Six layers at sigma^2 = 0. Dimensions 1 to 10 hold the R of a five-layer channel whose swap at k = 3 of
# pass 27 rotates R[2][7] = -121819 and R[3][7] = -104166 into -148569. Row 0 has a zero diagonal, so it
# never swaps, and its entries of 20000 grow past 16 bits in the loop. The clean-up after that swap then
# cannot make group 0 on its own row nor groups 2 and 1 on rows past 20 bits, and the loop ends with
# OVERFLOW. None of 19,200 perturbed copies of the five-layer channel alone dropped a group there.
SWAP_DROP_UPPER = [
    [0, 20000, 0, 20000, 0, 0, 0, 0, 0, 0, 0, 0],
    [0, 4320, 0, 6231, 1087, 2704, 775, 14385, -8047, 6393, 5104, 0],
    [0, 0, 4320, -1087, 6231, -775, 2704, 8047, 14385, -5104, 6393, 0],
    [0, 0, 0, 2200, 0, 3080, -2504, 6482, -2391, 7318, 1508, 0],
    [0, 0, 0, 0, 2200, 2504, 3080, 2391, 6482, -1508, 7318, 0],
    [0, 0, 0, 0, 0, 11083, 0, 958, 7956, 9330, 14801, 0],
    [0, 0, 0, 0, 0, 0, 11083, -7956, 958, -14801, 9330, 0],
    [0, 0, 0, 0, 0, 0, 0, 445, 0, 1223, -1142, 0],
    [0, 0, 0, 0, 0, 0, 0, 0, 445, 1142, 1223, 0],
    [0, 0, 0, 0, 0, 0, 0, 0, 0, 2015, 0, 0],
    [0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2015, 0],
    [0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 32767],
]

# Given channels, each with its own job, which must meet both conditions whatever the plusargs of the run.
DIRECTED = {"equal_columns_codes": (channel.equal_columns_channel, channel.EQUAL_COLUMNS_JOB),
            "loop_row": (channel.loop_row_channel, channel.LOOP_ROW_JOB),
            "strong_pair": (channel.strong_pair_channel, channel.STRONG_PAIR_JOB),
            "capped_group": (channel.capped_group_channel, channel.CAPPED_GROUP_JOB),
            "wide_row": (channel.wide_row_channel, {"layers": 8, "ports": 8, "sigma2": channel.WIDE_ROW_SIGMA2,
                                                    "modulation": "256QAM", "cap": 16}),
            "one_cleanup": (channel.one_cleanup_channel, channel.ONE_CLEANUP_JOB),
            "d_saturated": (channel.d_saturated_channel, channel.D_SATURATED_JOB),
            "diagonal_round": (channel.diagonal_round_channel, channel.DIAGONAL_ROUND_JOB),
            "swap_cleanup": (lambda: channel.directed_channel(SWAP_CLEANUP_CODES), SWAP_CLEANUP_JOB),
            "correlated_three": (channel.correlated_three_channel, channel.CORRELATED_THREE_JOB),
            "full_rank_zero": (channel.full_rank_zero_channel, channel.FULL_RANK_ZERO_JOB)}


# CHANNELS

def unimodular(rng, layers, steps, reach):
    """Complex unimodular matrix from random column additions with Gaussian-integer multipliers."""
    u = np.eye(layers, dtype=complex)
    if layers < 2:
        return u
    for _ in range(steps):
        a, b = rng.choice(layers, 2, replace=False)
        u[:, a] += complex(rng.integers(-reach, reach + 1), rng.integers(-reach, reach + 1)) * u[:, b]
    return u


def draw_channel(rng, kind, layers, ports):
    if kind in DIRECTED:
        return DIRECTED[kind][0]()
    if kind == "overflow":
        return channel.pad_channel(*channel.quantize(channel.overflow_channel(rng, ports, layers)))
    h = channel.rayleigh(rng, ports, layers)
    if kind == "heavy":
        h = h @ unimodular(rng, layers, 8, 2)
    elif kind == "equal_columns" and layers >= 2:
        h[:, 1] = h[:, 0]
    elif kind == "zero":
        h[:] = 0
    elif kind == "full_scale":
        h = 15.99 * np.sign(h.real) + 15.99j * np.sign(h.imag)
    elif kind == "zero_column" and layers >= 2:
        h[:, 1] = 0
    if kind != "full_scale":
        norm = np.sqrt((np.abs(h) ** 2).sum(axis=0)).max()
        if norm > COLUMN_NORM_MAX:
            h = h * (COLUMN_NORM_MAX / norm)
    return channel.pad_channel(*channel.quantize(h))


# CONTEXTS

def spec(kind, layers, ports, modulation, sigma2, cap, want=None, displacement=None, upper=None, directed=False):
    return {"kind": kind, "layers": layers, "ports": ports, "modulation": modulation, "sigma2": sigma2,
            "cap": cap, "want": want, "displacement": displacement, "upper": upper, "directed": directed}


def given_spec(kind, want=None):
    job = DIRECTED[kind][1]
    return spec(kind, job["layers"], job["ports"], MOD_BY_NAME[job["modulation"]], job["sigma2"], job["cap"], want,
                directed=True)


def meets(want, reduced, events):
    if want is None:
        return True
    if isinstance(want, tuple):
        return all(meets(part, reduced, events) for part in want)
    if want == "cleanup_kept":
        return events["cleanups"] > events["cleanup_drops"]
    if want == "degenerate_pair":
        return reduced["end"] == "degenerate"
    if want == "cap_dropped":
        return bool(reduced["cap_reached"]) and bool(reduced["skipped"])
    if want == "slow":
        return reduced["iterations"] >= SLOW_ITERATIONS and not reduced["overflow"]
    if want == "cap_degenerate":
        return bool(reduced["cap_reached"]) and bool(reduced["degenerate"])
    if want == "complete":
        return not reduced["overflow"] and not reduced["cap_reached"]
    if want in events:
        return events[want] > 0
    return bool(reduced[want])


# LOOP EVENTS

PASS_CODES = {"keep": 0, "swap": 1, "cap": 2, "degenerate": 3, "size_cleanup": 4, "swap_cleanup": 5,
              "size_overflow": 6, "swap_overflow": 7}
PASS_SCALED = 1 << 8  # swap with rho2 below 2^10
PASS_D_SATURATED = 1 << 9  # swap whose rotation saturates d
PASS_CLEANUP_DROP = 1 << 10  # clean-up with a group not made, which ends the loop
MAX_TRACE = 1 << 16


class _Replay(lll._State):
    """The model's state, counting the updates and groups that T^-1 alone leaves unmade."""

    def __init__(self, real, layers, modulation):
        super().__init__(real, layers, modulation)
        self.tinv_refusals = 0

    def _integers_fit(self, new_t, new_tinv):
        t_fits = all(abs(v) <= lll.T_MAX for column in new_t for v in column)
        tinv_fits = all(abs(v) <= lll.T_MAX for v in new_tinv)
        if t_fits and not tinv_fits:
            self.tinv_refusals += 1
        return t_fits and tinv_fits


def loop_trace(real, layers, modulation, reduced):
    """The model's passes replayed on its own state, one word a pass: k in [3:0], the outcome in [7:4]
    and the flags above, and the updates and groups, the final ones included, that T^-1 alone left
    unmade. The replay also gives what the model does not list per swap."""
    state = _Replay(real, layers, modulation)
    words = []
    k = 1
    for number, (k_model, outcome) in enumerate(reduced["passes"]):
        if k_model != k:
            raise RuntimeError("pass {} of the model at k = {}, the replay is at {}".format(number, k_model, k))
        flags = 0
        made = state.size_reduce_group(k - 1, [k])
        if made != (not outcome.startswith("size_")):
            raise RuntimeError("pass {}: size reduction {} against the model's {}".format(number, made, outcome))
        if outcome in ("swap", "swap_cleanup", "swap_overflow"):
            a, c = state.r[k - 1][k], state.r[k][k]
            if a * a + c * c < lll.RHO2_MIN:
                flags |= PASS_SCALED
            saturated = state.d_saturated
            state.d_saturated = False
            if state.swap(k) != (outcome == "swap"):
                raise RuntimeError("pass {}: swap differs from the model's {}".format(number, outcome))
            if state.d_saturated:
                flags |= PASS_D_SATURATED
            state.d_saturated |= saturated
        if outcome.endswith("_cleanup") and state.cleanup():
            flags |= PASS_CLEANUP_DROP
        words.append(k | (PASS_CODES[outcome] << 4) | flags)
        if outcome == "keep":
            k += 1
        elif outcome == "swap":
            k = max(k - 1, 1)
    if state.rotations != list(reduced["rotations"]):
        raise RuntimeError("replayed swaps differ from the model")
    if state.final_groups() != list(reduced["skipped"]):
        raise RuntimeError("replayed final groups differ from the model")
    return words, state.tinv_refusals


def latency_events(words, reduced, layers):
    """Counts of the events that set the reduction latency. The testbench walks the passes itself."""
    outcomes = [(word & 15, (word >> 4) & 15, word) for word in words]
    swap = PASS_CODES["swap"]
    waits = sum(1 for n, (k, outcome, _) in enumerate(outcomes[:-1])
                if outcome == swap and k >= 2 and outcomes[n + 1][1] == PASS_CODES["keep"])
    return {"levels": min(2 * layers, MAX_LEVELS), "passes": len(words),
            "first_swaps": sum(1 for k, outcome, _ in outcomes if outcome == swap and k == 1),
            "later_swaps": sum(1 for k, outcome, _ in outcomes if outcome == swap and k >= 2),
            "waits": waits,
            "saturated": sum(1 for _, outcome, _ in outcomes
                             if outcome in (PASS_CODES["swap_cleanup"], PASS_CODES["swap_overflow"])),
            "cleanups": sum(1 for _, outcome, _ in outcomes
                            if outcome in (PASS_CODES["size_cleanup"], PASS_CODES["swap_cleanup"])),
            "cleanup_drops": sum(1 for *_, word in outcomes if word & PASS_CLEANUP_DROP),
            "scaled_swaps": sum(1 for *_, word in outcomes if word & PASS_SCALED),
            "d_saturated": sum(1 for *_, word in outcomes if word & PASS_D_SATURATED),
            "skipped": sum(1 for j in reduced["skipped"] if j > 0)}


def cost(events):
    """Loop cycles of the events, for the search only. The testbench holds the formula it checks."""
    return (2 * events["passes"] + 14 * events["later_swaps"] + 18 * events["first_swaps"] + 2 * events["waits"]
            + 10 * events["saturated"] + (4 * events["levels"] + 6) * events["cleanups"] - 4 * events["cleanup_drops"])


def build(rng, specs):
    """Model contexts for a list of specs. A spec with a wanted status flag is redrawn until the model
    shows that flag, so the run always holds the cases it was planned with."""
    done = [None] * len(specs)
    for _ in range(40):
        todo = [n for n, item in enumerate(specs) if done[n] is None]
        if not todo:
            return done
        draws = []
        for n in todo:
            item = specs[n]
            tries = 1 if item["kind"] in DIRECTED else TRIES.get(item["want"], 4)
            for _ in range(tries):
                draws.append((n, draw_channel(rng, item["kind"], item["layers"], item["ports"])))
        contexts = prepare_batch([h for _, h in draws], [specs[n]["sigma2"] for n, _ in draws],
                                 [specs[n]["layers"] for n, _ in draws], [specs[n]["ports"] for n, _ in draws])
        for (n, h), ctx in zip(draws, contexts):
            if done[n] is not None:
                continue
            item = specs[n]
            real = prep.real_form(ctx)
            # A displacement near full scale makes the first swap's rotation saturate it.
            if item["displacement"] is not None:
                real["d"] = np.array([item["displacement"] * (1 if n % 3 else -1) for n in range(16)],
                                     dtype=np.int64)
            # A given R replaces the array's, so R no longer matches the channel. Use it only where the
            # reduction overflows, because the monitor then leaves out the check against the channel.
            if item["upper"] is not None:
                size = len(item["upper"])
                real["r"] = np.array(real["r"], dtype=np.int64)
                real["r"][:size, :size] = np.array(item["upper"], dtype=np.int64)
                real["recip"] = np.array([recip(int(v), R_FRAC, RECIP_FRAC, RECIP_W) for v in np.diagonal(real["r"])],
                                         dtype=np.int64)
            reduced = lll.reduce(real, item["layers"], item["modulation"], item["cap"])
            trace, tinv_refusals = loop_trace(real, item["layers"], item["modulation"], reduced)
            events = dict(latency_events(trace, reduced, item["layers"]), tinv_over=tinv_refusals)
            if meets(item["want"], reduced, events):
                done[n] = {"spec": item, "channel": h, "ctx": ctx, "real": real, "reduced": reduced,
                           "trace": trace, "events": events}
    missing = [specs[n] for n, item in enumerate(done) if item is None]
    raise RuntimeError("no channel found for {}".format(missing))


def worst(rng, draws, keep):
    """The contexts of the longest loops among many cap-heavy draws at 8 layers and the default cap."""
    kinds = [spec("heavy", 8, 16, int(rng.integers(0, 4)), int(rng.choice([0, 16, 164])), 16) for _ in range(draws)]
    items = build(rng, kinds)
    items.sort(key=lambda item: -cost(item["events"]))
    return items[:keep]


def random_specs(rng, count):
    out = []
    for n in range(count):
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        ports = int(rng.integers(layers, MAX_PORTS + 1))
        out.append(spec("rayleigh", layers, ports, int(rng.integers(0, 4)),
                        int(SIGMA2_CODES[n % len(SIGMA2_CODES)]), int(CAPS[n % len(CAPS)])))
    return out


def plan(rng):
    phases = {name: [] for name in PHASES}

    # every layer count and modulation, noise from zero to large, every cap
    grid = []
    for _ in range(GRID_ROUNDS):
        for layers in range(1, MAX_LAYERS + 1):
            for modulation in (QPSK, QAM16, QAM64, QAM256):
                n = len(grid)
                grid.append(spec("rayleigh", layers, int(rng.integers(layers, MAX_PORTS + 1)), modulation,
                                 int(SIGMA2_CODES[n % len(SIGMA2_CODES)]), int(CAPS[(n + layers) % len(CAPS)])))
    phases["random"] += grid

    # cap-heavy channels, the cap reached at 0, 1 and 16
    for cap in (0, 1, 16):
        for layers, modulation in ((8, QPSK), (8, QAM16), (7, QAM64), (6, QPSK), (3, QPSK)):
            phases["random"].append(spec("heavy", layers, 16, modulation, 16, cap, "cap_reached"))
    for layers in range(2, MAX_LAYERS + 1):
        phases["random"].append(spec("heavy", layers, 16, int(rng.integers(0, 4)), int(rng.choice([0, 16, 1638])),
                                     int(rng.choice(CAPS))))
    phases["random"] += [spec("heavy", 8, 16, QPSK, 16, 255), spec("heavy", 8, 12, QAM16, 164, 255),
                         spec("heavy", 4, 8, QPSK, 0, 16), spec("heavy", 2, 2, QPSK, 0, 16)]

    # rank-deficient at sigma^2 = 0 and other corners
    for layers, modulation in ((2, QPSK), (3, QAM16), (4, QAM64), (5, QPSK), (8, QAM256), (8, QAM16)):
        phases["random"].append(spec("equal_columns", layers, 2 * layers, modulation, 0, 16))
        phases["random"].append(spec("zero_column", layers, 2 * layers, modulation, 0, 16, "degenerate"))
    phases["random"].append(spec("equal_columns", 2, 4, QPSK, 0, 16, "degenerate_pair"))
    phases["random"] += [spec("equal_columns", 8, 16, QPSK, 16, 16), spec("zero", 4, 4, QAM16, 0, 16),
                         spec("zero", 8, 16, QPSK, 16384, 255), spec("full_scale", 8, 16, QAM64, 0, 16),
                         spec("full_scale", 1, 16, QPSK, 0, 16), spec("rayleigh", 1, 1, QPSK, 65535, 16)]

    # a zero column at sigma^2 = 0, ending both capped and degenerate
    for layers, ports, modulation, cap in ((3, 5, QAM16, 1), (4, 4, QAM64, 2), (6, 12, QPSK, 1), (8, 16, QAM16, 3)):
        phases["random"].append(spec("zero_column", layers, ports, modulation, 0, cap, "cap_degenerate"))

    # a final size reduction that holds rows above 16 bits, at every modulation, which must end without
    # OVERFLOW and CAP
    for modulation in (QPSK, QAM16, QAM64, QAM256):
        phases["random"].append(spec("wide_row", 8, 8, modulation, channel.WIDE_ROW_SIGMA2, 16, "complete",
                                     directed=True))

    # overflow of an entry, of a row with a zero diagonal in the final size reduction and of T^-1 in the loop
    phases["random"].append(spec("rayleigh", 3, 6, QAM16, 0, 16, "overflow", upper=ZERO_ROW_UPPER))
    phases["random"].append(spec("rayleigh", 3, 6, QAM64, 16, 16, ("tinv_over", "overflow"), upper=TINV_LOOP_UPPER))
    phases["random"] += [spec("heavy", 8, 16, QPSK, 16, 255, "overflow"),
                         spec("heavy", 4, 16, QAM16, 16, 16, "overflow"),
                         spec("heavy", 8, 16, QAM64, 16, 16, "overflow", displacement=31000),
                         spec("heavy", 5, 10, QPSK, 164, 16, "overflow", displacement=29000)]
    order = rng.permutation(len(phases["random"]))
    phases["random"] = [phases["random"][n] for n in order]

    # The latency and the interval are measured on the contexts that run the loop longest. The interval
    # phase also holds the directed channels, swaps that saturate d or leave the loop's words, clean-ups
    # that keep and drop their groups, and final groups that overflow, so that their latency is checked
    # like every other.
    for name in ("interval", "back_to_back"):
        phases[name] = [spec("heavy", 8, 16, int(rng.integers(0, 2)), 16, 16, "slow") for _ in range(SLOW_CONTEXTS)]
        phases[name] += random_specs(rng, 8)
    phases["interval"] += [given_spec("equal_columns_codes", ("complete", "scaled_swaps")),
                           given_spec("loop_row", "complete"),
                           given_spec("strong_pair", "complete"),
                           given_spec("capped_group", "cap_reached"),
                           given_spec("wide_row", "complete"),
                           given_spec("one_cleanup", ("complete", "cleanups")),
                           given_spec("d_saturated", "d_saturated"),
                           given_spec("diagonal_round", "complete"),
                           given_spec("swap_cleanup", ("complete", "saturated", "cleanup_kept")),
                           given_spec("correlated_three", "complete"),
                           given_spec("full_rank_zero", "complete"),
                           spec("rayleigh", 6, 12, QPSK, 0, 16, ("saturated", "cleanup_drops"),
                                upper=SWAP_DROP_UPPER),
                           spec("heavy", 8, 16, QAM64, 16, 16, "d_saturated", displacement=31000),
                           spec("heavy", 5, 10, QPSK, 164, 16, "d_saturated", displacement=29000),
                           spec("heavy", 3, 6, QAM16, 16, 16, "cleanup_kept"),
                           spec("heavy", 8, 16, QPSK, 16, 255, "cleanup_kept"),
                           spec("heavy", 4, 16, QAM16, 16, 16, "cleanup_drops"),
                           spec("rayleigh", 3, 6, QAM256, 0, 16, "skipped", upper=SKIPPED_UPPER),
                           spec("rayleigh", 3, 6, QPSK, 16, 16, ("tinv_over", "overflow"), upper=TINV_LOOP_UPPER),
                           spec("rayleigh", 4, 8, QAM16, 0, 255, ("tinv_over", "overflow"), upper=FINAL_TINV_UPPER)]

    phases["hard_reset"] = random_specs(rng, 12)
    phases["datapath_reset"] = random_specs(rng, 12)

    # The testbench delays each context of this phase to the slot wait it plans, and a one-layer context
    # that waits for no slot meets the unload floor. The last context swaps at k = 1, which the slow
    # channels rarely do.
    for n in range(EVENT_ONE_LAYER):
        phases["events"].append(spec("rayleigh", 1, (1, 2, 4, 16, 3, 8, 12, 1)[n], n % 4,
                                     int(SIGMA2_CODES[n % len(SIGMA2_CODES)]), 16))
    phases["events"].append(spec("heavy", 2, 4, QPSK, 16, 16, "first_swaps"))
    # The testbench plans the slot wait of the clean-up of these instead, one of each.
    phases["events"] += [given_spec("one_cleanup", ("complete", "cleanups")) for _ in range(SLOT_WAITS)]
    return phases


# EXTENDED CHANNEL

def real_form(matrix):
    """Interleaved real form of a complex matrix, as the real R and Q are built."""
    rows, columns = matrix.shape
    out = np.zeros((2 * rows, 2 * columns))
    out[0::2, 0::2] = matrix.real
    out[0::2, 1::2] = -matrix.imag
    out[1::2, 0::2] = matrix.imag
    out[1::2, 1::2] = matrix.real
    return out


def sigma_part(item):
    """Q2^T sigma I of the double-precision QR of [H; sigma I], carried through the model's swaps.

    With Hbar = Qf Rf, Q2 = sigma Rf^-1, so the product is sigma^2 Rf^-H, and Rf is the Cholesky
    factor of H^H H + sigma^2 I. The array keeps no rows of Q for it.
    """
    ctx, layers = item["ctx"], item["spec"]["layers"]
    n = 2 * layers
    out = np.zeros((MAX_LEVELS, MAX_LEVELS))
    sigma2 = (ctx["sigma"] / 16384.0) ** 2
    if sigma2 == 0:
        return out
    h = ((ctx["h_re"] + 1j * ctx["h_im"]) / 2048.0)[:, :layers]
    rf = np.linalg.cholesky(h.conj().T @ h + sigma2 * np.eye(layers)).conj().T
    part = real_form(sigma2 * np.linalg.inv(rf).conj().T)
    for k, cg, sg in item["reduced"]["rotations"]:
        step = np.eye(n)
        step[k - 1:k + 1, k - 1:k + 1] = np.array([[cg, sg], [sg, -cg]]) / 16384.0
        part = step @ part
    out[:n, :n] = part
    return out


def sigma_part_line(item):
    codes = np.round(sigma_part(item) * (1 << SIGMA_PART_FRAC)).astype(np.int64)
    return hex_word(pack_words(codes.reshape(-1), 32), MAX_LEVELS * MAX_LEVELS * 32)


# FILES

def header_fields(rng, item):
    """A directed context comes in without the error mark, so that the testbench sees a dropped group."""
    record, item_spec = item["ctx"], item["spec"]
    return {"slot": rng.integers(0, 512), "bank": rng.integers(0, 2), "prb": rng.integers(0, 273),
            "layers": item_spec["layers"], "ports": item_spec["ports"], "modulation": item_spec["modulation"],
            "swap_cap": item_spec["cap"], "perm": pack_perm(record["perm"]), "sigma2": record["sigma2"],
            "sigma": record["sigma"], "inv_s2": record["inv_s2"],
            "error": int(rng.random() < 0.1 and not item_spec["directed"])}


def out_header(fields, reduced):
    """The header leaves with the error mark set when the final size reduction dropped a group."""
    return dict(fields, error=fields["error"] | int(lll.marks_error(reduced)))


def beat_line(kind, index, data, status=None):
    word = (prep.PREP_KIND[kind] << 516) | (index << 512) | data
    if status is None:
        return hex_word(word, IN_BEAT_W)
    return hex_word(word | (status << 520), OUT_BEAT_W)


def channel_lines(item):
    """The sorted channel rows as the QR array received them, eight complex words per port."""
    h_re, h_im = item["ctx"]["h_re"], item["ctx"]["h_im"]
    return [hex_word(pack_words([complex_word(h_re[k][j], h_im[k][j]) for j in range(MAX_LAYERS)], 32), 256)
            for k in range(MAX_PORTS)]


def timing_line(item, first_pass):
    """levels [15:0], passes [31:16], index of the first pass in passes.hex [63:32], directed [71:64], final
    groups above group 0 not made [79:72], a singular basis [80], an update or group not made because T^-1
    would leave its range [81] and a group not made in a clean-up or in the final size reduction [82]."""
    events, reduced = item["events"], item["reduced"]
    singular = lll.singular(item["real"]["r"], events["levels"])
    dropped = bool(reduced["skipped"]) or bool(reduced["cleanup_skipped"])
    word = (events["levels"] | (events["passes"] << 16) | (first_pass << 32)
            | (int(item["spec"]["directed"]) << 64) | (events["skipped"] << 72) | (int(singular) << 80)
            | (int(events["tinv_over"] > 0) << 81) | (int(dropped) << 82))
    return hex_word(word, 88)


def write(out_dir, rng, phases, items):
    files = {"plan.hex": [], "hdr.hex": [], "hdr_out.hex": [], "in.hex": [], "out.hex": [], "channel.hex": [],
             "extension.hex": [], "timing.hex": [], "passes.hex": []}
    files["plan.hex"] = ["{:08x}".format(len(phases[name])) for name in PHASES]
    for item in items:
        reduced = item["reduced"]
        status = prep.status_word(reduced)
        fields = header_fields(rng, item)
        files["hdr.hex"].append(hex_word(mat_hdr(fields), 120))
        files["hdr_out.hex"].append(hex_word(mat_hdr(out_header(fields, reduced)), 120))
        files["in.hex"] += [beat_line(kind, index, data) for kind, index, data in prep.qr_beats(item["real"])]
        files["out.hex"] += [beat_line(kind, index, data, status)
                             for kind, index, data in prep.lll_beats(reduced)]
        files["channel.hex"] += channel_lines(item)
        files["extension.hex"].append(sigma_part_line(item))
        files["timing.hex"].append(timing_line(item, len(files["passes.hex"])))
        files["passes.hex"] += ["{:04x}".format(word) for word in item["trace"]]
    if len(files["passes.hex"]) > MAX_TRACE:
        raise RuntimeError("{} loop passes, more than the testbench holds".format(len(files["passes.hex"])))
    os.makedirs(out_dir, exist_ok=True)
    for name, lines in files.items():
        with open(os.path.join(out_dir, name), "w") as handle:
            handle.write("".join(line + "\n" for line in lines))


def summary(items):
    flags = {"cap_reached": 0, "overflow": 0, "degenerate": 0}
    for item in items:
        for name in flags:
            flags[name] += int(bool(item["reduced"][name]))
    swaps = max(item["reduced"]["swaps"] for item in items)
    iterations = max(item["reduced"]["iterations"] for item in items)
    longest = max(cost(item["events"]) for item in items if item["spec"]["cap"] <= 16)
    counts = {name: sum(int(item["events"][name] > 0) for item in items)
              for name in ("saturated", "cleanups", "cleanup_drops", "scaled_swaps", "d_saturated", "tinv_over")}
    return ("{} contexts, CAP {cap_reached}, OVERFLOW {overflow}, DEGENERATE {degenerate}, updates or groups "
            "not made for T^-1 {tinv_over}, most swaps {}, "
            "most loop passes {}, longest loop at a cap of 16 {} cycles, with swaps beyond the words {saturated}, "
            "clean-ups {cleanups}, clean-ups that drop a group {cleanup_drops}, scaled swaps {scaled_swaps}, "
            "saturated d {d_saturated}").format(
                len(items), swaps, iterations, longest, **flags, **counts)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    phases = plan(rng)
    built = {name: build(rng, phases[name]) for name in PHASES if name != "events"}
    built["interval"] += worst(rng, WORST_DRAWS, WORST_CONTEXTS)
    # The event phase draws its channels from a generator of its own, so the other phases do not
    # depend on it.
    built["events"] = build(np.random.default_rng([args.seed, 1]), phases["events"])
    items = [item for name in PHASES for item in built[name]]
    write(args.out, rng, built, items)
    print(summary(items))
    return 0


if __name__ == "__main__":
    sys.exit(main())
