import argparse
import sys

import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.constants import QAM64, QAM256
from tgl_model.detector import prepare_batch

LAYERS = 8
PORTS = 8
BATCH = 500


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


# WIDEST VALUES

class Widest:
    """Largest |mu| of every size reduction and largest |R| above the diagonal after each final group.

    The model's state class is wrapped for the run, so the figures come from the updates it makes.
    """

    def __init__(self):
        self.mu = 0
        self.final_r = 0
        self._loop = lll._State.size_reduce_group
        self._final = lll._State.final_group

    def __enter__(self):
        widest = self

        def mus(state, j, columns):
            if state.r[j][j] != 0:
                for k in columns:
                    mu = (state.r[j][k] * state.recip[j] + lll.MU_HALF) >> lll.MU_FRAC
                    widest.mu = max(widest.mu, abs(mu))

        def loop(state, j, columns):
            mus(state, j, columns)
            return widest._loop(state, j, columns)

        def final(state, j):
            mus(state, j, range(j + 1, state.n))
            made = widest._final(state, j)
            upper = [abs(state.r[i][k]) for i in range(state.n) for k in range(i + 1, state.n)]
            widest.final_r = max([widest.final_r] + upper)
            return made

        lll._State.size_reduce_group = loop
        lll._State.final_group = final
        return self

    def __exit__(self, *_):
        lll._State.size_reduce_group = self._loop
        lll._State.final_group = self._final


def survey(count, seed, cap):
    rng = np.random.default_rng(seed)
    n = 2 * LAYERS
    figures = {"channels": 0, "overflow_without_cap": 0, "breaks_without_cap_or_degenerate": 0,
               "size_breaks": 0, "lovasz_breaks": 0, "cap": 0, "degenerate": 0, "skipped_groups": 0,
               "t_max": 0, "tinv_max": 0}
    with Widest() as widest:
        for start in range(0, count, BATCH):
            size = min(BATCH, count - start)
            snr_db = rng.uniform(15.0, 35.0, size)
            channels = [channel.pad_channel(*channel.quantize(channel.rayleigh(rng, PORTS, LAYERS)))
                        for _ in range(size)]
            sigma2 = [channel.quantize_sigma2(10 ** (-snr / 10)) for snr in snr_db]
            contexts = prepare_batch(channels, sigma2, LAYERS, PORTS)
            for index, ctx in enumerate(contexts):
                modulation = QAM64 if (start + index) % 2 == 0 else QAM256
                reduced = lll.reduce(prep.real_form(ctx), LAYERS, modulation, cap)
                size_bad = size_breaks(reduced, n)
                lovasz_bad = lovasz_breaks(reduced, n)
                figures["channels"] += 1
                figures["overflow_without_cap"] += reduced["overflow"] and not reduced["cap_reached"]
                figures["breaks_without_cap_or_degenerate"] += size_bad or lovasz_bad
                figures["size_breaks"] += size_bad
                figures["lovasz_breaks"] += lovasz_bad
                figures["cap"] += reduced["cap_reached"]
                figures["degenerate"] += reduced["degenerate"]
                figures["skipped_groups"] += len(reduced["skipped"])
                figures["t_max"] = max(figures["t_max"], int(np.abs(reduced["t"]).max()))
                figures["tinv_max"] = max(figures["tinv_max"], int(np.abs(reduced["tinv"]).max()))
    figures["mu_max"] = widest.mu
    figures["final_r_max"] = widest.final_r
    return figures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Reduction status and widest values over random 8 x 8 channels")
    parser.add_argument("--channels", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cap", type=int, default=16)
    args = parser.parse_args(argv)
    print("{} Rayleigh channels, 8 layers, 8 ports, 64- and 256-QAM alternately, SNR 15 to 35 dB, cap {}, seed {}"
          .format(args.channels, args.cap, args.seed))
    for name, value in survey(args.channels, args.seed, args.cap).items():
        print("{:34s} {}".format(name, value))
    return 0


if __name__ == "__main__":
    sys.exit(main())
