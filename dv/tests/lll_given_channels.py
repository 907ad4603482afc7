import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [os.path.join(HERE, "..", "model"), os.path.join(HERE, "..", "model", "tests")]

from lll_reference import dft_channel, rotation_saturates  # noqa: E402
from tgl_model import channel, lll, prep  # noqa: E402
from tgl_model.constants import H_FRAC  # noqa: E402
from tgl_model.detector import prepare_batch  # noqa: E402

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
# The loop must end with OVERFLOW on channels whose next swap leaves the word (``dft_channel``). It must stop
# on a swap whose rotation leaves the word, not on a size reduction that overflows.
def swap_overflows(h, layers):
    n = 2 * layers
    ctx = prepare_batch([channel.pad_channel(*channel.quantize(h))], [channel.quantize_sigma2(SWAP_SIGMA2)],
                        [layers], [16])[0]
    after_loop = lll.reduce(prep.real_form(ctx), layers, 0, 16, final=False)
    if not after_loop["overflow"] or after_loop["degenerate"] or after_loop["cap_reached"]:
        return False
    r = after_loop["r"]
    due = [k for k in range(1, n) if 3 * int(r[k - 1][k - 1]) ** 2 > 4 * (int(r[k - 1][k]) ** 2 + int(r[k][k]) ** 2)]
    return bool(due) and rotation_saturates(r, after_loop["d"], due[0], n)


def swap_saturates(count=4):
    rng = np.random.default_rng(18)
    modulations = ["QPSK", "16QAM", "64QAM", "256QAM"]
    jobs = []
    while len(jobs) < count:
        layers = int(rng.integers(3, 5))
        h = dft_channel(rng, layers)
        if not swap_overflows(h, layers):
            continue
        index = len(jobs)
        jobs.append(job(1 + index, 2 * (index // 2), index % 2, layers, 16, modulations[index], 8, given(h),
                        SWAP_SIGMA2))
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
