import numpy as np

from .constants import G_MOD, MAX_LAYERS, MAX_LEVELS
from .fixed import rnd, sat


def rotate_real(q, d, recips, y_re, y_im, ports, modulation):
    """Initial SIC centers (..., 16) S7.8 and y-hat for RE samples y (..., 16) S4.11.

    q (..., 16, 32), d (..., 16) and recips (..., 16) are the real rows of the context, broadcast
    against the RE axis.
    """
    y_re = np.asarray(y_re, dtype=np.int64)
    y_im = np.asarray(y_im, dtype=np.int64)
    port_mask = (np.arange(y_re.shape[-1]) < ports).astype(np.int64)
    u = np.zeros(y_re.shape[:-1] + (2 * y_re.shape[-1],), dtype=np.int64)
    u[..., 0::2] = y_re * port_mask
    u[..., 1::2] = y_im * port_mask

    acc = (np.asarray(q, dtype=np.int64) * u[..., None, :]).sum(axis=-1)
    t = rnd(acc * G_MOD[modulation], 30)
    yhat = sat(t + (np.asarray(d, dtype=np.int64) >> 1), 16)
    return sat(rnd(yhat * np.asarray(recips, dtype=np.int64), 14), 16), yhat


def rotate(q_re, q_im, disp, recips, y_re, y_im, ports, modulation):
    """rotate_real on the complex QR outputs: q_re, q_im (..., 8, 16), disp (..., 16), recips (..., 8)."""
    q_re = np.asarray(q_re, dtype=np.int64)
    q_im = np.asarray(q_im, dtype=np.int64)
    q = np.zeros(q_re.shape[:-2] + (MAX_LEVELS, 2 * q_re.shape[-1]), dtype=np.int64)
    q[..., 0::2, 0::2] = q_re
    q[..., 0::2, 1::2] = sat(-q_im, 16)
    q[..., 1::2, 0::2] = q_im
    q[..., 1::2, 1::2] = q_re
    recip_level = np.repeat(np.asarray(recips, dtype=np.int64), 2, axis=-1)
    assert q_re.shape[-2] == MAX_LAYERS
    return rotate_real(q, disp, recip_level, y_re, y_im, ports, modulation)
