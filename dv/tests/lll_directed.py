import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "cases")
sys.path[:0] = [os.path.join(HERE, "..", "model")]

from tgl_model import channel, lll, prep  # noqa: E402
from tgl_model.constants import H_FRAC, SIGMA2_FRAC, parse_modulation  # noqa: E402
from tgl_model.detector import prepare_batch  # noqa: E402

WIDE_ROW_JOB = {"layers": 8, "ports": 8, "sigma2": channel.WIDE_ROW_SIGMA2, "modulation": "256QAM", "k": 8,
                "cap": 16}

# H = [[0.05, 10], [0, 1]]. Its final size reduction needs a multiplier of 142 in both groups, so neither is
# made, and the context ends with OVERFLOW, marked in error, with the size condition broken at sigma^2 above 0.
FORMAT_LIMIT_CODES = (((102, 0), (20480, 0)), ((0, 0), (2048, 0)))
FORMAT_LIMIT_JOB = {"layers": 2, "ports": 2, "sigma2": 16, "modulation": "16QAM", "k": 8, "cap": 16}

# name, codes, job shape, first PRB, bank
DIRECTED = (
    ("lll_equal_columns", channel.EQUAL_COLUMNS_CODES, channel.EQUAL_COLUMNS_JOB, 210, 0),
    ("lll_loop_row", channel.LOOP_ROW_CODES, channel.LOOP_ROW_JOB, 204, 0),
    ("lll_strong_pair", channel.STRONG_PAIR_CODES, channel.STRONG_PAIR_JOB, 205, 1),
    ("lll_capped_group", channel.CAPPED_GROUP_CODES, channel.CAPPED_GROUP_JOB, 206, 0),
    ("lll_wide_row_codes", channel.WIDE_ROW_CODES, WIDE_ROW_JOB, 200, 0),
    ("lll_one_cleanup", channel.ONE_CLEANUP_CODES, channel.ONE_CLEANUP_JOB, 207, 1),
    ("lll_d_saturated", channel.D_SATURATED_CODES, channel.D_SATURATED_JOB, 208, 0),
)

# The readback check of lll_directed in the testbench allows no broken condition at sigma^2 above 0, so this
# case runs as a plain script under +lll_word_limits, with s_re held after one RE to keep the context READY
# until its image has been read.
FORMAT_LIMIT = ("lll_format_limit", FORMAT_LIMIT_CODES, FORMAT_LIMIT_JOB, 209, 1)


def matrix(codes, ports, layers):
    """The codes as the case's floats, which the model quantizes back to exactly these codes."""
    scale = float(1 << H_FRAC)
    if len(codes) != ports or any(len(row) != layers for row in codes):
        raise ValueError("codes are not {} ports by {} layers".format(ports, layers))
    return [[[i / scale, q / scale] for i, q in row] for row in codes]


def directed(name, codes, shape, prb, bank, held=False):
    """One job alone from reset, read back whole, then its REs. The testbench holds s_re through the readback,
    or with held the case lets one RE pass first and holds the rest itself."""
    job = {"tag": 1, "first_prb": prb, "prb_count": 1, "symbols": 1, "layers": shape["layers"],
           "ports": shape["ports"], "modulation": shape["modulation"], "k": shape["k"], "bank": bank,
           "swap_cap": shape["cap"], "channel": "given", "sigma2": shape["sigma2"] / float(1 << SIGMA2_FRAC),
           "matrix": matrix(codes, shape["ports"], shape["layers"])}
    if channel.quantize_sigma2(job["sigma2"]) != shape["sigma2"]:
        raise ValueError("sigma^2 code {} does not survive the case's float".format(shape["sigma2"]))
    readback = [{"image": 1, "prbs": [prb]}]
    if held:
        readback = [{"hold": "s_re", "tag": 1, "units": 1}] + readback + [{"release": "s_re"}]
    return {"name": name, "seed": 1700 + prb, "phases": [{"jobs": [job], "readback": readback}]}


def check_format_limit():
    """The model must drop both final groups of FORMAT_LIMIT, or the case tests nothing past the limit."""
    _, codes, shape, _, _ = FORMAT_LIMIT
    ctx = prepare_batch([channel.directed_channel(codes)], [shape["sigma2"]], [shape["layers"]],
                        [shape["ports"]])[0]
    reduced = lll.reduce(prep.real_form(ctx), shape["layers"], parse_modulation(shape["modulation"]), shape["cap"])
    r = [[int(v) for v in row] for row in reduced["r"]]
    n = 2 * shape["layers"]
    size_broken = any(64 * abs(r[j][k]) > 33 * r[j][j] + 128 for j in range(n) for k in range(j + 1, n))
    outcome = {"skipped": reduced["skipped"], "overflow": reduced["overflow"], "cap_reached": reduced["cap_reached"],
               "degenerate": reduced["degenerate"], "marked": lll.marks_error(reduced), "size_broken": size_broken}
    expected = {"skipped": [1, 0], "overflow": True, "cap_reached": False, "degenerate": False, "marked": True,
                "size_broken": True}
    if outcome != expected:
        raise ValueError("lll_format_limit reduces to {}, expected {}".format(outcome, expected))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()
    check_format_limit()
    cases = [directed(*entry) for entry in DIRECTED] + [directed(*FORMAT_LIMIT, held=True)]
    for case in cases:
        with open(os.path.join(args.out, case["name"] + ".json"), "w") as handle:
            json.dump(case, handle, indent=2)
            handle.write("\n")


if __name__ == "__main__":
    main()
