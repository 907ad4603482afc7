import itertools

import numpy as np
import pytest

from tgl_model.channel import modulate
from tgl_model.constants import amplitude, bits_per_symbol
from tgl_model.llr import candidate_bits


@pytest.mark.parametrize("modulation", [0, 1, 2, 3])
def test_labels_match_nr_mapper(modulation):
    qm = bits_per_symbol(modulation)
    patterns = np.array(list(itertools.product([0, 1], repeat=qm)), dtype=np.int64)
    symbols = modulate(patterns, modulation) / amplitude(modulation)
    level_i = np.rint(symbols.real).astype(np.int64)
    level_q = np.rint(symbols.imag).astype(np.int64)
    z = np.zeros((patterns.shape[0], 16), dtype=np.int64)
    z[:, 0] = (level_i + 1) // 2
    z[:, 1] = (level_q + 1) // 2
    bits, energy = candidate_bits(z, 1, modulation)
    assert np.array_equal(bits[:, 0, :], patterns)
    assert np.array_equal(energy, level_i ** 2 + level_q ** 2)


def test_labels_of_table():
    z = np.zeros((8, 16), dtype=np.int64)
    z[:, 0] = np.arange(-3, 5)
    bits, _ = candidate_bits(z, 1, 2)
    text = ["".join(str(b) for b in row[0, 0::2]) for row in bits]
    assert text == ["111", "110", "100", "101", "001", "000", "010", "011"]
