import numpy as np

from .constants import (FOUR_A2, LLR_CLAMP, LLR_SCALE_W, MAX_LAYERS, bits_per_symbol, dimension_label,
                        levels_per_dim)
from .fixed import rnd, sat, usat


def label_table(modulation):
    """Bits of every lattice integer z in Omega', shape (levels, bits per dimension), index z - zmin."""
    levels = levels_per_dim(modulation)
    zmin = -(levels // 2 - 1)
    return zmin, np.array([dimension_label(2 * z - 1, modulation) for z in range(zmin, zmin + levels)],
                          dtype=np.int64)


def llr_scale(inv_s2, modulation):
    return usat((np.asarray(inv_s2, dtype=np.int64) * FOUR_A2[modulation]) >> 14, LLR_SCALE_W)


def back_transform(z, layers, t=None):
    """x = T z over the leading 2L levels, (..., K, 2L); without T, x = z."""
    z = np.asarray(z, dtype=np.int64)[..., :2 * layers]
    if t is None:
        return z
    t = np.asarray(t, dtype=np.int64)[..., :2 * layers, :2 * layers]
    if t.ndim == 2:
        return z @ t.T
    return np.einsum("nij,nkj->nki", t, z)


def candidate_bits(z, layers, modulation, t=None):
    """Bits of each candidate, (..., 8, Qm) per sorted layer in NR bit order, and S.

    t is T, (16, 16) for all REs or (N, 16, 16) per RE, and None without the reduction.
    """
    z = np.asarray(z, dtype=np.int64)
    levels = levels_per_dim(modulation)
    qm = bits_per_symbol(modulation)
    amplitude = sat(2 * back_transform(z, layers, t) - 1, 9)
    energy = (amplitude * amplitude).sum(axis=-1)
    clamped = np.clip(amplitude, -(levels - 1), levels - 1)
    zmin, table = label_table(modulation)
    labels = table[(clamped + 1) // 2 - zmin]
    bits = np.zeros(z.shape[:-1] + (MAX_LAYERS, qm), dtype=np.int64)
    bits[..., :layers, 0::2] = labels[..., 0::2, :]
    bits[..., :layers, 1::2] = labels[..., 1::2, :]
    return bits, energy


def llr(valid, metric, z, layers, modulation, sigma2, inv_s2, erased=None, t=None):
    """Max-log LLRs (N, 8, Qm) per sorted layer, S7.0 in quarter nats, with x = T z when t is given."""
    valid = np.asarray(valid, dtype=bool)
    metric = np.asarray(metric, dtype=np.int64)
    count = valid.shape[0]
    qm = bits_per_symbol(modulation)
    bits, energy = candidate_bits(z, layers, modulation, t)
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=np.int64), (count,))
    corrected = metric - ((sigma2[:, None] * energy) >> 10)
    scale = np.broadcast_to(llr_scale(inv_s2, modulation), (count,))[:, None, None]

    big = 1 << 62
    value = np.where(valid, corrected, big)[:, :, None, None]
    min0 = np.where(bits == 0, value, big).min(axis=1)
    min1 = np.where(bits == 1, value, big).min(axis=1)
    has0 = min0 < big
    has1 = min1 < big

    out = np.zeros((count, MAX_LAYERS, qm), dtype=np.int64)
    both = has0 & has1
    difference = np.where(both, min1 - min0, 0)
    assert (np.abs(difference) * (scale >> 20)).max(initial=0) < (1 << 42)
    soft = np.clip(sat(rnd(difference * scale, 22), 8), -LLR_CLAMP, LLR_CLAMP)
    out = np.where(both, soft, out)
    out = np.where(has0 & ~has1, LLR_CLAMP, out)
    out = np.where(has1 & ~has0, -LLR_CLAMP, out)
    out[:, layers:, :] = 0
    if erased is not None:
        out[np.asarray(erased, dtype=bool)] = 0
    return out
