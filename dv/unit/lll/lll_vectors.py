import argparse
import os
import sys

import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.constants import (MAX_LAYERS, MAX_LEVELS, MAX_PORTS, QAM16, QAM64, QAM256, QPSK, RECIP_FRAC, RECIP_W,
                                 R_FRAC)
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

# Only the final size reduction sees the zero diagonal of row 0. Group 2 takes R[0][4] to -60000, so
# group 0 overflows on its own row and sets DEGENERATE too, and R[0][4] leaves as its low 16 bits.
ZERO_ROW_UPPER = [[0, 0, 3000, 0, 0, 0], [0, 1000, 0, 0, 0, 0], [0, 0, 1000, 0, 20000, 0], [0, 0, 0, 1000, 0, 0],
                  [0, 0, 0, 0, 1000, 0], [0, 0, 0, 0, 0, 1000]]

EVENT_ONE_LAYER = 8  # a context of each engine at every slot wait

PHASES = ("random", "interval", "back_to_back", "hard_reset", "datapath_reset", "events")
TIMING_FIELDS = ("levels", "passes", "first_swaps", "later_swaps", "waits", "saturated", "skipped")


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
    if kind == "wide_row":
        return channel.wide_row_channel()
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

def spec(kind, layers, ports, modulation, sigma2, cap, want=None, displacement=None, upper=None):
    return {"kind": kind, "layers": layers, "ports": ports, "modulation": modulation, "sigma2": sigma2,
            "cap": cap, "want": want, "displacement": displacement, "upper": upper}


def meets(want, reduced, events):
    if want is None:
        return True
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

def loop_passes(real, layers, modulation, cap):
    """The k and outcome of every loop pass, replayed on the model's own state: "keep", "swap", "end"
    (a stop on cap, overflow or a degenerate pair) or "saturate" (a stop on a swap that would saturate)."""
    state = lll._State(real, layers, modulation)
    passes = []
    k = 1
    swaps = 0
    while k < state.n:
        if not state.size_reduce_group(k - 1, [k]):
            passes.append((k, "end"))
            break
        r = state.r
        if 3 * r[k - 1][k - 1] ** 2 <= 4 * (r[k - 1][k] ** 2 + r[k][k] ** 2):
            passes.append((k, "keep"))
            k += 1
            continue
        if swaps == int(cap) or r[k - 1][k] ** 2 + r[k][k] ** 2 < lll.RHO2_MIN:
            passes.append((k, "end"))
            break
        if not state.swap(k):
            passes.append((k, "saturate"))
            break
        passes.append((k, "swap"))
        swaps += 1
        k = max(k - 1, 1)
    return passes


def latency_events(passes, reduced, layers):
    """Counts of the events that set the reduction latency (see the testbench for the cycles)."""
    if len(passes) != reduced["iterations"] or [k for k, outcome in passes if outcome == "swap"] != \
            [k for k, _, _ in reduced["rotations"]]:
        raise RuntimeError("loop replay differs from the model")
    waits = 0
    for n, (k, outcome) in enumerate(passes[:-2]):
        if outcome == "swap" and k >= 2 and passes[n + 1][1] == "keep":
            waits += 1
    return {"levels": min(2 * layers, MAX_LEVELS), "passes": len(passes),
            "first_swaps": sum(1 for k, outcome in passes if outcome == "swap" and k == 1),
            "later_swaps": sum(1 for k, outcome in passes if outcome == "swap" and k >= 2),
            "waits": waits, "saturated": int(passes[-1][1] == "saturate") if passes else 0,
            "skipped": sum(1 for j in reduced["skipped"] if j > 0)}


def cost(events):
    """Loop cycles of the events, for the search only. The testbench holds the formula it checks."""
    return (2 * events["passes"] + 20 * events["later_swaps"] + 24 * events["first_swaps"] + 2 * events["waits"]
            + 16 * events["saturated"])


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
            tries = {None: 1, "slow": 8}.get(item["want"], 4)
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
            events = latency_events(loop_passes(real, item["layers"], item["modulation"], item["cap"]), reduced,
                                    item["layers"])
            if meets(item["want"], reduced, events):
                done[n] = {"spec": item, "channel": h, "ctx": ctx, "real": real, "reduced": reduced,
                           "events": events}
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
        phases["random"].append(spec("equal_columns", layers, 2 * layers, modulation, 0, 16, "degenerate"))
    phases["random"] += [spec("equal_columns", 8, 16, QPSK, 16, 16), spec("zero", 4, 4, QAM16, 0, 16),
                         spec("zero", 8, 16, QPSK, 16384, 255), spec("full_scale", 8, 16, QAM64, 0, 16),
                         spec("full_scale", 1, 16, QPSK, 0, 16), spec("rayleigh", 1, 1, QPSK, 65535, 16)]

    # a zero column at sigma^2 = 0, ending both capped and degenerate
    for layers, ports, modulation, cap in ((3, 5, QAM16, 1), (4, 4, QAM64, 2), (6, 12, QPSK, 1), (8, 16, QAM16, 3)):
        phases["random"].append(spec("zero_column", layers, ports, modulation, 0, cap, "cap_degenerate"))

    # a final size reduction that holds rows above 16 bits, at every modulation, which must end without
    # OVERFLOW and CAP
    for modulation in (QPSK, QAM16, QAM64, QAM256):
        phases["random"].append(spec("wide_row", 8, 8, modulation, channel.WIDE_ROW_SIGMA2, 16, "complete"))

    # overflow of an entry or of mu, and of a row with a zero diagonal in the final size reduction
    phases["random"].append(spec("rayleigh", 3, 6, QAM16, 16, 16, "overflow", upper=ZERO_ROW_UPPER))
    phases["random"] += [spec("heavy", 8, 16, QAM256, 16, 16, "overflow"),
                         spec("heavy", 8, 16, QAM64, 16, 255, "overflow"),
                         spec("overflow", 6, 12, QAM256, 0, 1, "overflow"),
                         spec("heavy", 8, 16, QPSK, 16, 255, "overflow"),
                         spec("heavy", 4, 16, QAM16, 16, 16, "overflow"),
                         spec("heavy", 8, 16, QAM64, 16, 16, "overflow", displacement=31000),
                         spec("heavy", 5, 10, QPSK, 164, 16, "overflow", displacement=29000)]
    order = rng.permutation(len(phases["random"]))
    phases["random"] = [phases["random"][n] for n in order]

    # The latency and the interval are measured on the contexts that run the loop longest. The interval
    # phase also holds loops that end on a saturating swap, final groups that overflow and a final size
    # reduction that holds rows above 16 bits, so that their latency is checked like every other.
    for name in ("interval", "back_to_back"):
        phases[name] = [spec("heavy", 8, 16, int(rng.integers(0, 2)), 16, 16, "slow") for _ in range(SLOW_CONTEXTS)]
        phases[name] += random_specs(rng, 8)
    phases["interval"] += [spec("heavy", 8, 16, QAM64, 16, 16, "saturated", displacement=31000),
                           spec("heavy", 5, 10, QPSK, 164, 16, "saturated", displacement=29000),
                           spec("heavy", 8, 16, QAM256, 16, 16, "skipped"),
                           spec("heavy", 8, 16, QAM64, 16, 255, "skipped"),
                           spec("wide_row", 8, 8, QAM256, channel.WIDE_ROW_SIGMA2, 16, "complete")]

    phases["hard_reset"] = random_specs(rng, 12)
    phases["datapath_reset"] = random_specs(rng, 12)

    # The testbench delays each context of this phase to the slot wait it plans, and a one-layer context
    # that waits for no slot meets the unload floor. The last context swaps at k = 1, which the slow
    # channels rarely do.
    for n in range(EVENT_ONE_LAYER):
        phases["events"].append(spec("rayleigh", 1, (1, 2, 4, 16, 3, 8, 12, 1)[n], n % 4,
                                     int(SIGMA2_CODES[n % len(SIGMA2_CODES)]), 16))
    phases["events"].append(spec("heavy", 2, 4, QPSK, 16, 16, "first_swaps"))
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
    record, item_spec = item["ctx"], item["spec"]
    return {"slot": rng.integers(0, 512), "bank": rng.integers(0, 2), "prb": rng.integers(0, 273),
            "layers": item_spec["layers"], "ports": item_spec["ports"], "modulation": item_spec["modulation"],
            "swap_cap": item_spec["cap"], "perm": pack_perm(record["perm"]), "sigma2": record["sigma2"],
            "sigma": record["sigma"], "inv_s2": record["inv_s2"], "error": int(rng.random() < 0.1)}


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


def timing_line(events):
    fields = [events[name] for name in TIMING_FIELDS]
    return hex_word(pack_words(fields, 16), 16 * len(TIMING_FIELDS))


def write(out_dir, rng, phases, items):
    files = {"plan.hex": [], "hdr.hex": [], "hdr_out.hex": [], "in.hex": [], "out.hex": [], "channel.hex": [],
             "extension.hex": [], "timing.hex": []}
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
        files["timing.hex"].append(timing_line(item["events"]))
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
    return ("{} contexts, CAP {cap_reached}, OVERFLOW {overflow}, DEGENERATE {degenerate}, most swaps {}, "
            "most loop passes {}, longest loop at a cap of 16 {} cycles").format(
                len(items), swaps, iterations, longest, **flags)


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
