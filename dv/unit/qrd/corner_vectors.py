#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tgl_model import channel, vectors  # noqa: E402
from tgl_model.pack import pack_words  # noqa: E402

# Where the model has its own real form, every context is checked against it as well.
try:
    from tgl_model import prep as model_prep  # noqa: E402
except ImportError:
    model_prep = None

LAYERS = 8
LEVELS = 16
PORTS = 16
PREP_DIAG, PREP_RCOL, PREP_QROW = 0, 1, 2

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


# REAL FORM

def neg_sat(value):
    return min(-int(value), 32767)


def real_form(ctx):
    """Rr (16 x 16), Qr (16 x 32), d and the 16 reciprocals from the complex QR outputs."""
    r = np.zeros((LEVELS, LEVELS), dtype=np.int64)
    for a in range(LAYERS):
        for b in range(a, LAYERS):
            re, im = int(ctx["r_re"][a][b]), int(ctx["r_im"][a][b])
            r[2 * a][2 * b] = re
            r[2 * a + 1][2 * b + 1] = re
            if a < b:
                r[2 * a][2 * b + 1] = neg_sat(im)
                r[2 * a + 1][2 * b] = im
    q = np.zeros((LEVELS, 2 * PORTS), dtype=np.int64)
    for a in range(LAYERS):
        for k in range(PORTS):
            re, im = int(ctx["q_re"][a][k]), int(ctx["q_im"][a][k])
            q[2 * a][2 * k] = re
            q[2 * a][2 * k + 1] = neg_sat(im)
            q[2 * a + 1][2 * k] = im
            q[2 * a + 1][2 * k + 1] = re
    recip = np.repeat(np.asarray(ctx["recip"], dtype=np.int64), 2)
    return {"r": r, "q": q, "d": np.asarray(ctx["disp"], dtype=np.int64), "recip": recip}


def real_beats(ctx):
    """The 34 QR beats in real form as (kind, index, last, data)."""
    real = real_form(ctx)
    if model_prep is not None:
        assert all(np.array_equal(real[key], value) for key, value in model_prep.real_form(ctx).items()), \
            "the model's real form disagrees with this script"
    beats = [(PREP_DIAG, 0, 0, pack_words(real["recip"], 24)), (PREP_DIAG, 1, 0, pack_words(real["d"], 16))]
    for col in range(LEVELS):
        beats.append((PREP_RCOL, col, 0, pack_words(real["r"][:, col], 16)))
    for row in range(LEVELS):
        beats.append((PREP_QROW, row, int(row == LEVELS - 1), pack_words(real["q"][row], 16)))
    return beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=len(CORNERS))
    parser.add_argument("--style", choices=("corner", "random"), default="corner")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.style == "corner":
        vectors.draw_matrix = draw_corner
    vectors.prep_beats = real_beats
    vectors.write_qrd(np.random.default_rng(args.seed), args.count, args.out, True)


if __name__ == "__main__":
    main()
