import argparse
import os
import sys

import numpy as np

from tgl_model import channel
from tgl_model.constants import MAX_K, MAX_LAYERS, MAX_LEVELS, OMEGA
from tgl_model.context import bounds
from tgl_model.detector import prepare
from tgl_model.ingress import pack_perm
from tgl_model.kbest import kbest
from tgl_model.llr import llr
from tgl_model.pack import cand, complex_word, field, hex_word, pack_words
from tgl_model.rotation import rotate
from tgl_model.vectors import draw_matrix

RES_PER_RUN = 12
RE_HEADER_W = 12
CAND_W = 1 + 24 + MAX_LEVELS * 8


# CONTEXTS

def draw_context(rng, run):
    """Model context of one run, with the rotation fields drawn over their full range every fourth run."""
    h_re, h_im, sigma2, layers, ports = draw_matrix(rng, run)
    ctx = prepare(h_re, h_im, sigma2, layers, ports)
    ctx["h"] = (h_re[:ports, :layers] + 1j * h_im[:ports, :layers]) / 2048.0
    if run % 4 == 3:
        ctx["q_re"] = rng.integers(-32768, 32768, (MAX_LAYERS, 16))
        ctx["q_im"] = rng.integers(-32768, 32768, (MAX_LAYERS, 16))
        ctx["disp"] = rng.integers(-32768, 32768, MAX_LEVELS)
        ctx["recip"] = rng.integers(0, 1 << 24, MAX_LAYERS)
    return ctx


def rotation_beats(ctx):
    beats = [pack_words([complex_word(ctx["q_re"][r][k], ctx["q_im"][r][k]) for k in range(16)], 32)
             for r in range(MAX_LAYERS)]
    beats.append(pack_words(ctx["disp"], 16) | (pack_words(ctx["recip"], 24) << 256))
    return beats


# SAMPLES

def draw_samples(rng, ctx, modulation, run):
    """Samples (12, 16) of one run. Ports above the context's count carry garbage the unit must ignore."""
    layers, ports = ctx["layers"], ctx["ports"]
    bits = channel.random_bits(rng, (RES_PER_RUN, layers), modulation)
    noise = float(10 ** rng.uniform(-3.0, 0.0))
    y = channel.receive(rng, ctx["h"], bits, modulation, noise)
    if run % 5 == 1:
        y = y + channel.noise(rng, y.shape, 8.0)
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    garbage = rng.integers(-32768, 32768, (2, RES_PER_RUN, 16))
    y_re[:, ports:] = garbage[0][:, ports:]
    y_im[:, ports:] = garbage[1][:, ports:]
    full_scale = rng.random(RES_PER_RUN) < 0.1
    y_re[full_scale] = rng.choice([-32768, 32767], (int(full_scale.sum()), 16))
    y_im[full_scale] = rng.choice([-32768, 32767], (int(full_scale.sum()), 16))
    return y_re, y_im


# CANDIDATE LISTS

def draw_lists(rng, ctx, centers, modulation, k):
    """Candidate lists (12, 8) from the model's search, some replaced by drawn lists."""
    zmin, zmax = bounds(modulation)
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, ctx["layers"], k)
    pad = MAX_K - valid.shape[1]
    valid = np.concatenate([valid, np.zeros((RES_PER_RUN, pad), dtype=bool)], axis=1)
    metric = np.concatenate([metric, np.zeros((RES_PER_RUN, pad), dtype=np.int64)], axis=1)
    z = np.concatenate([z, np.zeros((RES_PER_RUN, pad, MAX_LEVELS), dtype=np.int64)], axis=1)
    low, high = OMEGA[modulation]
    for re in range(RES_PER_RUN):
        style = rng.integers(0, 8)
        if style == 0:
            z[re] = rng.integers(-128, 128, (MAX_K, MAX_LEVELS))
            metric[re] = rng.integers(0, 1 << 24, MAX_K)
            valid[re] = rng.random(MAX_K) < 0.7
        elif style == 1:
            z[re] = rng.integers(low, high + 1, (MAX_K, MAX_LEVELS))
            metric[re] = rng.integers(0, 4096, MAX_K) + int(rng.integers(0, 1 << 20))
            valid[re] = rng.random(MAX_K) < 0.9
        elif style == 2:
            valid[re] = False
        elif style == 3:
            valid[re] = False
            valid[re, 0] = True
    return valid, metric, z


# FILES

def write_vectors(rng, runs, out):
    files = {name: [] for name in ("rot_load", "llr_ctx", "re", "centers", "cand", "llr")}
    for run in range(runs):
        ctx = draw_context(rng, run)
        modulation = int(rng.integers(0, 4))
        k = int(rng.integers(1, MAX_K + 1))
        error = int(rng.random() < 0.15)
        layers, ports = ctx["layers"], ctx["ports"]

        files["rot_load"] += [hex_word(beat, 512) for beat in rotation_beats(ctx)]
        context_word = (((pack_perm(ctx["perm"]) << 16 | ctx["sigma2"]) << 24 | ctx["inv_s2"]) << 1) | error
        files["llr_ctx"].append(hex_word(context_word, 65))

        y_re, y_im = draw_samples(rng, ctx, modulation, run)
        centers, _ = rotate(ctx["q_re"], ctx["q_im"], ctx["disp"], ctx["recip"], y_re, y_im, ports, modulation)
        valid, metric, z = draw_lists(rng, ctx, centers, modulation, k)
        erased = rng.random(RES_PER_RUN) < 0.08
        expected = llr(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"], erased)

        for re in range(RES_PER_RUN):
            header = ((modulation << 5 | ports) << 4 | layers) << 1 | int(erased[re])
            samples = pack_words([complex_word(y_re[re][p], y_im[re][p]) for p in range(16)], 32)
            files["re"].append(hex_word(header << 512 | samples, RE_HEADER_W + 512))
            files["centers"].append(hex_word(pack_words(centers[re], 16), 256))
            words = [cand(valid[re][c], metric[re][c], z[re][c]) for c in range(MAX_K)]
            files["cand"].append(hex_word(pack_words(words, CAND_W), CAND_W * MAX_K))
            soft = [[field(expected[re][l][b], 8) if b < expected.shape[2] else 0 for b in range(8)]
                    for l in range(MAX_LAYERS)]
            files["llr"].append(hex_word(pack_words([pack_words(row, 8) for row in soft], 64), 512))

    for name, lines in files.items():
        with open(os.path.join(out, name + ".hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out, "count.hex"), "w") as handle:
        handle.write("{:08x}\n".format(runs))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=32)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    write_vectors(np.random.default_rng(args.seed), args.runs, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
