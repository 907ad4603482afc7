import argparse
import sys

import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.constants import MAX_LAYERS, MAX_PORTS, QAM64, QAM256
from tgl_model.detector import prepare_batch

LAYERS = 8
PORTS = 8
BATCH = 500

# The wide population steps through every layer count from 2, both port counts, every modulation and
# these sigma^2 codes, from 0 and the smallest code up to 518 (15 dB), one draw for each in turn.
WIDE_LAYERS = (2, 3, 4, 5, 6, 7, 8)
WIDE_PORTS = (8, 16)
WIDE_MODULATIONS = (0, 1, 2, 3)
WIDE_SIGMA2_CODES = (0, 1, 2, 4, 8, 16, 32, 64, 164, 518)
UNIMODULAR_STEPS = 24

# The limit behind an OVERFLOW. In the loop with no clean-up left: mu, a word of R in a size reduction, a
# rotated word of R or a new diagonal in a swap, T or Tinv. Then a group of the clean-up that ended the loop or
# of the final size reduction: mu, T, Tinv, a row above the group (20 bits) or its own row (16 bits). Last, a
# saturated d, which stops nothing.
GROUP_LIMITS = ("mu", "t", "tinv", "r", "row")
LIMITS = (("loop_mu", "loop_r", "swap_r", "swap_diagonal", "loop_t", "loop_tinv")
          + tuple("cleanup_" + limit for limit in GROUP_LIMITS) + tuple("final_" + limit for limit in GROUP_LIMITS)
          + ("d",))

# The limits of the formats that the numerics note lists, each with the causes that reach it. They name the
# cause of a break and excuse nothing.
NOTE_LIMITS = {
    "r_words": ("loop_r", "swap_r", "swap_diagonal", "cleanup_r", "final_r"),
    "transform": ("loop_mu", "loop_t", "loop_tinv", "cleanup_mu", "cleanup_t", "cleanup_tinv"),
}
LIFTED_W = 64  # words of a rerun with the limits lifted


# POPULATIONS

def eight_by_eight(rng, start, size):
    snr_db = rng.uniform(15.0, 35.0, size)
    channels = [channel.pad_channel(*channel.quantize(channel.rayleigh(rng, PORTS, LAYERS))) for _ in range(size)]
    sigma2 = [channel.quantize_sigma2(10 ** (-snr / 10)) for snr in snr_db]
    modulations = [QAM64 if (start + index) % 2 == 0 else QAM256 for index in range(size)]
    return channels, sigma2, [LAYERS] * size, [PORTS] * size, modulations


def wide_shape(index):
    """(layers, ports, modulation, sigma^2 code) of draw index of the wide population."""
    index, layers = divmod(index, len(WIDE_LAYERS))
    index, ports = divmod(index, len(WIDE_PORTS))
    index, modulation = divmod(index, len(WIDE_MODULATIONS))
    sigma2 = index % len(WIDE_SIGMA2_CODES)
    return WIDE_LAYERS[layers], WIDE_PORTS[ports], WIDE_MODULATIONS[modulation], WIDE_SIGMA2_CODES[sigma2]


def wide(rng, start, size):
    shapes = [wide_shape(start + index) for index in range(size)]
    channels = [channel.pad_channel(*channel.quantize(channel.rayleigh(rng, ports, layers)))
                for layers, ports, _, _ in shapes]
    layers, ports, modulations, sigma2 = (list(column) for column in zip(*shapes))
    return channels, sigma2, layers, ports, modulations


def shapes(rng, size, fewest_layers=1):
    layers = [int(v) for v in rng.integers(fewest_layers, MAX_LAYERS + 1, size)]
    ports = [int(rng.integers(count, MAX_PORTS + 1)) for count in layers]
    return layers, ports


def uniform(rng, start, size):
    layers, ports = shapes(rng, size)
    channels = [channel.pad_channel(*rng.integers(-32768, 32768, (2, rows, count)))
                for count, rows in zip(layers, ports)]
    sigma2 = [int(v) for v in rng.integers(1, 65536, size)]
    return channels, sigma2, layers, ports, [int(v) for v in rng.integers(0, 4, size)]


def fullscale(rng, start, size):
    layers, ports = shapes(rng, size)
    channels = []
    for count, rows in zip(layers, ports):
        h = 32767 * rng.uniform(0.9, 1.0, (rows, count)) * np.exp(2j * np.pi * rng.random((rows, count)))
        channels.append(channel.pad_channel(np.round(h.real).astype(np.int64), np.round(h.imag).astype(np.int64)))
    sigma2 = [int(v) for v in rng.integers(1, 65536, size)]
    return channels, sigma2, layers, ports, [int(v) for v in rng.integers(0, 4, size)]


def equal(rng, start, size):
    layers, ports = shapes(rng, size, fewest_layers=2)
    channels = []
    for count, rows in zip(layers, ports):
        h = channel.rayleigh(rng, rows, count)
        first, second = rng.choice(count, 2, replace=False)
        h[:, second] = h[:, first]
        channels.append(channel.pad_channel(*channel.quantize(h)))
    sigma2 = [int(v) for v in rng.integers(1, 17, size)]
    return channels, sigma2, layers, ports, [int(v) for v in rng.integers(0, 4, size)]


def equal_zero(rng, start, size):
    channels, _, layers, ports, modulations = equal(rng, start, size)
    return channels, [0] * size, layers, ports, modulations


def correlated(rng, start, size):
    layers, ports = shapes(rng, size)
    channels = []
    for count, rows in zip(layers, ports):
        first = rng.uniform(0.2, 0.85) * (rng.standard_normal(rows) + 1j * rng.standard_normal(rows))
        h = np.empty((rows, count), dtype=complex)
        h[:, 0] = first
        for layer in range(1, count):
            spread = rng.uniform(0.02, 0.22)
            own = spread * (rng.standard_normal(rows) + 1j * rng.standard_normal(rows))
            h[:, layer] = rng.choice((-1.0, 1.0)) * first + own
        channels.append(channel.pad_channel(*channel.quantize(h)))
    sigma2 = [int(v) for v in rng.integers(1, 601, size)]
    return channels, sigma2, layers, ports, [int(v) for v in rng.integers(0, 4, size)]


def unimodular(rng, start, size):
    """Integer channels of up to 100 codes an entry, each times a unimodular matrix of 24 random column steps
    with multipliers of -3 to 3, drawn again until the product fits the 16-bit codes."""
    layers, ports = shapes(rng, size, fewest_layers=3)
    channels = []
    for count, rows in zip(layers, ports):
        while True:
            h = rng.integers(-100, 101, (rows, count)) + 1j * rng.integers(-100, 101, (rows, count))
            u = np.eye(count, dtype=np.int64)
            for _ in range(UNIMODULAR_STEPS):
                target, source = rng.choice(count, 2, replace=False)
                u[:, target] += int(rng.integers(-3, 4)) * u[:, source]
            product = h @ u
            if max(np.abs(product.real).max(), np.abs(product.imag).max()) <= 32767:
                break
        channels.append(channel.pad_channel(product.real.astype(np.int64), product.imag.astype(np.int64)))
    return channels, [1] * size, layers, ports, [int(v) for v in rng.integers(0, 4, size)]


POPULATIONS = {"8x8": eight_by_eight, "wide": wide, "uniform": uniform, "fullscale": fullscale, "equal": equal,
               "equal_zero": equal_zero, "correlated": correlated, "unimodular": unimodular}


# CONDITIONS

def size_breaks(reduced, n, singular_basis):
    dropped = reduced["skipped"] or reduced["cleanup_skipped"]
    if lll.singular_excuse(singular_basis, reduced) or (reduced["cap_reached"] and dropped):
        return False
    r = reduced["r"]
    return any(abs(int(r[j][k])) > r[j][j] / 2 + r[j][j] / 64 + 2 for j in range(n) for k in range(j + 1, n))


def lovasz_breaks(reduced, n, singular_basis):
    if reduced["cap_reached"] or lll.singular_excuse(singular_basis, reduced):
        return False
    r = [[int(v) for v in row] for row in reduced["r"]]
    return any(64 * 3 * r[k - 1][k - 1] ** 2 > 64 * 4 * (r[k - 1][k] ** 2 + r[k][k] ** 2) + r[k - 1][k - 1] ** 2
               + 64 * 256 for k in range(1, n))


# WIDEST VALUES AND REFUSED UPDATES

def upper_max(state):
    return max(abs(state.r[i][k]) for i in range(state.n) for k in range(i + 1, state.n))


def refusal(state, j, columns, final):
    """The first limit that a refused group exceeds, in the order of the model's checks, found again from
    the state that the group left unchanged."""
    mus = state._mus(j, columns)
    if any(abs(mu) > lll.MU_MAX for _, mu in mus):
        return "mu"
    new_r, new_t, new_tinv = state._updates(j, mus)
    if final:
        if any(not lll._fits(v, lll.FINAL_R_W) for column in new_r for v in column[:j]):
            return "r"
        row = {k: state.r[j][k] for k in columns}
        for (k, _), column in zip(mus, new_r):
            row[k] = column[j]
        if any(not lll._r_fits(v) for v in row.values()):
            return "row"
    elif any(not lll._fits(v, lll.LOOP_R_W) for column in new_r for v in column):
        return "r"
    if any(abs(v) > lll.T_MAX for column in new_t for v in column):
        return "t"
    if any(abs(v) > lll.T_MAX for v in new_tinv):
        return "tinv"
    raise RuntimeError("group {} refused within every limit".format(j))


def swap_refusal(state, k):
    """swap_r when a rotated R entry leaves the loop's words, else swap_diagonal."""
    cg, sg = lll.givens(state.r[k - 1][k], state.r[k][k])
    for column in range(k - 1, state.n):
        source = k if column == k - 1 else (k - 1 if column == k else column)
        if not all(lll._fits(v, lll.LOOP_R_W) for v in lll._rotate(cg, sg, state.r[k - 1][source],
                                                                     state.r[k][source])):
            return "swap_r"
    return "swap_diagonal"


class Widest:
    """Largest |mu| of every size reduction, largest |R| above the diagonal after each step of the loop and
    each group of a clean-up or of the final size reduction, and the limits that refused an update, in order,
    as (phase, limit) with phase loop, cleanup or final. With every_step set, also the largest |T| and |Tinv|
    after each step.

    The model's state class is wrapped for the run, so the figures come from the updates it makes. Set
    figures before each reduction, and clear refused.
    """

    def __init__(self):
        self.figures = None
        self.refused = []
        self.every_step = False
        self.phase = "loop"
        self._loop = lll._State.size_reduce_group
        self._final = lll._State.final_group
        self._swap = lll._State.swap
        self._cleanup = lll._State.cleanup

    def start(self, figures):
        self.figures = figures
        self.refused = []
        self.phase = "loop"

    def __enter__(self):
        widest = self

        def mus(state, j, columns):
            if state.r[j][j] != 0:
                for k in columns:
                    mu = (state.r[j][k] * state.recip[j] + lll.MU_HALF) >> lll.MU_FRAC
                    widest.figures["mu_max"] = max(widest.figures["mu_max"], abs(mu))

        def made(state, done, cause, key, phase):
            widest.figures[key] = max(widest.figures[key], upper_max(state))
            if widest.every_step:
                widest.figures["t_max"] = max([widest.figures["t_max"]] + [abs(v) for row in state.t for v in row])
                widest.figures["tinv_max"] = max([widest.figures["tinv_max"]]
                                                 + [abs(v) for row in state.tinv for v in row])
            if not done:
                widest.refused.append((phase, cause()))
            return done

        def loop(state, j, columns):
            mus(state, j, columns)
            return made(state, widest._loop(state, j, columns), lambda: refusal(state, j, columns, False),
                        "loop_r_max", "loop")

        def final(state, j):
            columns = range(j + 1, state.n)
            mus(state, j, columns)
            key = "cleanup_r_max" if widest.phase == "cleanup" else "final_r_max"
            return made(state, widest._final(state, j), lambda: refusal(state, j, columns, True), key,
                        widest.phase)

        def swap(state, k):
            return made(state, widest._swap(state, k), lambda: swap_refusal(state, k), "loop_r_max", "loop")

        def cleanup(state):
            widest.phase = "cleanup"
            try:
                return widest._cleanup(state)
            finally:
                widest.phase = "loop"

        def final_groups(state):
            if widest.phase == "loop":
                widest.phase = "final"
            return widest._final_groups(state)

        self._final_groups = lll._State.final_groups
        lll._State.size_reduce_group = loop
        lll._State.final_group = final
        lll._State.swap = swap
        lll._State.cleanup = cleanup
        lll._State.final_groups = final_groups
        return self

    def __exit__(self, *_):
        lll._State.size_reduce_group = self._loop
        lll._State.final_group = self._final
        lll._State.swap = self._swap
        lll._State.cleanup = self._cleanup
        lll._State.final_groups = self._final_groups


class Lifted:
    """The model's word limits lifted for a rerun, so that the run shows the words its reduction needs.

    The rounding and the order of the updates stay the model's. The saturation of the rotation goes too,
    because the wider words pass through it.
    """

    names = ("T_MAX", "MU_MAX", "LOOP_R_W", "LOOP_DIAG_W", "FINAL_R_W", "R_W", "_sat16")

    def __enter__(self):
        self.saved = {name: getattr(lll, name) for name in self.names}
        lll.T_MAX = lll.MU_MAX = 1 << LIFTED_W
        lll.LOOP_R_W = lll.LOOP_DIAG_W = lll.FINAL_R_W = lll.R_W = LIFTED_W
        lll._sat16 = lambda value: value
        return self

    def __exit__(self, *_):
        for name, value in self.saved.items():
            setattr(lll, name, value)


def lift(widest, figures, real, layers, modulation, cap, n, singular_basis):
    """Rerun of a context with the limits lifted, adding its widest words to figures."""
    widest.start(figures)
    widest.every_step = True
    with Lifted():
        reduced = lll.reduce(real, layers, modulation, cap)
    widest.every_step = False
    if reduced["overflow"]:
        raise RuntimeError("the reduction overflows with the limits lifted")
    figures["contexts"] += 1
    figures["cap"] += reduced["cap_reached"]
    figures["breaks"] += size_breaks(reduced, n, singular_basis) or lovasz_breaks(reduced, n, singular_basis)


def empty_lifted():
    return {"contexts": 0, "cap": 0, "breaks": 0, "t_max": 0, "tinv_max": 0, "mu_max": 0, "loop_r_max": 0,
            "cleanup_r_max": 0, "final_r_max": 0}


def empty_figures():
    figures = {"channels": 0, "singular": 0, "singular_excused": 0, "overflow": 0, "overflow_without_cap": 0,
               "breaks_not_excused": 0, "size_breaks": 0, "lovasz_breaks": 0, "cap": 0, "degenerate": 0,
               "marked_in_error": 0, "contexts_with_cleanup": 0, "cleanups": 0, "cleanup_group_not_made": 0,
               "cleanups_used_up": 0, "d_saturated": 0, "skipped_groups": 0, "t_max": 0, "tinv_max": 0,
               "mu_max": 0, "loop_r_max": 0, "cleanup_r_max": 0, "final_r_max": 0}
    figures.update({"overflow_by_" + limit: 0 for limit in LIMITS})
    figures.update({"breaks_at_" + limit: 0 for limit in NOTE_LIMITS})
    figures.update({"breaks_at_other_limit": 0, "breaks_at_no_overflow": 0, "breaks_not_marked_in_error": 0})
    return figures


def survey(count, seed, caps, population="8x8", report=None):
    """Figures per cap over count channels of the population, every channel reduced at every cap, and the
    figures of the reruns with the limits lifted of those that end with OVERFLOW without CAP and without a
    saturated d. report, when given, is called with (cap, index, ctx, modulation, reduced, cause) of every run
    that breaks a condition without an excuse, with index the channel's place in the population and cause the
    limit behind its OVERFLOW or None."""
    rng = np.random.default_rng(seed)
    draw = POPULATIONS[population]
    figures = {cap: empty_figures() for cap in caps}
    lifted = {cap: empty_lifted() for cap in caps}
    with Widest() as widest:
        for start in range(0, count, BATCH):
            size = min(BATCH, count - start)
            channels, sigma2, layers, ports, modulations = draw(rng, start, size)
            contexts = prepare_batch(channels, sigma2, layers, ports)
            for offset, (ctx, modulation) in enumerate(zip(contexts, modulations)):
                n = 2 * ctx["layers"]
                real = prep.real_form(ctx)
                singular_basis = lll.singular(real["r"], n)
                for cap in caps:
                    widest.start(figures[cap])
                    reduced = lll.reduce(real, ctx["layers"], modulation, cap)
                    broken = record(figures[cap], reduced, n, singular_basis, widest.refused)
                    if broken and report is not None:
                        overflow = reduced["overflow"]
                        report(cap, start + offset, ctx, modulation, reduced,
                               overflow_cause(reduced, widest.refused) if overflow else None)
                    if reduced["overflow"] and not reduced["cap_reached"] and not reduced["d_saturated"]:
                        lift(widest, lifted[cap], real, ctx["layers"], modulation, cap, n, singular_basis)
    for cap in caps:
        figures[cap].update({"lifted_" + name: value for name, value in lifted[cap].items()})
    return figures


def overflow_cause(reduced, refused):
    """The limit behind the OVERFLOW of a run: the loop's last refusal when the loop ran out of clean-ups,
    the first refusal of the clean-up that ended it, else the first of the final size reduction, else d."""
    if reduced["end"] == "overflow":
        limit = [limit for phase, limit in refused if phase == "loop"][-1]
        return limit if limit.startswith("swap_") else "loop_" + limit
    cleanup = [limit for phase, limit in refused if phase == "cleanup"]
    if reduced["end"] == "cleanup":
        return "cleanup_" + cleanup[-len(reduced["cleanup_skipped"])]
    final = [limit for phase, limit in refused if phase == "final"]
    return "final_" + final[0] if final else "d"


def note_limit(cause):
    """The limit of the note's list that a cause reaches, or None."""
    return next((name for name, causes in NOTE_LIMITS.items() if cause in causes), None)


def record(figures, reduced, n, singular_basis, refused):
    """Adds a run to figures. Returns whether it breaks a condition without an excuse."""
    size_bad = size_breaks(reduced, n, singular_basis)
    lovasz_bad = lovasz_breaks(reduced, n, singular_basis)
    overflow = reduced["overflow"] and not reduced["cap_reached"]
    broken = size_bad or lovasz_bad
    figures["channels"] += 1
    figures["singular"] += singular_basis
    figures["singular_excused"] += lll.singular_excuse(singular_basis, reduced)
    figures["overflow"] += reduced["overflow"]
    figures["overflow_without_cap"] += overflow
    figures["breaks_not_excused"] += broken
    figures["size_breaks"] += size_bad
    figures["lovasz_breaks"] += lovasz_bad
    figures["cap"] += reduced["cap_reached"]
    figures["degenerate"] += reduced["degenerate"]
    figures["marked_in_error"] += lll.marks_error(reduced)
    figures["contexts_with_cleanup"] += reduced["cleanups"] > 0
    figures["cleanups"] += reduced["cleanups"]
    figures["cleanup_group_not_made"] += reduced["end"] == "cleanup"
    figures["cleanups_used_up"] += reduced["end"] == "overflow"
    figures["d_saturated"] += reduced["d_saturated"]
    figures["skipped_groups"] += len(reduced["skipped"])
    figures["t_max"] = max(figures["t_max"], int(np.abs(reduced["t"]).max()))
    figures["tinv_max"] = max(figures["tinv_max"], int(np.abs(reduced["tinv"]).max()))
    cause = overflow_cause(reduced, refused) if reduced["overflow"] else None
    if cause:
        figures["overflow_by_" + cause] += 1
    if broken:
        if cause is None:
            figures["breaks_at_no_overflow"] += 1
        else:
            limit = note_limit(cause)
            figures["breaks_at_" + limit if limit else "breaks_at_other_limit"] += 1
        figures["breaks_not_marked_in_error"] += not lll.marks_error(reduced)
    return broken


def title(args):
    caps = " and ".join(str(cap) for cap in args.cap)
    if args.population == "8x8":
        return ("{} Rayleigh channels, 8 layers, 8 ports, 64- and 256-QAM alternately, SNR 15 to 35 dB, cap {}, "
                "seed {}").format(args.channels, caps, args.seed)
    if args.population == "wide":
        return ("{} Rayleigh channels, 2 to 8 layers, 8 and 16 ports, QPSK to 256-QAM, sigma^2 codes {}, caps {}, "
                "seed {}").format(args.channels, ", ".join(str(code) for code in WIDE_SIGMA2_CODES), caps, args.seed)
    entries = {"uniform": "entries uniform over the 16-bit codes",
               "fullscale": "entries of 0.9 to 1.0 of full scale with a uniform phase"}
    if args.population in entries:
        return ("{} channels with {}, 1 to 8 layers, ports from the layers to 16, sigma^2 codes 1 to 65535, "
                "caps {}, seed {}").format(args.channels, entries[args.population], caps, args.seed)
    if args.population == "correlated":
        return ("{} correlated channels, 1 to 8 layers, ports from the layers to 16, layer 0 Rayleigh with a "
                "deviation of 0.2 to 0.85, the others +-layer 0 plus 0.02 to 0.22, sigma^2 codes 1 to 600, caps {}, "
                "seed {}").format(args.channels, caps, args.seed)
    if args.population == "unimodular":
        return ("{} integer channels of up to 100 codes times a unimodular matrix of {} column steps, 3 to 8 "
                "layers, ports from the layers to 16, sigma^2 code 1, caps {}, seed {}").format(
                    args.channels, UNIMODULAR_STEPS, caps, args.seed)
    codes = "0" if args.population == "equal_zero" else "1 to 16"
    return ("{} Rayleigh channels with two equal columns, 2 to 8 layers, ports from the layers to 16, sigma^2 "
            "codes {}, caps {}, seed {}").format(args.channels, codes, caps, args.seed)


def break_printer(seed):
    def print_break(cap, index, ctx, modulation, reduced, cause):
        layers, ports = ctx["layers"], ctx["ports"]
        codes = [[(int(ctx["h_re"][p][l]), int(ctx["h_im"][p][l])) for l in range(layers)] for p in range(ports)]
        print("BREAK seed {} index {} cap {} layers {} ports {} sigma2 {} modulation {} swaps {} end {} cleanups {} "
              "skipped {} d_saturated {} cause {} marked {} H {}".format(
                  seed, index, cap, layers, ports, ctx["sigma2"], modulation, reduced["swaps"], reduced["end"],
                  reduced["cleanups"], reduced["skipped"], reduced["d_saturated"], cause,
                  int(lll.marks_error(reduced)), codes))
    return print_break


def main(argv=None):
    parser = argparse.ArgumentParser(description="Reduction status and widest values over random channels")
    parser.add_argument("--channels", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cap", type=int, nargs="+", default=[16])
    parser.add_argument("--population", choices=sorted(POPULATIONS), default="8x8")
    parser.add_argument("--breaks", action="store_true", help="print the inputs of every run that breaks a "
                        "condition without an excuse")
    args = parser.parse_args(argv)
    print(title(args))
    figures = survey(args.channels, args.seed, args.cap, args.population,
                     break_printer(args.seed) if args.breaks else None)
    if len(args.cap) > 1:
        print("{:34s} {}".format("cap", " ".join("{:<12}".format(cap) for cap in args.cap)).rstrip())
    for name in figures[args.cap[0]]:
        print("{:34s} {}".format(name, " ".join("{:<12}".format(figures[cap][name]) for cap in args.cap)).rstrip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
