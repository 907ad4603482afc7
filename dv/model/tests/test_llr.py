import numpy as np

from tgl_model.constants import FOUR_A2
from tgl_model.fixed import rnd
from tgl_model.llr import llr, llr_scale


def candidates(rows):
    z = np.zeros((1, len(rows), 16), dtype=np.int64)
    metric = np.zeros((1, len(rows)), dtype=np.int64)
    for index, (value, levels) in enumerate(rows):
        metric[0, index] = value
        z[0, index, :len(levels)] = levels
    return np.ones((1, len(rows)), dtype=bool), metric, z


def test_single_layer_qpsk_values():
    inv_s2 = 10240
    valid, metric, z = candidates([(100, [1, 1]), (300, [0, 1])])
    out = llr(valid, metric, z, 1, 0, 0, inv_s2)
    scale = llr_scale(inv_s2, 0)
    assert scale == (inv_s2 * FOUR_A2[0]) >> 14
    assert out[0, 0, 0] == min(127, rnd(200 * int(scale), 22))
    assert out[0, 0, 1] == 127


def test_bias_correction_and_clamp():
    sigma2 = 4096
    valid, metric, z = candidates([(5000, [2, 0]), (5100, [-1, 0])])
    out = llr(valid, metric, z, 1, 1, sigma2, 4096)
    energy_first = 3 * 3 + 1
    energy_second = 3 * 3 + 1
    corrected = [5000 - ((sigma2 * energy_first) >> 10), 5100 - ((sigma2 * energy_second) >> 10)]
    scale = int(llr_scale(4096, 1))
    assert out[0, 0, 0] == max(-127, min(127, rnd((corrected[1] - corrected[0]) * scale, 22)))
    assert out[0, 0, 1:].tolist() == [-127, -127, 127]


def test_no_opposite_value_clamps_negative():
    valid, metric, z = candidates([(10, [0, 0]), (20, [0, 0])])
    out = llr(valid, metric, z, 1, 0, 100, 1000)
    assert out[0, 0].tolist() == [-127, -127]


def test_invalid_candidates_and_erasure():
    valid, metric, z = candidates([(10, [1, 1]), (0, [0, 0])])
    valid[0, 1] = False
    out = llr(valid, metric, z, 1, 0, 100, 1000)
    assert out[0, 0].tolist() == [127, 127]
    erased = llr(valid, metric, z, 1, 0, 100, 1000, erased=[True])
    assert not erased.any()


def test_zero_noise_saturates_unless_tied():
    valid, metric, z = candidates([(64, [1, 1]), (65, [0, 1]), (64, [1, 0])])
    out = llr(valid, metric, z, 1, 0, 0, (1 << 24) - 1)
    assert out[0, 0].tolist() == [127, 0]
