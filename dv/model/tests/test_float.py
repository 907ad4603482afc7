import numpy as np
import pytest

from tgl_model import channel
from tgl_model.float_model import detect_float, exhaustive_ml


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
