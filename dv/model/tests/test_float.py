import numpy as np
import pytest

from tgl_model import channel
from tgl_model.detector import prepare_batch
from tgl_model.float_model import (bounds_float, detect_float, exhaustive_ml, lll_float, real_rows, real_upper,
                                   sorted_mmse_qr)


@pytest.mark.parametrize("layers, modulation", [(2, 1), (1, 2), (3, 0)])
def test_kbest_with_every_leaf_is_max_log_ml(layers, modulation):
    rng = np.random.default_rng(layers + 7 * modulation)
    ports = layers + 1
    sigma2 = 0.2
    h = channel.rayleigh(rng, ports, layers)
    bits = channel.random_bits(rng, (6, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    leaves = (1 << (modulation + 1)) ** (2 * layers)
    listed = detect_float(h, y, sigma2, layers, modulation, leaves)
    exact = exhaustive_ml(h, y, sigma2, layers, modulation)
    assert np.allclose(listed, exact, rtol=1e-6, atol=1e-6)


def test_small_list_is_close_at_high_snr():
    rng = np.random.default_rng(3)
    layers, modulation, sigma2 = 4, 1, 10 ** -2.0
    h = channel.rayleigh(rng, 4, layers)
    bits = channel.random_bits(rng, (8, layers), modulation)
    y = channel.receive(rng, h, bits, modulation, sigma2)
    listed = detect_float(h, y, sigma2, layers, modulation, 8)
    exact = exhaustive_ml(h, y, sigma2, layers, modulation)
    assert np.array_equal(listed < 0, exact < 0)


def float_reduction(h, sigma2, layers, modulation, cap):
    _, r, qh = sorted_mmse_qr(h, sigma2, layers)
    rreal = real_upper(r)
    q = real_rows(qh)
    d = rreal @ np.ones(2 * layers)
    return rreal, q, d, lll_float(rreal, q, d, modulation, cap)


def test_double_precision_reduction_conditions():
    rng = np.random.default_rng(21)
    flagged = 0
    for trial in range(150):
        layers = 1 + trial % 8
        ports = int(rng.integers(layers, 17))
        h = channel.cap_heavy(rng, ports, layers) if trial % 3 == 0 else channel.rayleigh(rng, ports, layers)
        modulation = trial % 4
        rreal, q, d, reduced = float_reduction(h, 10 ** rng.uniform(-4, 0), layers, modulation, 16)
        r, t, tinv = reduced["r"], reduced["t"], reduced["tinv"]
        n = 2 * layers
        assert np.array_equal(t @ tinv, np.eye(n, dtype=np.int64))
        assert abs(round(np.linalg.det(t))) == 1
        assert np.allclose(r.T @ r, t.T @ rreal.T @ rreal @ t, atol=1e-9 * (1 + np.abs(rreal).max() ** 2))
        assert np.allclose(reduced["q"].T @ reduced["q"], q.T @ q, atol=1e-9)
        assert np.isclose(np.linalg.norm(reduced["d"]), np.linalg.norm(d))
        assert np.allclose(np.tril(r, -1), 0) and np.all(np.diag(r) >= 0)
        zmin, zmax = bounds_float(tinv, modulation)
        assert zmin.min() >= -127 and zmax.max() <= 127
        if reduced["cap_reached"] or reduced["degenerate"]:
            flagged += 1
            continue
        for j in range(n):
            for k in range(j + 1, n):
                assert abs(r[j, k]) <= r[j, j] / 2 + 1e-9
        for k in range(1, n):
            assert 3 * r[k - 1, k - 1] ** 2 <= 4 * (r[k - 1, k] ** 2 + r[k, k] ** 2) + 1e-9
    assert flagged < 75


def test_double_precision_reduction_matches_bit_true():
    rng = np.random.default_rng(22)
    layers = ports = 8
    sigma2 = 0.01
    channels = [channel.rayleigh(rng, ports, layers) for _ in range(100)]
    code = channel.quantize_sigma2(sigma2)
    contexts = prepare_batch([channel.pad_channel(*channel.quantize(h)) for h in channels], [code] * 100, layers,
                             ports, 2, True, 16)
    same = 0
    for h, ctx in zip(channels, contexts):
        reduced = float_reduction(h, code / 16384.0, layers, 2, 16)[3]
        same += np.array_equal(reduced["t"], ctx["t"][:16, :16])
    assert same >= 85


def test_double_precision_with_reduction_detects_at_high_snr():
    rng = np.random.default_rng(23)
    layers, modulation, sigma2 = 8, 2, 10 ** -3.0
    errors = {True: 0, False: 0}
    for _ in range(20):
        h = channel.rayleigh(rng, 8, layers)
        bits = channel.random_bits(rng, (8, layers), modulation)
        y = channel.receive(rng, h, bits, modulation, sigma2)
        for lr in errors:
            soft = detect_float(h, y, sigma2, layers, modulation, 8, lr, 16)
            errors[lr] += int(((soft < 0).astype(int) != bits.reshape(8, -1)).sum())
    assert errors[True] <= errors[False] and errors[True] < 10


def test_double_precision_degenerate_needs_both_entries_zero():
    reduced = lll_float(np.array([[1.0, 0.0], [0.0, 0.0]]), np.eye(2), np.zeros(2), 0, 16)
    assert reduced["degenerate"] and reduced["swaps"] == 0

    # A pair far below 2^-10 is swapped, and the multiplier of the next size reduction is then 2^16, far above
    # MU_MAX.
    tiny = 2.0 ** -17
    reduced = lll_float(np.array([[1.0, tiny], [0.0, tiny]]), np.eye(2), np.zeros(2), 0, 16)
    assert not reduced["degenerate"] and reduced["swaps"] == 1 and reduced["overflow"]
