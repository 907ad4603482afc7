import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [os.path.join(HERE, "..", "model")]

from tgl_model import channel  # noqa: E402
from tgl_model.constants import H_FRAC  # noqa: E402

SEED = 613
EARLY_CUTS = range(3, 740, 23)  # cycles after the first s_ch beat, a stride prime to 4, 17 and 48
LATE_CUTS = range(3, 67)  # cycles after the first m_llr beat
# The dense case resets at every cycle of the 80 cycles before the first job's first m_llr beat, where its
# context is loaded for the LLR stage, with a few cuts inside a matrix and an open output around them.
DENSE_CUTS = [("s_ch", 3), ("s_ch", 26)] + [("s_ch", offset) for offset in range(680, 760)] + \
    [("m_llr", offset) for offset in range(3, 7)]
EARLY_STREAMS_FROM = 150


def given(h):
    h_re, h_im = channel.quantize(h)
    scale = float(1 << H_FRAC)
    return [[[float(h_re[p][l]) / scale, float(h_im[p][l]) / scale] for l in range(h.shape[1])]
            for p in range(h.shape[0])]


def jobs(matrices, tag):
    shapes = [dict(bank=0, symbols=1, layers=2, ports=4, modulation="16QAM", k=4, sigma2=0.05),
              dict(bank=1, symbols=2, layers=4, ports=8, modulation="64QAM", k=8, sigma2=0.02),
              dict(bank=0, symbols=1, layers=2, ports=2, modulation="QPSK", k=2, sigma2=0.1)]
    return [dict(tag=tag + index, first_prb=0, prb_count=1, channel="given", matrix=matrices[index], **shape)
            for index, shape in enumerate(shapes)]


def case(name, cuts):
    rng = np.random.default_rng(SEED)
    matrices = [given(channel.rayleigh(rng, ports, layers, gain=0.5)) for ports, layers in ((4, 2), (8, 4), (2, 2))]
    phases = []
    for index, (anchor, offset) in enumerate(cuts):
        phase = {"jobs": jobs(matrices, 1 + 3 * (index % 80)), "end": "hard_reset", "cut_after_cycles": offset,
                 "cut_from": anchor}
        if index > 0:
            # A phase that presents its beats through the reset has its first s_ch beat taken at its first push,
            # ahead of the other jobs' register writes, so it cannot be cut early by s_ch.
            early = index % 2 == 1 and (anchor == "m_llr" or offset >= EARLY_STREAMS_FROM)
            phase.update({"start": "hard_reset", "reset_cycles": 2, "early_streams": early})
        phases.append(phase)
    phases.append({"start": "hard_reset", "reset_cycles": 2, "jobs": jobs(matrices, 250)})
    return {"name": name, "seed": SEED, "sink": {"ready_percent": 50, "seed": 31},
            "reset_values": True, "sweep": True, "phases": phases}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(HERE, "cases"))
    args = parser.parse_args()
    sweeps = {"hard_reset_sweep": [("s_ch", offset) for offset in EARLY_CUTS] +
                                  [("m_llr", offset) for offset in LATE_CUTS],
              "hard_reset_sweep_dense": DENSE_CUTS}
    for name, cuts in sweeps.items():
        with open(os.path.join(args.out, f"{name}.json"), "w") as handle:
            json.dump(case(name, cuts), handle, indent=1)
            handle.write("\n")


if __name__ == "__main__":
    main()
