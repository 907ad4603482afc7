import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [HERE, os.path.join(HERE, "..", "model")]

from lll_given_channels import given  # noqa: E402
from tgl_model import channel  # noqa: E402

LAYERS = 6
PORTS = 12
SIGMA2_CODE = 16
CAP = 255

# Draws of seed 753, in the order outside, fits, clean. They were picked as the first draw of each kind under the
# reduction that ended at its first word limit: a skipped final group that left its row beyond 16 bits, skipped
# final groups with every row inside 16 bits, and no flag. The current reduction runs clean-ups instead and
# sorts them differently, so the case keeps the draws by index and the model gives their expected values.
DRAWS = (22, 0, 1)


def draw(rng):
    channels = [channel.cap_heavy(rng, PORTS, LAYERS) for _ in range(max(DRAWS) + 1)]
    return [given(channels[index]) for index in DRAWS]


def wide_row():
    """One job with a context of each kind on PRBs 0 to 2, then a Rayleigh job on the same contexts."""
    rng = np.random.default_rng(753)
    sigma2 = SIGMA2_CODE / 16384.0
    first = {"tag": 1, "first_prb": 0, "prb_count": len(DRAWS), "symbols": 2, "layers": LAYERS, "ports": PORTS,
             "modulation": "16QAM", "k": 8, "bank": 0, "swap_cap": CAP, "channel": "given", "sigma2": sigma2,
             "matrices": draw(rng)}
    second = {"tag": 2, "first_prb": 0, "prb_count": len(DRAWS), "symbols": 1, "layers": LAYERS, "ports": PORTS,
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
