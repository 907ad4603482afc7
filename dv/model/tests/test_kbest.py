import numpy as np
import pytest

from reference import exhaustive as reference_exhaustive
from reference import kbest as reference_kbest
from tgl_model import channel
from tgl_model.constants import OMEGA
from tgl_model.context import bounds
from tgl_model.detector import prepare
from tgl_model.kbest import enumeration, kbest
from tgl_model.llr import llr
from tgl_model.rotation import rotate


def real_tree(rng, layers, ports, modulation, snr_db):
    h = channel.rayleigh(rng, ports, layers)
    sigma2 = 10 ** (-snr_db / 10)
    bits = channel.random_bits(rng, (1, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    y_re, y_im = channel.pad_samples(*channel.quantize(y))
    ctx = prepare(h_re, h_im, channel.quantize_sigma2(sigma2), layers, ports)
    centers, _ = rotate(ctx["q_re"], ctx["q_im"], ctx["disp"], ctx["recip"], y_re, y_im, ports, modulation)
    return ctx, centers[0]


def test_enumeration_order():
    centers = np.array([0, 128, 127, 129, -5000, 5000, 300, -128])
    order = enumeration(centers, -3, 4, 8)
    for center, row in zip(centers, order):
        first = min(max((center + 128) >> 8, -3), 4)
        assert row[0] == first
        distance = [abs(center - z * 256) for z in row]
        assert distance == sorted(distance)
        for a, b in zip(row, row[1:]):
            if abs(center - a * 256) == abs(center - b * 256):
                assert a > b
    assert list(order[1]) == [1, 0, 2, -1, 3, -2, 4, -3]


@pytest.mark.parametrize("seed", range(12))
def test_matches_plain_reference(seed):
    rng = np.random.default_rng(100 + seed)
    modulation = seed % 4
    layers = 1 + seed % 5
    k = 1 + (seed * 3) % 8
    ctx, centers = real_tree(rng, layers, min(16, layers + 2), modulation, 12.0)
    if seed % 3 == 2:
        centers = rng.integers(-32768, 32768, 16)
    zmin, zmax = bounds(modulation)
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, layers, k)
    expected = reference_kbest([int(c) for c in centers], ctx["nr"].tolist(), ctx["r2"].tolist(),
                               zmin.tolist(), zmax.tolist(), layers, k)
    assert int(valid[0].sum()) == len(expected)
    for rank, (ref_metric, ref_z, _) in enumerate(expected):
        assert metric[0, rank] == ref_metric
        assert list(z[0, rank]) == ref_z
    assert not valid[0, len(expected):].any()
    assert not metric[0, len(expected):].any() and not z[0, len(expected):].any()


@pytest.mark.parametrize("layers, modulation", [(1, 0), (2, 0), (1, 1), (1, 2), (2, 1)])
def test_all_leaves_equals_exhaustive(layers, modulation):
    rng = np.random.default_rng(layers * 10 + modulation)
    ctx, centers = real_tree(rng, layers, 4, modulation, 6.0)
    zmin, zmax = bounds(modulation)
    width = OMEGA[modulation][1] - OMEGA[modulation][0] + 1
    leaves = width ** (2 * layers)
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, layers, leaves)
    assert valid.all()
    every = reference_exhaustive([int(c) for c in centers], ctx["nr"].tolist(), ctx["r2"].tolist(),
                                 zmin.tolist(), zmax.tolist(), layers)
    assert sorted(metric[0].tolist()) == sorted(m for m, _ in every)

    listed = llr(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"])
    ref_metric = np.array([[m for m, _ in every]])
    ref_z = np.array([[zz for _, zz in every]])
    full = llr(np.ones_like(ref_metric, dtype=bool), ref_metric, ref_z, layers, modulation, ctx["sigma2"],
               ctx["inv_s2"])
    assert np.array_equal(listed, full)


def test_short_lists_are_padded():
    rng = np.random.default_rng(9)
    ctx, centers = real_tree(rng, 1, 2, 0, 10.0)
    zmin, zmax = bounds(0)
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, 1, 8)
    assert valid[0].tolist() == [True] * 4 + [False] * 4
    assert not metric[0, 4:].any() and not z[0, 4:].any()
    assert np.all(np.diff(metric[0, :4]) >= 0)


def test_survivors_are_smallest_children():
    rng = np.random.default_rng(11)
    ctx, centers = real_tree(rng, 4, 8, 2, 15.0)
    zmin, zmax = bounds(2)
    for k in range(1, 9):
        valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, 4, k)
        assert valid[0].all()
        assert np.all(np.diff(metric[0]) >= 0)


def test_bounds_per_re_against_plain_loops():
    rng = np.random.default_rng(77)
    count = 300
    for layers, k in [(1, 3), (2, 8), (4, 5), (8, 8), (6, 1)]:
        centers = rng.integers(-32768, 32768, (count, 16))
        centers[::3] = rng.integers(-1500, 1500, (len(centers[::3]), 16))
        nr = np.triu(rng.integers(-6000, 6000, (count, 16, 16)), 1)
        r2 = rng.integers(0, 3000, (count, 16))
        low = rng.integers(-127, 20, (count, 16))
        width = rng.choice([1, 2, 3, 8, 40, 200], (count, 16))
        zmin = low
        zmax = np.minimum(low + width - 1, 127)
        valid, metric, z = kbest(centers, nr, r2, zmin, zmax, layers, k)
        for n in range(0, count, 7):
            expected = reference_kbest(centers[n].tolist(), nr[n].tolist(), r2[n].tolist(), zmin[n].tolist(),
                                       zmax[n].tolist(), layers, k)
            assert valid[n].sum() == len(expected)
            for rank, (path_metric, path_z, _) in enumerate(expected):
                assert metric[n, rank] == path_metric and z[n, rank].tolist() == path_z


def test_bounds_per_re_match_shared_bounds():
    rng = np.random.default_rng(78)
    for modulation in range(4):
        ctx, _ = real_tree(rng, 8, 12, modulation, 10.0)
        centers = rng.integers(-3000, 3000, (200, 16))
        zmin, zmax = bounds(modulation)
        shared = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, 8, 8)
        per_re = kbest(centers, ctx["nr"], ctx["r2"], np.tile(zmin, (200, 1)), np.tile(zmax, (200, 1)), 8, 8)
        for a, b in zip(shared, per_re):
            assert np.array_equal(a, b)
