import numpy as np

from tgl_model import channel, lll, prep
from tgl_model.bounds import bounds
from tgl_model.detector import prepare


def field(word, low, width, signed=True):
    value = (word >> low) & ((1 << width) - 1)
    return value - (1 << width) if signed and value >> (width - 1) else value


def reduced_context(seed, layers, ports, modulation):
    rng = np.random.default_rng(seed)
    h = channel.cap_heavy(rng, ports, layers)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    ctx = prepare(h_re, h_im, channel.quantize_sigma2(1e-3), layers, ports)
    return lll.reduce(prep.real_form(ctx), layers, modulation, 16)


def test_reduction_beats_decode():
    reduced = reduced_context(1, 6, 8, 1)
    assert reduced["swaps"] > 0 and np.abs(reduced["t"]).max() > 1
    zmin, zmax = bounds(reduced["tinv"], 6, 1)
    beats = prep.lr_beats(reduced, zmin, zmax)
    assert [(kind, index) for kind, index, _ in beats] == (
        [("TINV", b) for b in range(8)] + [("T", b) for b in range(8)] + [("BOUNDS", 0)]
        + [("DIAG", 0), ("DIAG", 1)] + [("RCOL", l) for l in range(16)] + [("QROW", r) for r in range(16)])
    assert len(prep.lll_beats(reduced)) == prep.BEATS_LLL == 50 and len(prep.qr_beats(reduced)) == prep.BEATS_QR
    assert len(beats) == prep.BEATS_LR == 51
    for kind, index, data in beats:
        assert data >> prep.PREP_W == 0
        if kind in ("T", "TINV"):
            matrix = reduced["t" if kind == "T" else "tinv"]
            for i in range(2):
                for j in range(16):
                    assert field(data, 256 * i + 16 * j, 16) == matrix[2 * index + i][j]
        elif kind == "BOUNDS":
            assert [field(data, 8 * l, 8) for l in range(16)] == zmin.tolist()
            assert [field(data, 128 + 8 * l, 8) for l in range(16)] == zmax.tolist()
            assert data >> 256 == 0
        elif kind == "DIAG" and index == 0:
            assert [field(data, 24 * i, 24, False) for i in range(16)] == reduced["recip"].tolist()
        elif kind == "DIAG":
            assert [field(data, 16 * i, 16) for i in range(16)] == reduced["d"].tolist()
        elif kind == "RCOL":
            assert [field(data, 16 * i, 16) for i in range(16)] == reduced["r"][:, index].tolist()
        else:
            assert [field(data, 16 * m, 16) for m in range(32)] == reduced["q"][index].tolist()


def test_matrix_words_round_trip():
    rng = np.random.default_rng(4)
    matrix = rng.integers(-32767, 32768, (16, 16))
    matrix[0][0], matrix[15][15], matrix[9][4] = 32767, -32767, -1
    words = prep.matrix_words(matrix)
    assert len(words) == prep.T_BEATS == 8 and all(word >> prep.PREP_W == 0 for word in words)
    decoded = [[field(words[b], 256 * i + 16 * j, 16) for j in range(16)] for b in range(8) for i in range(2)]
    assert np.array_equal(np.array(decoded), matrix)
    assert field(words[4], 256 + 16 * 4, 16) == -1 and words[7] >> 496 == 32769


def test_status_word():
    reduced = {"swaps": 200, "cap_reached": True, "overflow": False, "degenerate": True}
    assert prep.status_word(reduced) == 200 | (1 << 8) | (1 << 10)
    reduced = {"swaps": 3, "cap_reached": False, "overflow": True, "degenerate": False}
    assert prep.status_word(reduced) == 3 | (1 << 9)
