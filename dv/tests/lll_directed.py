import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [os.path.join(HERE, "..", "model")]

from tgl_model import channel, lll, prep  # noqa: E402
from tgl_model.constants import H_FRAC, SIGMA2_FRAC, parse_modulation  # noqa: E402
from tgl_model.detector import prepare_batch  # noqa: E402

WIDE_ROW_JOB = {"layers": 8, "ports": 8, "sigma2": channel.WIDE_ROW_SIGMA2, "modulation": "256QAM", "k": 8,
                "cap": 16}

# H = [[0.05, 10], [0, 1]]. Its final size reduction needs a multiplier of 142 in both groups, past an 8-bit
# word, and the 16-bit multiplier and T make both groups.
FORMAT_LIMIT_CODES = (((102, 0), (20480, 0)), ((0, 0), (2048, 0)))
FORMAT_LIMIT_JOB = {"layers": 2, "ports": 2, "sigma2": 16, "modulation": "16QAM", "k": 8, "cap": 16}

# Three nearly parallel columns on 3 ports. The loop and its clean-up pass through T and T^-1 entries past 127,
# although the reduced T and T^-1 end within 16.
CORRELATED_THREE_CODES = (((-267, -2369), (-218, -2444), (300, 2410)),
                          ((971, 210), (1049, 310), (-1004, -200)),
                          ((4142, 1439), (4153, 1491), (-4049, -1354)))
CORRELATED_THREE_JOB = {"layers": 3, "ports": 3, "sigma2": 17, "modulation": "256QAM", "k": 8, "cap": 16}

# The same kind of channel at sigma^2 = 0, also past 127 on the way. Its QR diagonal stays at 32 codes or more
# and the rows of the inverse of R below 0.04, so the basis is full rank and nothing excuses either condition.
FULL_RANK_ZERO_CODES = (((1097, -1207), (1099, -1229), (-1105, 1294)),
                        ((-2511, -2595), (-2451, -2568), (2538, 2547)),
                        ((716, -980), (671, -961), (-733, 1001)))
FULL_RANK_ZERO_JOB = {"layers": 3, "ports": 3, "sigma2": 0, "modulation": "16QAM", "k": 8, "cap": 16}

# name, codes, job shape, first PRB, bank
DIRECTED = (
    ("lll_equal_columns", channel.EQUAL_COLUMNS_CODES, channel.EQUAL_COLUMNS_JOB, 210, 0),
    ("lll_loop_row", channel.LOOP_ROW_CODES, channel.LOOP_ROW_JOB, 204, 0),
    ("lll_strong_pair", channel.STRONG_PAIR_CODES, channel.STRONG_PAIR_JOB, 205, 1),
    ("lll_capped_group", channel.CAPPED_GROUP_CODES, channel.CAPPED_GROUP_JOB, 206, 0),
    ("lll_wide_row_codes", channel.WIDE_ROW_CODES, WIDE_ROW_JOB, 200, 0),
    ("lll_one_cleanup", channel.ONE_CLEANUP_CODES, channel.ONE_CLEANUP_JOB, 207, 1),
    ("lll_d_saturated", channel.D_SATURATED_CODES, channel.D_SATURATED_JOB, 208, 0),
    ("lll_format_limit", FORMAT_LIMIT_CODES, FORMAT_LIMIT_JOB, 209, 1),
    ("lll_correlated_three", CORRELATED_THREE_CODES, CORRELATED_THREE_JOB, 207, 1),
    ("lll_full_rank_zero", FULL_RANK_ZERO_CODES, FULL_RANK_ZERO_JOB, 220, 0),
)

# Cases that must end clean: no flag, both conditions met, not singular and T T^-1 = I
CLEAN = ("lll_format_limit", "lll_correlated_three", "lll_full_rank_zero")


def matrix(codes, ports, layers):
    """The codes as the case's floats, which the model quantizes back to exactly these codes."""
    scale = float(1 << H_FRAC)
    if len(codes) != ports or any(len(row) != layers for row in codes):
        raise ValueError("codes are not {} ports by {} layers".format(ports, layers))
    return [[[i / scale, q / scale] for i, q in row] for row in codes]


def directed(name, codes, shape, prb, bank):
    """One job alone from reset, read back whole with s_re held by the testbench, then its REs."""
    job = {"tag": 1, "first_prb": prb, "prb_count": 1, "symbols": 1, "layers": shape["layers"],
           "ports": shape["ports"], "modulation": shape["modulation"], "k": shape["k"], "bank": bank,
           "swap_cap": shape["cap"], "channel": "given", "sigma2": shape["sigma2"] / float(1 << SIGMA2_FRAC),
           "matrix": matrix(codes, shape["ports"], shape["layers"])}
    if channel.quantize_sigma2(job["sigma2"]) != shape["sigma2"]:
        raise ValueError("sigma^2 code {} does not survive the case's float".format(shape["sigma2"]))
    readback = [{"image": 1, "prbs": [prb]}]
    return {"name": name, "seed": 1700 + prb, "phases": [{"jobs": [job], "readback": readback}]}


def check_clean(name, codes, shape):
    """The model must reduce the channel without a flag, meet both conditions, find the basis full rank and
    keep T T^-1 = I, or the case tests nothing that its test checks."""
    ctx = prepare_batch([channel.directed_channel(codes)], [shape["sigma2"]], [shape["layers"]],
                        [shape["ports"]])[0]
    real = prep.real_form(ctx)
    reduced = lll.reduce(real, shape["layers"], parse_modulation(shape["modulation"]), shape["cap"])
    r = [[int(v) for v in row] for row in reduced["r"]]
    n = 2 * shape["layers"]
    size_broken = any(64 * abs(r[j][k]) > 33 * r[j][j] + 128 for j in range(n) for k in range(j + 1, n))
    lovasz_broken = any(192 * r[k - 1][k - 1] ** 2 > 256 * (r[k - 1][k] ** 2 + r[k][k] ** 2) + r[k - 1][k - 1] ** 2
                        + 16384 for k in range(1, n))
    product = np.asarray(reduced["t"], dtype=np.int64) @ np.asarray(reduced["tinv"], dtype=np.int64)
    outcome = {"overflow": bool(reduced["overflow"]), "cap_reached": bool(reduced["cap_reached"]),
               "degenerate": bool(reduced["degenerate"]), "marked": lll.marks_error(reduced),
               "singular": lll.singular(real["r"], n), "size_broken": size_broken,
               "lovasz_broken": lovasz_broken, "identity": bool(np.array_equal(product, np.eye(len(product))))}
    expected = {"overflow": False, "cap_reached": False, "degenerate": False, "marked": False, "singular": False,
                "size_broken": False, "lovasz_broken": False, "identity": True}
    if outcome != expected:
        raise ValueError("{} reduces to {}, expected {}".format(name, outcome, expected))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()
    for name, codes, shape, _, _ in DIRECTED:
        if name in CLEAN:
            check_clean(name, codes, shape)
    cases = [directed(*entry) for entry in DIRECTED]
    for case in cases:
        with open(os.path.join(args.out, case["name"] + ".json"), "w") as handle:
            json.dump(case, handle, indent=2)
            handle.write("\n")


if __name__ == "__main__":
    main()
