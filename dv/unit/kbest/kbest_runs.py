#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from tgl_model.kbest import kbest

MAX_LEVELS = 16
MAX_K = 8
RUN_RES = 12
CAND_W = 1 + 24 + MAX_LEVELS * 8


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_dump(path):
    res = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "I":
                word = int(fields[4], 16)
                res.append({"layers": int(fields[1], 16), "k": int(fields[2], 16), "modulation": int(fields[3], 16),
                            "centers": [signed(word >> (16 * i), 16) for i in range(MAX_LEVELS)], "levels": []})
            elif fields[0] == "L":
                res[-1]["levels"].append(fields[2])
    return res


def unpack_level(text):
    word = int(text, 16)
    zmax = signed(word, 8)
    zmin = signed(word >> 8, 8)
    r2 = (word >> 16) & 0xFFFF
    column = [signed(word >> (32 + 16 * i), 16) for i in range(MAX_LEVELS)]
    return column, r2, zmin, zmax


def cand_word(valid, metric, z):
    word = (1 if valid else 0) << 24 | (int(metric) & 0xFFFFFF)
    for i in reversed(range(MAX_LEVELS)):
        word = word << 8 | (int(z[i]) & 0xFF)
    return word


def write_runs(dump, runs, out):
    text = []
    for run in range(runs):
        source = dump[run % len(dump)]
        nr = np.zeros((MAX_LEVELS, MAX_LEVELS), dtype=np.int64)
        r2 = np.zeros(MAX_LEVELS, dtype=np.int64)
        zmin = np.zeros(MAX_LEVELS, dtype=np.int64)
        zmax = np.zeros(MAX_LEVELS, dtype=np.int64)
        for level, word in enumerate(source["levels"]):
            column, r2[level], zmin[level], zmax[level] = unpack_level(word)
            nr[:level, level] = column[:level]
        levels = list(source["levels"])
        if run % 4 == 3:
            # Bounds as a reduced basis may leave them: shifted, wide or a single value.
            rng = np.random.default_rng(run)
            for level in range(MAX_LEVELS):
                low = int(rng.integers(-128, 120))
                high = min(low + int(rng.choice([0, 1, 3, 15, 60])), 127)
                zmin[level], zmax[level] = low, high
                word = int(levels[level], 16) & ~0xFFFF | (low & 0xFF) << 8 | (high & 0xFF)
                levels[level] = "{:0{}x}".format(word, len(levels[level]))
        # Every K and layer count meets every draw style of the dump.
        k = run % MAX_K + 1
        layers = (run // MAX_K) % 8 + 1
        picks = [(run * RUN_RES + index * 7) % len(dump) for index in range(RUN_RES)]
        centers = np.array([dump[pick]["centers"] for pick in picks], dtype=np.int64)
        if run % 5 == 2:
            # Repeated centers give equal metrics between parents.
            centers[1::2] = centers[0::2]
        valid, metric, z = kbest(centers, nr, r2, zmin, zmax, layers, k)
        for index in range(RUN_RES):
            word = 0
            for i in reversed(range(MAX_LEVELS)):
                word = word << 16 | (int(centers[index, i]) & 0xFFFF)
            text.append("I {:x} {:x} {:x} {:064x}".format(layers, k, source["modulation"], word))
            for level, level_word in enumerate(levels):
                text.append("L {:x} {}".format(level, level_word))
            for rank in range(MAX_K):
                if rank < valid.shape[1]:
                    word = cand_word(valid[index, rank], metric[index, rank], z[index, rank])
                else:
                    word = 0
                text.append("C {:x} {:0{}x}".format(rank, word, (CAND_W + 3) // 4))
    with open(out, "w") as handle:
        handle.write("\n".join(text) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Regroup a tree-search vector dump into PRB runs of twelve REs that share one context. "
        "A run takes the tree fields and bounds of one dumped RE and the centers of twelve, with K and the "
        "layer count stepping through every value, and its expected lists come from tgl_model.kbest.")
    parser.add_argument("--dump", required=True, help="output of python3 -m tgl_model.vectors kbest")
    parser.add_argument("--runs", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    write_runs(read_dump(args.dump), args.runs, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
