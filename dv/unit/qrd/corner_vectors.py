#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tgl_model import channel, vectors  # noqa: E402

# (layers, ports, sigma2, channel kind)
CORNERS = [
    (4, 8, 0.1, "zero"),
    (8, 16, 0.0, "zero"),
    (1, 1, 0.05, "random"),
    (1, 16, 0.05, "random"),
    (1, 4, 0.0, "random"),
    (2, 16, 0.0, "equal"),
    (8, 16, 0.0, "equal"),
    (8, 8, 0.01, "random"),
    (8, 16, 0.5, "full"),
    (3, 3, 2.0, "random"),
    (8, 16, 0.0, "random"),
    (5, 12, 0.001, "strong"),
]


def draw_corner(rng, index):
    layers, ports, sigma2, kind = CORNERS[index % len(CORNERS)]
    h = channel.rayleigh(rng, ports, layers)
    if kind == "zero":
        h = np.zeros_like(h)
    elif kind == "equal":
        h[:, 1] = h[:, 0]
    elif kind == "full":
        h = np.where(rng.random(h.shape) < 0.5, -16.0 - 16.0j, 15.999 + 15.999j)
    elif kind == "strong":
        h = channel.rayleigh(rng, ports, layers, gain=5.0)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    return h_re, h_im, channel.quantize_sigma2(sigma2), layers, ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=len(CORNERS))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    vectors.draw_matrix = draw_corner
    vectors.write_qrd(np.random.default_rng(args.seed), args.count, args.out, True)


if __name__ == "__main__":
    main()
