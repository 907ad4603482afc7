import numpy as np

from .constants import MAX_LEVELS, OMEGA
from .fixed import rnd, sat, usat


def real_r(r_re, r_im):
    """Interleaved real R (..., 16, 16) from complex upper-triangular codes (..., 8, 8)."""
    shape = r_re.shape[:-2] + (MAX_LEVELS, MAX_LEVELS)
    real = np.zeros(shape, dtype=np.int64)
    real[..., 0::2, 0::2] = r_re
    real[..., 0::2, 1::2] = -r_im
    real[..., 1::2, 0::2] = r_im
    real[..., 1::2, 1::2] = r_re
    upper = np.triu(np.ones((MAX_LEVELS, MAX_LEVELS), dtype=bool))
    return np.where(upper, real, 0)


def tree_fields(r_re, r_im, recips):
    """Normalized columns nr[i][l] (S4.11, i < l) and r2[l] (U8.8)."""
    rreal = real_r(np.asarray(r_re, dtype=np.int64), np.asarray(r_im, dtype=np.int64))
    recip_level = np.repeat(np.asarray(recips, dtype=np.int64), 2, axis=-1)
    strict = np.triu(np.ones((MAX_LEVELS, MAX_LEVELS), dtype=bool), 1)
    nr = np.where(strict, sat(rnd(rreal * recip_level[..., :, None], 13), 16), 0)
    diag = np.repeat(np.diagonal(np.asarray(r_re, dtype=np.int64), axis1=-2, axis2=-1), 2, axis=-1)
    r2 = usat(rnd(diag * diag, 12), 16)
    return nr, r2


def bounds(modulation):
    zmin, zmax = OMEGA[modulation]
    return (np.full(MAX_LEVELS, zmin, dtype=np.int64), np.full(MAX_LEVELS, zmax, dtype=np.int64))


def build_context(ingress, qr, index=None):
    """One context from the channel ingress record and batch QR outputs (row index of the batch)."""
    pick = (lambda a: a[index]) if index is not None else (lambda a: a)
    ctx = dict(ingress)
    for key in ("r_re", "r_im", "q_re", "q_im", "disp", "recip"):
        ctx[key] = np.array(pick(qr[key]), dtype=np.int64)
    ctx["nr"], ctx["r2"] = tree_fields(ctx["r_re"], ctx["r_im"], ctx["recip"])
    return ctx
