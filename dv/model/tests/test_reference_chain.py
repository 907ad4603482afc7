import numpy as np
import pytest

import reference
from tgl_model import channel
from tgl_model.constants import FOUR_A2, G_MOD, OMEGA, dimension_label, levels_per_dim
from tgl_model.detector import detect, prepare


def labels_of(modulation):
    levels = levels_per_dim(modulation)
    return {v: list(dimension_label(v, modulation)) for v in range(-(levels - 1), levels, 2)}


@pytest.mark.parametrize("seed", range(6))
def test_qr_against_plain_loops(seed):
    rng = np.random.default_rng(300 + seed)
    layers = int(rng.integers(1, 9))
    ports = int(rng.integers(layers, 17))
    gain = [1.0, 0.3, 4.0][seed % 3]
    h_re, h_im = channel.pad_channel(*channel.quantize(channel.rayleigh(rng, ports, layers, gain=gain)))
    sigma2 = [800, 0, 20000][seed % 3]
    ctx = prepare(h_re, h_im, sigma2, layers, ports)
    h_sorted = [[(int(ctx["h_re"][p][j]), int(ctx["h_im"][p][j])) for j in range(8)] for p in range(16)]
    r, q, d = reference.qr(h_sorted, ctx["sigma"], layers, ports)
    assert [[pair[0] for pair in row] for row in r] == ctx["r_re"].tolist()
    assert [[pair[1] for pair in row] for row in r] == ctx["r_im"].tolist()
    assert [[pair[0] for pair in row] for row in q] == ctx["q_re"].tolist()
    assert [[pair[1] for pair in row] for row in q] == ctx["q_im"].tolist()
    assert d == ctx["disp"].tolist()


@pytest.mark.parametrize("seed", range(8))
@pytest.mark.parametrize("cap", [None, 0, 3, 16])
def test_detection_against_plain_loops(seed, cap):
    rng = np.random.default_rng(400 + seed)
    modulation = seed % 4
    layers = 1 + (seed * 3) % 8
    ports = min(16, layers + seed % 3)
    k = 1 + (seed * 5) % 8
    h = channel.rayleigh(rng, ports, layers)
    sigma2 = 10 ** (-(8 + 3 * modulation) / 10)
    bits = channel.random_bits(rng, (3, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    sigma2_code = channel.quantize_sigma2(sigma2)
    if cap is None:
        ctx = prepare(h_re, h_im, sigma2_code, layers, ports)
    else:
        ctx = prepare(h_re, h_im, sigma2_code, layers, ports, modulation, True, cap)
    soft, _ = detect(ctx, y_re, y_im, modulation, k)
    for n in range(3):
        raw_h = [[(int(h_re[p][j]), int(h_im[p][j])) for j in range(8)] for p in range(16)]
        raw_y = [(int(y_re[n][p]), int(y_im[n][p])) for p in range(16)]
        expected, perm = reference.detect(raw_h, sigma2_code, raw_y, layers, ports, modulation, k,
                                          G_MOD[modulation], FOUR_A2[modulation], OMEGA[modulation],
                                          labels_of(modulation), cap)
        assert perm == ctx["perm"][:layers]
        assert soft[n, :layers].tolist() == expected


@pytest.mark.parametrize("style", ["full_scale", "equal_columns", "zero_column"])
def test_qr_corners_against_plain_loops(style):
    rng = np.random.default_rng(500)
    layers, ports = 4, 6
    h = channel.rayleigh(rng, ports, layers)
    sigma2 = 0
    if style == "full_scale":
        h = np.where(rng.random(h.shape) < 0.5, -16.0 - 16.0j, 15.999 + 15.999j)
        sigma2 = 65535
    elif style == "equal_columns":
        h[:, 2] = h[:, 0]
    else:
        h[:, 1] = 0
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    ctx = prepare(h_re, h_im, sigma2, layers, ports)
    h_sorted = [[(int(ctx["h_re"][p][j]), int(ctx["h_im"][p][j])) for j in range(8)] for p in range(16)]
    r, q, d = reference.qr(h_sorted, ctx["sigma"], layers, ports)
    assert [[pair[0] for pair in row] for row in r] == ctx["r_re"].tolist()
    assert [[pair[1] for pair in row] for row in r] == ctx["r_im"].tolist()
    assert [[pair[0] for pair in row] for row in q] == ctx["q_re"].tolist()
    assert d == ctx["disp"].tolist()
    assert ctx["recip"].tolist() == [reference.recip(row[i][0], 10, 14, 24) for i, row in enumerate(r)]


@pytest.mark.parametrize("seed", range(6))
def test_reduced_detection_against_plain_loops(seed):
    rng = np.random.default_rng(600 + seed)
    modulation = seed % 4
    layers = [2, 4, 8, 3, 6, 8][seed]
    ports = layers
    k = [8, 4, 8, 1, 5, 2][seed]
    h = channel.cap_heavy(rng, ports, layers, column_norm=[6.0, 3.0][seed % 2])
    sigma2 = 10 ** (-(12 + 3 * modulation) / 10)
    bits = channel.random_bits(rng, (4, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    sigma2_code = channel.quantize_sigma2(sigma2)
    ctx = prepare(h_re, h_im, sigma2_code, layers, ports, modulation, True, 16)
    assert ctx["reduced"]["swaps"] > 0
    assert not np.array_equal(ctx["t"], np.eye(16, dtype=np.int64))
    soft, _ = detect(ctx, y_re, y_im, modulation, k)
    raw_h = [[(int(h_re[p][j]), int(h_im[p][j])) for j in range(8)] for p in range(16)]
    for n in range(4):
        raw_y = [(int(y_re[n][p]), int(y_im[n][p])) for p in range(16)]
        expected, _ = reference.detect(raw_h, sigma2_code, raw_y, layers, ports, modulation, k, G_MOD[modulation],
                                       FOUR_A2[modulation], OMEGA[modulation], labels_of(modulation), 16)
        assert soft[n, :layers].tolist() == expected
