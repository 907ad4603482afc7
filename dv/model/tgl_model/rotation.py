import numpy as np

from .constants import G_MOD, MAX_LEVELS
from .fixed import rnd, sat


def rotate(q_re, q_im, disp, recips, y_re, y_im, ports, modulation):
    """Initial SIC centers (..., 16) S7.8 for RE samples y (..., 16) S4.11.

    q_re, q_im (..., 8, 16), disp (..., 16), recips (..., 8) broadcast against the RE axis.
    """
    q_re = np.asarray(q_re, dtype=np.int64)
    q_im = np.asarray(q_im, dtype=np.int64)
    y_re = np.asarray(y_re, dtype=np.int64)
    y_im = np.asarray(y_im, dtype=np.int64)
    port_mask = (np.arange(y_re.shape[-1]) < ports).astype(np.int64)
    y_re = y_re * port_mask
    y_im = y_im * port_mask

    acc_re = (q_re * y_re[..., None, :] - q_im * y_im[..., None, :]).sum(axis=-1)
    acc_im = (q_re * y_im[..., None, :] + q_im * y_re[..., None, :]).sum(axis=-1)
    shape = acc_re.shape[:-1] + (MAX_LEVELS,)
    acc = np.zeros(shape, dtype=np.int64)
    acc[..., 0::2] = acc_re
    acc[..., 1::2] = acc_im

    g = G_MOD[modulation]
    t = rnd(acc * g, 30)
    yhat = sat(t + (np.asarray(disp, dtype=np.int64) >> 1), 16)
    recip_level = np.repeat(np.asarray(recips, dtype=np.int64), 2, axis=-1)
    return sat(rnd(yhat * recip_level, 14), 16), yhat
