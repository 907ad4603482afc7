import argparse
import sys

import numpy as np

from . import channel
from .constants import MAX_K, MAX_LEVELS, OMEGA
from .context import bounds
from .detector import prepare_batch
from .ingress import pack_perm
from .kbest import kbest
from .pack import CAND_W, KB_LEVEL_W, MAT_HDR_W, cand, complex_word, hex_word, kb_level, mat_hdr, pack_words
from .prep import PREP_KIND, qr_beats, real_form
from .rotation import rotate


# RANDOM MATRICES

def draw_matrix(rng, index):
    """Raw channel codes, sigma^2, layers and ports of one drawn matrix, with corner cases mixed in."""
    layers = int(rng.integers(1, 9))
    ports = int(rng.integers(layers, 17))
    style = index % 8
    gain = float(rng.choice([0.25, 0.5, 1.0, 1.0, 2.0]))
    h = channel.rayleigh(rng, ports, layers, gain=gain)
    sigma2 = float(10 ** rng.uniform(-3.0, 0.3))

    if style == 1 and layers >= 2:
        h[:, 1] = h[:, 0]
        sigma2 = 0.0
    elif style == 2:
        sigma2 = 0.0
    elif style == 3:
        h = channel.rayleigh(rng, ports, layers, gain=5.0)
    elif style == 4:
        h = np.where(rng.random(h.shape) < 0.5, -16.0 - 16.0j, 15.999 + 15.999j)
    elif style == 5:
        h[:, rng.integers(0, layers)] = 0.0

    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    return h_re, h_im, channel.quantize_sigma2(sigma2), layers, ports


def write_qrd(rng, count, out, readmemh):
    draws = [draw_matrix(rng, index) for index in range(count)]
    contexts = prepare_batch([(d[0], d[1]) for d in draws], [d[2] for d in draws], [d[3] for d in draws],
                             [d[4] for d in draws])
    mat_lines, prep_lines, text = [], [], []
    for index, ((_, _, sigma2, layers, ports), ctx) in enumerate(zip(draws, contexts)):
        header = mat_hdr({"slot": index % 512, "prb": index % 273, "bank": index & 1, "layers": layers,
                          "ports": ports, "modulation": index % 4, "swap_cap": 16, "perm": pack_perm(ctx["perm"]),
                          "sigma2": sigma2, "sigma": ctx["sigma"], "inv_s2": ctx["inv_s2"]})
        for row in range(16):
            data = pack_words([complex_word(ctx["h_re"][row][j], ctx["h_im"][row][j]) for j in range(8)], 32)
            last = int(row == 15)
            text.append("M {} {:x} {} {}".format(hex_word(header, MAT_HDR_W), row, last, hex_word(data, 256)))
            mat_lines.append(hex_word((((header << 4) | row) << 1 | last) << 256 | data, MAT_HDR_W + 261))
        beats = qr_beats(real_form(ctx))
        for number, (name, beat_index, data) in enumerate(beats):
            kind = PREP_KIND[name]
            last = int(number == len(beats) - 1)
            text.append("P {:x} {:x} {} {}".format(kind, beat_index, last, hex_word(data, 512)))
            prep_lines.append(hex_word((((kind << 4) | beat_index) << 1 | last) << 512 | data, 520))

    with open(out, "w") as handle:
        handle.write("\n".join(text) + "\n")
    if readmemh:
        with open(out + ".mat", "w") as handle:
            handle.write("\n".join(mat_lines) + "\n")
        with open(out + ".prep", "w") as handle:
            handle.write("\n".join(prep_lines) + "\n")


# RANDOM TREE INPUTS

def draw_re(rng):
    modulation = int(rng.integers(0, 4))
    layers = int(rng.integers(1, 9))
    k = int(rng.integers(1, MAX_K + 1))
    ports = int(rng.integers(layers, 17))
    h = channel.rayleigh(rng, ports, layers)
    sigma2 = float(10 ** rng.uniform(-3.0, -0.5))
    bits = channel.random_bits(rng, (1, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    return {"modulation": modulation, "layers": layers, "k": k, "ports": ports, "h": (h_re, h_im),
            "sigma2": channel.quantize_sigma2(sigma2), "y": y}


def tree_inputs(rng, index, draw, ctx):
    """Centers, tree fields and bounds of one RE, with the corner cases mixed in."""
    modulation, ports = draw["modulation"], draw["ports"]
    style = index % 6
    y = draw["y"]
    if style == 1:
        y = y + channel.noise(rng, y.shape, 4.0)
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    centers, _ = rotate(ctx["q_re"], ctx["q_im"], ctx["disp"], ctx["recip"], y_re, y_im, ports, modulation)
    centers = centers[0]
    nr, r2 = ctx["nr"], ctx["r2"]
    if style == 2:
        zmin, zmax = OMEGA[modulation]
        outside = rng.choice([zmin - 20, zmax + 20, -128, 127], size=MAX_LEVELS)
        pick = rng.random(MAX_LEVELS) < 0.5
        centers = np.where(pick, outside * 256 + rng.integers(-255, 256, MAX_LEVELS), centers)
        centers = np.clip(centers, -32768, 32767)
    elif style == 3:
        centers = rng.integers(-32768, 32768, MAX_LEVELS)
        nr = np.triu(rng.integers(-32768, 32768, (MAX_LEVELS, MAX_LEVELS)), 1)
        r2 = rng.integers(0, 65536, MAX_LEVELS)
    elif style == 4:
        centers = (rng.integers(-4, 5, MAX_LEVELS) * 256 + 128).astype(np.int64)
    zmin, zmax = bounds(modulation)
    return np.asarray(centers, dtype=np.int64), nr, r2, zmin, zmax


def write_kbest(rng, count, out, with_trace=False):
    draws = [draw_re(rng) for _ in range(count)]
    contexts = prepare_batch([d["h"] for d in draws], [d["sigma2"] for d in draws], [d["layers"] for d in draws],
                             [d["ports"] for d in draws])
    text, trace_text = [], []
    for index, (draw, ctx) in enumerate(zip(draws, contexts)):
        layers, k, modulation = draw["layers"], draw["k"], draw["modulation"]
        centers, nr, r2, zmin, zmax = tree_inputs(rng, index, draw, ctx)
        trace = []
        valid, metric, z = kbest(centers, nr, r2, zmin, zmax, layers, k, trace)
        for level, level_valid, level_metric, level_z, level_centers in trace:
            for rank in range(level_valid.shape[1]):
                word = cand(level_valid[0, rank], level_metric[0, rank], level_z[0, rank])
                trace_text.append("S {} {:x} {:x} {} {}".format(index, level, rank, hex_word(word, CAND_W),
                                                             hex_word(pack_words(level_centers[0, rank], 16), 256)))
        text.append("I {:x} {:x} {:x} {}".format(layers, k, modulation, hex_word(pack_words(centers, 16), 256)))
        for level in range(MAX_LEVELS):
            column = [nr[i][level] if i < level else 0 for i in range(MAX_LEVELS)]
            word = kb_level(column, r2[level], zmin[level], zmax[level])
            text.append("L {:x} {}".format(level, hex_word(word, KB_LEVEL_W)))
        for rank in range(MAX_K):
            if rank < valid.shape[1]:
                word = cand(valid[0, rank], metric[0, rank], z[0, rank])
            else:
                word = cand(False, 0, [0] * MAX_LEVELS)
            text.append("C {:x} {}".format(rank, hex_word(word, CAND_W)))
    with open(out, "w") as handle:
        handle.write("\n".join(text) + "\n")
    if with_trace:
        with open(out + ".trace", "w") as handle:
            handle.write("\n".join(trace_text) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m tgl_model.vectors")
    parser.add_argument("unit", choices=("qrd", "kbest"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=16)
    parser.add_argument("--out", required=True)
    parser.add_argument("--readmemh", action="store_true", help="qrd: also write one wide word per beat")
    parser.add_argument("--trace", action="store_true", help="kbest: also write the survivors of every level")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    if args.unit == "qrd":
        write_qrd(rng, args.count, args.out, args.readmemh)
    else:
        write_kbest(rng, args.count, args.out, args.trace)
    return 0


if __name__ == "__main__":
    sys.exit(main())
