import argparse
import os
import sys

import numpy as np

from tgl_model import channel
from tgl_model.constants import G_MOD, MAX_K, MAX_LAYERS, MAX_LEVELS, OMEGA, T_MAX, Z_MAX
from tgl_model.detector import prepare
from tgl_model.fixed import rnd, sat
from tgl_model.ingress import pack_perm
from tgl_model.iter import list_entries
from tgl_model.kbest import kbest
from tgl_model.llr import llr
from tgl_model.pack import cand, complex_word, field, hex_word, pack_words
from tgl_model.prep import matrix_words
from tgl_model.rotation import rotate_real
from tgl_model.vectors import draw_matrix

RES_PER_RUN = 12
RE_HEADER_W = 12
CAND_W = 1 + 24 + MAX_LEVELS * 8
STORE_W = MAX_K + MAX_K * 64 + MAX_K * 24 + 32


# ROTATION CONTEXTS

def draw_context(rng, run, modulation):
    """Model context of one run. One run in four is reduced by the model, half of them on a channel that
    needs many swaps, and another run in four has its rotation fields drawn over their full range."""
    h_re, h_im, sigma2, layers, ports = draw_matrix(rng, run)
    if run % 8 == 5:
        h_re, h_im = channel.pad_channel(*channel.quantize(channel.cap_heavy(rng, ports, layers)))
    ctx = prepare(h_re, h_im, sigma2, layers, ports, modulation, lr=run % 4 == 1)
    ctx["h"] = (h_re[:ports, :layers] + 1j * h_im[:ports, :layers]) / 2048.0
    ctx["rows"] = ctx["reduced"]["q"]
    ctx["disp_real"] = ctx["reduced"]["d"]
    ctx["recip_real"] = ctx["reduced"]["recip"]
    if run % 4 == 3:
        ctx["rows"] = rng.integers(-32768, 32768, (MAX_LEVELS, 32))
        ctx["disp_real"] = rng.integers(-32768, 32768, MAX_LEVELS)
        ctx["recip_real"] = rng.integers(0, 1 << 24, MAX_LEVELS)
    return ctx


def complex_row_sums(ctx, y_re, y_im, modulation):
    """Centers of a context without reduction from the complex rows of Q1^H, as the rotation computed them
    before it took real rows."""
    port_mask = np.arange(16) < ctx["ports"]
    y_re = np.where(port_mask, y_re, 0)
    y_im = np.where(port_mask, y_im, 0)
    acc = np.zeros((y_re.shape[0], MAX_LEVELS), dtype=np.int64)
    acc[:, 0::2] = y_re @ ctx["q_re"].T - y_im @ ctx["q_im"].T
    acc[:, 1::2] = y_im @ ctx["q_re"].T + y_re @ ctx["q_im"].T
    yhat = sat(rnd(acc * G_MOD[modulation], 30) + (ctx["disp"] >> 1), 16)
    return sat(rnd(yhat * np.repeat(ctx["recip"], 2), 14), 16)


def rotation_beats(ctx):
    beats = [pack_words(ctx["rows"][r], 16) for r in range(MAX_LEVELS)]
    beats.append(pack_words(ctx["recip_real"], 24))
    beats.append(pack_words(ctx["disp_real"], 16))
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


def centers_of(ctx, y_re, y_im, modulation, run):
    """Model centers. Without reduction they must equal the complex row sums bit for bit."""
    centers, _ = rotate_real(ctx["rows"], ctx["disp_real"], ctx["recip_real"], y_re, y_im, ctx["ports"],
                             modulation)
    if run % 4 in (0, 2) and not (ctx["q_im"] == -32768).any():
        assert (complex_row_sums(ctx, y_re, y_im, modulation) == centers).all(), "real rows differ"
    return centers


# TRANSFORMS

TRANSFORM_STYLES = 5
WIDE_STYLE = 4
WIDE_GROUP = 1 << 23  # a group sum that needs all 25 bits
WIDE_X = 1 << 25  # an x that needs all 27 bits


def draw_transform(rng, layers, style):
    """T of one run: the identity, a unimodular product of a few column operations and swaps, full-range
    entries with garbage outside the used dimensions, or wide rows."""
    n = 2 * layers
    t = np.eye(MAX_LEVELS, dtype=np.int64)
    if style == 0:
        return t
    if style == 3:
        t[:, :] = rng.integers(-T_MAX, T_MAX + 1, (MAX_LEVELS, MAX_LEVELS))
        t[rng.random((MAX_LEVELS, MAX_LEVELS)) < 0.1] = rng.choice([-T_MAX, T_MAX])
        return t
    if style == WIDE_STYLE:
        return wide_transform(rng, n)
    for _ in range(int(rng.integers(1, 4 * n + 1))):
        if n > 1 and rng.random() < 0.3:
            a, b = rng.choice(n, 2, replace=False)
            t[:, [a, b]] = t[:, [b, a]]
        elif n > 1:
            j, k = rng.choice(n, 2, replace=False)
            mu = int(rng.choice([-2, -1, 1, 2]))
            column = t[:, k] + mu * t[:, j]
            if np.abs(column).max() <= T_MAX:
                t[:, k] = column
    assert round(abs(np.linalg.det(t[:n, :n].astype(float)))) == 1
    return t


def wide_transform(rng, n):
    """Rows of entries near +-T_MAX. Most rows sum to 0 to 3 in magnitude over the used columns, with the
    entries of one sign ahead of the others, so a list of equal z near +-Z_MAX gives group sums at the ends
    of their range and an x small enough to stay clear of the saturation. The other rows keep one sign and
    reach the largest |x|."""
    t = np.zeros((MAX_LEVELS, MAX_LEVELS), dtype=np.int64)
    half = n // 2
    for row in range(MAX_LEVELS):
        sign = 1 if rng.random() < 0.5 else -1
        if rng.random() < 0.25:
            t[row] = sign * (T_MAX - rng.integers(0, 4, MAX_LEVELS))
            continue
        magnitude = T_MAX - rng.integers(0, 4, half)
        t[row, :half] = sign * magnitude
        t[row, half:n] = -sign * magnitude[rng.permutation(half)]
        t[row, 0] -= sign * int(rng.integers(0, 4))
        t[row, n:] = rng.integers(-T_MAX, T_MAX + 1, MAX_LEVELS - n)
    assert np.abs(t).max() <= T_MAX
    return t


def transform_reach(t, z, valid, layers):
    """Largest |sum of a group of four products| and |x| over the valid candidates, and the levels whose x
    stays unsaturated although a group of its row passes WIDE_GROUP."""
    n = 2 * layers
    products = np.zeros(z.shape[:2] + (n, MAX_LEVELS), dtype=np.int64)
    products[..., :n] = t[None, None, :n, :n] * z[:, :, None, :n]
    products = products[valid]
    if products.size == 0:
        return 0, 0, 0
    groups = products.reshape(products.shape[:2] + (MAX_LEVELS // 4, 4)).sum(axis=-1)
    x = products.sum(axis=-1)
    exact = (np.abs(groups).max(axis=-1) > WIDE_GROUP) & (np.abs(2 * x - 1) <= 256)
    return int(np.abs(groups).max()), int(np.abs(x).max()), int(exact.sum())


# CANDIDATE LISTS

def draw_lists(rng, ctx, centers, modulation, k, wide):
    """Candidate lists (12, 8) from the model's search, some replaced by drawn lists. With a wide transform
    most lists hold z at the bound ends, equal over a candidate's levels or drawn per level."""
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], ctx["zmin"], ctx["zmax"], ctx["layers"], k)
    pad = MAX_K - valid.shape[1]
    valid = np.concatenate([valid, np.zeros((RES_PER_RUN, pad), dtype=bool)], axis=1)
    metric = np.concatenate([metric, np.zeros((RES_PER_RUN, pad), dtype=np.int64)], axis=1)
    z = np.concatenate([z, np.zeros((RES_PER_RUN, pad, MAX_LEVELS), dtype=np.int64)], axis=1)
    low, high = OMEGA[modulation]
    ends = np.array([-Z_MAX - 1, -Z_MAX, Z_MAX, low, high])
    for re in range(RES_PER_RUN):
        style = rng.integers(0, 8)
        if wide and style < 6:
            if style < 4:
                z[re] = rng.choice(ends, (MAX_K, 1))
            else:
                z[re] = rng.choice(ends, (MAX_K, MAX_LEVELS))
            metric[re] = rng.integers(0, 1 << 24, MAX_K)
            valid[re] = rng.random(MAX_K) < 0.9
        elif style == 0:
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
        elif style == 4:
            z[re] = rng.choice([-128, -127, 127], (MAX_K, MAX_LEVELS))
            valid[re] = rng.random(MAX_K) < 0.8
    return valid, metric, z


# PACKING

def pack_llr(soft):
    rows = [[field(soft[l][b], 8) if b < soft.shape[1] else 0 for b in range(8)] for l in range(MAX_LAYERS)]
    return hex_word(pack_words([pack_words(row, 8) for row in rows], 64), 512)


def pack_store(stored, bits, delta, scale):
    """cand_valid, bits [candidate][8 * layer + bit], delta and scale, most significant first."""
    label_words = []
    for c in range(MAX_K):
        word = 0
        for layer in range(MAX_LAYERS):
            for bit in range(bits.shape[2]):
                word |= int(bits[c][layer][bit]) << (8 * layer + bit)
        label_words.append(word)
    word = pack_words(stored, 1)
    word = (word << (MAX_K * 64)) | pack_words(label_words, 64)
    word = (word << (MAX_K * 24)) | pack_words(delta, 24)
    return hex_word((word << 32) | int(scale), STORE_W)


# FILES

def write_vectors(rng, runs, out):
    names = ("rot_load", "llr_load", "re", "centers", "cand", "llr", "llr_lr", "store_lr")
    files = {name: [] for name in names}
    widest_group, widest_x, exact_levels = 0, 0, 0
    for run in range(runs):
        modulation = int(rng.integers(0, 4))
        ctx = draw_context(rng, run, modulation)
        k = int(rng.integers(1, MAX_K + 1))
        error = int(rng.random() < 0.15)
        layers, ports = ctx["layers"], ctx["ports"]
        style = (run // 2) % TRANSFORM_STYLES
        wide = run % 4 != 1 and style == WIDE_STYLE
        t = ctx["t"] if run % 4 == 1 else draw_transform(rng, layers, style)

        files["rot_load"] += [hex_word(beat, 512) for beat in rotation_beats(ctx)]
        base_word = (((pack_perm(ctx["perm"]) << 16 | ctx["sigma2"]) << 24 | ctx["inv_s2"]) << 1) | error
        files["llr_load"] += [hex_word(beat, 512) for beat in [base_word] + matrix_words(t)]

        y_re, y_im = draw_samples(rng, ctx, modulation, run)
        centers = centers_of(ctx, y_re, y_im, modulation, run)
        valid, metric, z = draw_lists(rng, ctx, centers, modulation, k, wide)
        erased = rng.random(RES_PER_RUN) < 0.08
        group, x, exact = transform_reach(t, z, valid, layers)
        widest_group = max(widest_group, group)
        widest_x = max(widest_x, x)
        exact_levels += exact

        # The unit without reduction sees T = I, and the unit with it the run's T.
        plain = llr(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"], erased)
        reduced = llr(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"], erased, t)

        # An erased RE stores no list, and an invalid candidate stores neither bits nor delta.
        fields = list_entries(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"], t[None])
        store_valid = fields["valid"] & ~erased[:, None]
        per_layer = fields["bits"].reshape(RES_PER_RUN, MAX_K, layers, -1)
        store_bits = np.zeros((RES_PER_RUN, MAX_K, MAX_LAYERS, per_layer.shape[3]), dtype=np.int64)
        store_bits[:, :, :layers, :] = per_layer
        store_bits = np.where(store_valid[:, :, None, None], store_bits, 0)
        store_delta = np.where(store_valid, fields["delta"], 0)

        for re in range(RES_PER_RUN):
            header = ((modulation << 5 | ports) << 4 | layers) << 1 | int(erased[re])
            samples = pack_words([complex_word(y_re[re][p], y_im[re][p]) for p in range(16)], 32)
            files["re"].append(hex_word(header << 512 | samples, RE_HEADER_W + 512))
            files["centers"].append(hex_word(pack_words(centers[re], 16), 256))
            words = [cand(valid[re][c], metric[re][c], z[re][c]) for c in range(MAX_K)]
            files["cand"].append(hex_word(pack_words(words, CAND_W), CAND_W * MAX_K))
            files["llr"].append(pack_llr(plain[re]))
            files["llr_lr"].append(pack_llr(reduced[re]))
            files["store_lr"].append(pack_store(store_valid[re], store_bits[re], store_delta[re],
                                                fields["scale"][re]))

    # The wide transforms must reach the top bits of the group and level sums of the back-transform.
    reach = "groups reach {}, x reaches {}, {} exact levels".format(widest_group, widest_x, exact_levels)
    assert widest_group > WIDE_GROUP and widest_x > WIDE_X and exact_levels > 0, reach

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
