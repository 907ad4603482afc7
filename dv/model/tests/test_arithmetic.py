import math

import numpy as np
import pytest

from tgl_model.constants import FOUR_A2, G_MOD, amplitude
from tgl_model.fixed import (CORDIC_KINV, WordOverflow, check_word, comp, cordic_rotate, cordic_vector, isqrt,
                             recip, rnd, sat, usat)


def test_rounding_and_saturation():
    assert rnd(5, 1) == 3
    assert rnd(-5, 1) == -2
    assert rnd(-6, 2) == -1
    assert rnd(7, 0) == 7
    assert sat(40000, 16) == 32767
    assert sat(-40000, 16) == -32768
    assert usat(-3, 8) == 0
    assert usat(300, 8) == 255


@pytest.mark.parametrize("frac_in, frac_out, width", [(10, 14, 24), (14, 10, 24)])
def test_recip_against_closed_form(frac_in, frac_out, width):
    rng = np.random.default_rng(7)
    values = list(range(1, 2048)) + [int(v) for v in rng.integers(1, 1 << 16, 4000)]
    for v in values:
        exact = 2.0 ** (frac_in + frac_out) / v
        result = recip(v, frac_in, frac_out, width)
        if exact >= (1 << width) - 1:
            assert result >= (1 << width) - 1 - exact * 2 ** -15
        else:
            assert abs(result - exact) <= max(1.0, exact * 2 ** -15), (v, result, exact)


def test_recip_zero_saturates():
    assert recip(0, 10, 14, 24) == (1 << 24) - 1
    assert recip(0, 14, 10, 24) == (1 << 24) - 1


def test_isqrt():
    rng = np.random.default_rng(3)
    for v in [0, 1, 2, 3, 4, 65535 << 14] + [int(x) for x in rng.integers(0, 1 << 30, 2000)]:
        root = isqrt(v)
        assert root * root <= v < (root + 1) * (root + 1)


def test_constants():
    gain = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(16))
    assert CORDIC_KINV == round(2 ** 16 / gain)
    for modulation in range(4):
        a = amplitude(modulation)
        assert G_MOD[modulation] == math.floor(2 ** 13 / (2 * a) + 0.5)
        assert FOUR_A2[modulation] == math.floor(2 ** 22 * 4 * a * a + 0.5)


def test_cordic_vectoring_gives_magnitude():
    rng = np.random.default_rng(5)
    x = rng.integers(-(1 << 21), 1 << 21, 500)
    y = rng.integers(-(1 << 21), 1 << 21, 500)
    x = np.abs(x)
    mag, residual, directions = cordic_vector(x, y)
    assert np.all(np.abs(comp(mag) - np.hypot(x, y)) <= 8)
    assert np.all(np.abs(residual) <= (mag >> 14) + 32)
    back_x, back_y = cordic_rotate(x, y, directions)
    assert np.array_equal(back_x, mag) and np.array_equal(back_y, residual)


def test_zero_y_turns_minus():
    _, _, directions = cordic_vector(np.array([100]), np.array([0]))
    assert directions[0, 0] == -1


def test_word_check_can_fail():
    with pytest.raises(WordOverflow):
        check_word(np.array([1 << 27]))
    with pytest.raises(WordOverflow):
        cordic_vector(np.array([(1 << 27) - 10]), np.array([(1 << 27) - 10]))
