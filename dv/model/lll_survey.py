import argparse
import sys

import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.constants import QAM64, QAM256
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

# The limit that refuses an update: mu, a word of R in a size reduction of the loop, a swap that saturates
# R or d, T, Tinv, a row above the group in the final size reduction and the group's own row
LIMITS = ("mu", "loop_r", "swap", "t", "tinv", "final_r", "final_row")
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


POPULATIONS = {"8x8": eight_by_eight, "wide": wide}


# CONDITIONS

def size_breaks(reduced, n):
    if reduced["cap_reached"] or reduced["degenerate"]:
        return False
    r = reduced["r"]
    return any(abs(int(r[j][k])) > r[j][j] / 2 + r[j][j] / 512 + 2 for j in range(n) for k in range(j + 1, n))


def lovasz_breaks(reduced, n):
    if reduced["cap_reached"] or reduced["degenerate"]:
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
            return "final_r"
        row = {k: state.r[j][k] for k in columns}
        for (k, _), column in zip(mus, new_r):
            row[k] = column[j]
        if any(not lll._r_fits(v) for v in row.values()):
            return "final_row"
    elif any(not lll._r_fits(v) for column in new_r for v in column):
        return "loop_r"
    if any(abs(v) > lll.T_MAX for column in new_t for v in column):
        return "t"
    if any(abs(v) > lll.T_MAX for v in new_tinv):
        return "tinv"
    raise RuntimeError("group {} refused within every limit".format(j))


class Widest:
    """Largest |mu| of every size reduction, largest |R| above the diagonal after each step of the loop and
    each final group, and the limits that refused an update, in order. With every_step set, also the
    largest |T| and |Tinv| after each step.

    The model's state class is wrapped for the run, so the figures come from the updates it makes. Set
    figures before each reduction, and clear refused.
    """

    def __init__(self):
        self.figures = None
        self.refused = []
        self.every_step = False
        self._loop = lll._State.size_reduce_group
        self._final = lll._State.final_group
        self._swap = lll._State.swap

    def __enter__(self):
        widest = self

        def mus(state, j, columns):
            if state.r[j][j] != 0:
                for k in columns:
                    mu = (state.r[j][k] * state.recip[j] + lll.MU_HALF) >> lll.MU_FRAC
                    widest.figures["mu_max"] = max(widest.figures["mu_max"], abs(mu))

        def made(state, done, cause, key):
            widest.figures[key] = max(widest.figures[key], upper_max(state))
            if widest.every_step:
                widest.figures["t_max"] = max([widest.figures["t_max"]] + [abs(v) for row in state.t for v in row])
                widest.figures["tinv_max"] = max([widest.figures["tinv_max"]]
                                                 + [abs(v) for row in state.tinv for v in row])
            if not done:
                widest.refused.append(cause())
            return done

        def loop(state, j, columns):
            mus(state, j, columns)
            return made(state, widest._loop(state, j, columns), lambda: refusal(state, j, columns, False),
                        "loop_r_max")

        def final(state, j):
            columns = range(j + 1, state.n)
            mus(state, j, columns)
            return made(state, widest._final(state, j), lambda: refusal(state, j, columns, True), "final_r_max")

        def swap(state, k):
            return made(state, widest._swap(state, k), lambda: "swap", "loop_r_max")

        lll._State.size_reduce_group = loop
        lll._State.final_group = final
        lll._State.swap = swap
        return self

    def __exit__(self, *_):
        lll._State.size_reduce_group = self._loop
        lll._State.final_group = self._final
        lll._State.swap = self._swap


class Lifted:
    """The model's word limits lifted for a rerun, so that the run shows the words its reduction needs.

    The rounding and the order of the updates stay the model's. The rotation's saturation goes too,
    because the wider R words pass through it.
    """

    names = ("T_MAX", "MU_MAX", "R_W", "FINAL_R_W", "_sat16")

    def __enter__(self):
        self.saved = {name: getattr(lll, name) for name in self.names}
        lll.T_MAX = lll.MU_MAX = 1 << LIFTED_W
        lll.R_W = lll.FINAL_R_W = LIFTED_W
        lll._sat16 = lambda value: value
        return self

    def __exit__(self, *_):
        for name, value in self.saved.items():
            setattr(lll, name, value)


def lift(widest, figures, real, layers, modulation, cap, n):
    """Rerun of a context with the limits lifted, adding its widest words to figures."""
    widest.figures = figures
    widest.refused = []
    widest.every_step = True
    with Lifted():
        reduced = lll.reduce(real, layers, modulation, cap)
    widest.every_step = False
    if reduced["overflow"]:
        raise RuntimeError("the reduction overflows with the limits lifted")
    figures["contexts"] += 1
    figures["cap"] += reduced["cap_reached"]
    figures["breaks"] += size_breaks(reduced, n) or lovasz_breaks(reduced, n)


def empty_lifted():
    return {"contexts": 0, "cap": 0, "breaks": 0, "t_max": 0, "tinv_max": 0, "mu_max": 0, "loop_r_max": 0,
            "final_r_max": 0}


def empty_figures():
    figures = {"channels": 0, "overflow_without_cap": 0, "breaks_without_cap_or_degenerate": 0,
               "size_breaks": 0, "lovasz_breaks": 0, "cap": 0, "degenerate": 0, "skipped_groups": 0,
               "t_max": 0, "tinv_max": 0, "mu_max": 0, "final_r_max": 0, "loop_r_max": 0}
    figures.update({"overflow_by_" + limit: 0 for limit in LIMITS})
    return figures


def survey(count, seed, caps, population="8x8"):
    """Figures per cap over count channels of the population, every channel reduced at every cap, and
    the figures of the reruns with the limits lifted of those that end with OVERFLOW without CAP."""
    rng = np.random.default_rng(seed)
    draw = POPULATIONS[population]
    figures = {cap: empty_figures() for cap in caps}
    lifted = {cap: empty_lifted() for cap in caps}
    with Widest() as widest:
        for start in range(0, count, BATCH):
            size = min(BATCH, count - start)
            channels, sigma2, layers, ports, modulations = draw(rng, start, size)
            contexts = prepare_batch(channels, sigma2, layers, ports)
            for ctx, modulation in zip(contexts, modulations):
                n = 2 * ctx["layers"]
                real = prep.real_form(ctx)
                for cap in caps:
                    widest.figures = figures[cap]
                    widest.refused = []
                    reduced = lll.reduce(real, ctx["layers"], modulation, cap)
                    record(figures[cap], reduced, n, widest.refused)
                    if reduced["overflow"] and not reduced["cap_reached"]:
                        lift(widest, lifted[cap], real, ctx["layers"], modulation, cap, n)
    for cap in caps:
        figures[cap].update({"lifted_" + name: value for name, value in lifted[cap].items()})
    return figures


def record(figures, reduced, n, refused):
    size_bad = size_breaks(reduced, n)
    lovasz_bad = lovasz_breaks(reduced, n)
    overflow = reduced["overflow"] and not reduced["cap_reached"]
    figures["channels"] += 1
    figures["overflow_without_cap"] += overflow
    figures["breaks_without_cap_or_degenerate"] += size_bad or lovasz_bad
    figures["size_breaks"] += size_bad
    figures["lovasz_breaks"] += lovasz_bad
    figures["cap"] += reduced["cap_reached"]
    figures["degenerate"] += reduced["degenerate"]
    figures["skipped_groups"] += len(reduced["skipped"])
    figures["t_max"] = max(figures["t_max"], int(np.abs(reduced["t"]).max()))
    figures["tinv_max"] = max(figures["tinv_max"], int(np.abs(reduced["tinv"]).max()))
    if overflow:
        figures["overflow_by_" + refused[0]] += 1


def title(args):
    if args.population == "8x8":
        return ("{} Rayleigh channels, 8 layers, 8 ports, 64- and 256-QAM alternately, SNR 15 to 35 dB, cap {}, "
                "seed {}").format(args.channels, " and ".join(str(cap) for cap in args.cap), args.seed)
    return ("{} Rayleigh channels, 2 to 8 layers, 8 and 16 ports, QPSK to 256-QAM, sigma^2 codes {}, caps {}, "
            "seed {}").format(args.channels, ", ".join(str(code) for code in WIDE_SIGMA2_CODES),
                              " and ".join(str(cap) for cap in args.cap), args.seed)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Reduction status and widest values over random channels")
    parser.add_argument("--channels", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cap", type=int, nargs="+", default=[16])
    parser.add_argument("--population", choices=sorted(POPULATIONS), default="8x8")
    args = parser.parse_args(argv)
    print(title(args))
    figures = survey(args.channels, args.seed, args.cap, args.population)
    if len(args.cap) > 1:
        print("{:34s} {}".format("cap", " ".join("{:<12}".format(cap) for cap in args.cap)).rstrip())
    for name in figures[args.cap[0]]:
        print("{:34s} {}".format(name, " ".join("{:<12}".format(figures[cap][name]) for cap in args.cap)).rstrip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
