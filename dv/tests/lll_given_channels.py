import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [os.path.join(HERE, "..", "model"), os.path.join(HERE, "..", "model", "tests")]

from lll_reference import dft_channel  # noqa: E402
from tgl_model import channel  # noqa: E402
from tgl_model.constants import H_FRAC  # noqa: E402

SWAP_SIGMA2 = 1e-3


def given(h):
    """Matrix entries on the input grid, so the case holds exactly the codes that the block receives."""
    h_re, h_im = channel.quantize(h)
    scale = float(1 << H_FRAC)
    return [[[float(h_re[p][l]) / scale, float(h_im[p][l]) / scale] for l in range(h.shape[1])]
            for p in range(h.shape[0])]


def job(tag, prb, bank, layers, ports, modulation, k, matrix, sigma2):
    return {"tag": tag, "first_prb": prb, "prb_count": 1, "symbols": 1, "layers": layers, "ports": ports,
            "modulation": modulation, "k": k, "bank": bank, "channel": "given", "sigma2": sigma2,
            "matrix": matrix}


def clean_job(tag, prb, bank):
    return {"tag": tag, "first_prb": prb, "prb_count": 1, "symbols": 1, "layers": 2, "ports": 4,
            "modulation": "16QAM", "k": 4, "bank": bank, "snr_db": 20}


# ZERO COLUMNS WITHOUT NOISE
def zero_column():
    rng = np.random.default_rng(751)
    shapes = [(3, 5, "16QAM", 4, [1]), (4, 8, "QPSK", 4, [0]), (8, 16, "64QAM", 8, [2, 6])]
    jobs = []
    for index, (layers, ports, modulation, k, zeros) in enumerate(shapes):
        h = channel.rayleigh(rng, ports, layers, gain=0.4)
        h[:, zeros] = 0.0
        jobs.append(job(1 + index, 2 * (index // 2), index % 2, layers, ports, modulation, k, given(h), 0.0))
    jobs.append(clean_job(len(jobs) + 1, 4, 1))
    return {"seed": 751, "jobs": jobs, "name": "lll_zero_column"}


# SWAPS THAT WOULD SATURATE
# Draws of seed 18 of channels whose next swap leaves the word (``dft_channel``). They were picked as the draws
# on which a reduction with 16-bit loop words stopped on such a swap rather than on a size reduction. With
# 18-bit words one of them ends without a flag, one drops a group of its clean-up and two drop a final group,
# each at a limit of the formats, so the case keeps the draws by index and the model gives their values.
SWAP_DRAWS = (3, 7, 11, 16)


def swap_saturates():
    rng = np.random.default_rng(18)
    modulations = ["QPSK", "16QAM", "64QAM", "256QAM"]
    draws = []
    for _ in range(max(SWAP_DRAWS) + 1):
        layers = int(rng.integers(3, 5))
        draws.append((layers, dft_channel(rng, layers)))
    jobs = []
    for index, draw in enumerate(SWAP_DRAWS):
        layers, h = draws[draw]
        jobs.append(job(1 + index, 2 * (index // 2), index % 2, layers, 16, modulations[index], 8, given(h),
                        SWAP_SIGMA2))
    count = len(SWAP_DRAWS)
    jobs.append(clean_job(len(jobs) + 1, 2 * (count // 2), count % 2))
    return {"seed": 752, "jobs": jobs, "name": "lll_swap_saturates"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()
    for case in (zero_column(), swap_saturates()):
        with open(os.path.join(args.out, case["name"] + ".json"), "w") as handle:
            json.dump(case, handle, indent=2)
            handle.write("\n")


if __name__ == "__main__":
    main()
