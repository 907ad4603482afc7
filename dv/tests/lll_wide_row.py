import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [HERE, os.path.join(HERE, "..", "model")]

from lll_given_channels import given  # noqa: E402
from tgl_model import channel, lll, prep  # noqa: E402
from tgl_model.detector import prepare_batch  # noqa: E402

LAYERS = 6
PORTS = 12
SIGMA2_CODE = 16
CAP = 255
KINDS = ("outside", "fits", "clean")


def kind_of(reduced):
    """outside when a skipped final group left its row beyond 16 bits, fits when final groups were skipped
    and every row fits, clean without any flag."""
    if reduced["r_outside"]:
        return "outside"
    if reduced["skipped"] and not (reduced["cap_reached"] or reduced["degenerate"]):
        return "fits"
    if not (reduced["overflow"] or reduced["cap_reached"] or reduced["degenerate"]):
        return "clean"
    return None


def draw(rng):
    """The first cap-heavy channel of each kind, in the order of KINDS."""
    found = {}
    while len(found) < len(KINDS):
        h = channel.cap_heavy(rng, PORTS, LAYERS)
        ctx = prepare_batch([channel.pad_channel(*channel.quantize(h))], [SIGMA2_CODE], [LAYERS], [PORTS])[0]
        kind = kind_of(lll.reduce(prep.real_form(ctx), LAYERS, 0, CAP))
        if kind and kind not in found:
            found[kind] = h
    return [given(found[kind]) for kind in KINDS]


def wide_row():
    """One job with a context of each kind on PRBs 0 to 2, then a Rayleigh job on the same contexts."""
    rng = np.random.default_rng(753)
    sigma2 = SIGMA2_CODE / 16384.0
    first = {"tag": 1, "first_prb": 0, "prb_count": len(KINDS), "symbols": 2, "layers": LAYERS, "ports": PORTS,
             "modulation": "16QAM", "k": 8, "bank": 0, "swap_cap": CAP, "channel": "given", "sigma2": sigma2,
             "matrices": draw(rng)}
    second = {"tag": 2, "first_prb": 0, "prb_count": len(KINDS), "symbols": 1, "layers": LAYERS, "ports": PORTS,
              "modulation": "QPSK", "k": 4, "bank": 0, "swap_cap": CAP, "snr_db": 20}
    return {"seed": 753, "jobs": [first, second], "name": "lll_wide_row"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()
    case = wide_row()
    with open(os.path.join(args.out, case["name"] + ".json"), "w") as handle:
        json.dump(case, handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
