import numpy as np

from .constants import MAX_LAYERS, MAX_LEVELS, MAX_PORTS, RECIP_FRAC, RECIP_W, R_FRAC, T_W
from .fixed import recip, sat
from .pack import field, pack_words

PREP_KIND = {"DIAG": 0, "RCOL": 1, "QROW": 2, "T": 3, "TINV": 4, "BOUNDS": 5}
PREP_W = 512
T_BEATS = MAX_LEVELS // 2
BEATS_QR = 34
BEATS_LLL = 2 * T_BEATS + BEATS_QR
BEATS_LR = BEATS_LLL + 1
Q_COLUMNS = 2 * MAX_PORTS


# REAL FORM

def real_form(qr_out):
    """Real form of QR outputs: r (..., 16, 16), q (..., 16, 32), d (..., 16), recip (..., 16).

    qr_out holds r_re, r_im (..., 8, 8), q_re, q_im (..., 8, 16) and disp (..., 16), as qrd.qr_outputs
    returns them for a batch or build_context for one context. Leading axes carry through.
    """
    r_re = np.asarray(qr_out["r_re"], dtype=np.int64)
    r_im = np.asarray(qr_out["r_im"], dtype=np.int64)
    q_re = np.asarray(qr_out["q_re"], dtype=np.int64)
    q_im = np.asarray(qr_out["q_im"], dtype=np.int64)
    lead = r_re.shape[:-2]

    upper = np.triu(np.ones((MAX_LAYERS, MAX_LAYERS), dtype=bool))
    r = np.zeros(lead + (MAX_LEVELS, MAX_LEVELS), dtype=np.int64)
    r[..., 0::2, 0::2] = np.where(upper, r_re, 0)
    r[..., 0::2, 1::2] = np.where(upper, sat(-r_im, 16), 0)
    r[..., 1::2, 0::2] = np.where(upper, r_im, 0)
    r[..., 1::2, 1::2] = np.where(upper, r_re, 0)
    r = np.where(np.triu(np.ones((MAX_LEVELS, MAX_LEVELS), dtype=bool)), r, 0)

    q = np.zeros(lead + (MAX_LEVELS, Q_COLUMNS), dtype=np.int64)
    q[..., 0::2, 0::2] = q_re
    q[..., 0::2, 1::2] = sat(-q_im, 16)
    q[..., 1::2, 0::2] = q_im
    q[..., 1::2, 1::2] = q_re

    d = np.array(qr_out["disp"], dtype=np.int64)
    diagonal = np.diagonal(r, axis1=-2, axis2=-1)
    recips = np.vectorize(lambda v: recip(int(v), R_FRAC, RECIP_FRAC, RECIP_W), otypes=[np.int64])(diagonal)
    return {"r": r, "q": q, "d": d, "recip": np.asarray(recips, dtype=np.int64).reshape(diagonal.shape)}


# PREP BEATS

def matrix_words(matrix):
    """Eight 512-bit words of a 16 x 16 integer matrix, rows 2b and 2b+1 in word b, 16 bits per entry.

    The PREP_T and PREP_TINV beats and the T beats of the LLR load share this packing.
    """
    return [pack_words([int(matrix[2 * b + i][j]) for i in range(2) for j in range(MAX_LEVELS)], T_W)
            for b in range(T_BEATS)]


def _matrix_beats(kind, matrix):
    return [(kind, b, word) for b, word in enumerate(matrix_words(matrix))]


def qr_beats(real):
    """The 34 beats DIAG 0-1, RCOL 0-15, QROW 0-15 of one context as (kind, index, data)."""
    beats = [("DIAG", 0, pack_words(real["recip"], 24)), ("DIAG", 1, pack_words(real["d"], 16))]
    for column in range(MAX_LEVELS):
        beats.append(("RCOL", column, pack_words([real["r"][i][column] for i in range(MAX_LEVELS)], 16)))
    for row in range(MAX_LEVELS):
        beats.append(("QROW", row, pack_words(real["q"][row], 16)))
    return beats


def lll_beats(reduced):
    """The 50 beats TINV 0-7, T 0-7 and the QR beats of a reduced context."""
    return _matrix_beats("TINV", reduced["tinv"]) + _matrix_beats("T", reduced["t"]) + qr_beats(reduced)


def bounds_beat(zmin, zmax):
    return pack_words(zmin, 8) | (pack_words(zmax, 8) << 128)


def lr_beats(reduced, zmin, zmax):
    """The 51 beats out of the bounds unit: the reduction beats with BOUNDS after T 7."""
    beats = lll_beats(reduced)
    return beats[:2 * T_BEATS] + [("BOUNDS", 0, bounds_beat(zmin, zmax))] + beats[2 * T_BEATS:]


def status_word(reduced):
    """lll_status_t: swaps in [7:0], degenerate [8], overflow [9], cap_reached [10]."""
    return (field(reduced["swaps"], 8) | (int(bool(reduced["degenerate"])) << 8)
            | (int(bool(reduced["overflow"])) << 9) | (int(bool(reduced["cap_reached"])) << 10))
