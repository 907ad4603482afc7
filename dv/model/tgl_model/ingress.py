import numpy as np

from .constants import INV_S2_FRAC, INV_S2_W, MAX_LAYERS, MAX_PORTS, SIGMA2_FRAC
from .fixed import isqrt, recip


def noise_terms(sigma2):
    sigma = isqrt(int(sigma2) << SIGMA2_FRAC)
    inv_s2 = recip(int(sigma2), SIGMA2_FRAC, INV_S2_FRAC, INV_S2_W)
    return sigma, inv_s2


def sort_channel(h_re, h_im, layers, ports):
    """Column-sorted 16 x 8 channel and the permutation, from S4.11 codes [port][layer]."""
    h_re = np.asarray(h_re, dtype=np.int64)
    h_im = np.asarray(h_im, dtype=np.int64)
    used_re = np.zeros((MAX_PORTS, MAX_LAYERS), dtype=np.int64)
    used_im = np.zeros((MAX_PORTS, MAX_LAYERS), dtype=np.int64)
    used_re[:ports, :layers] = h_re[:ports, :layers]
    used_im[:ports, :layers] = h_im[:ports, :layers]

    norms = [int((used_re[:, j] ** 2 + used_im[:, j] ** 2).sum()) for j in range(layers)]
    order = sorted(range(layers), key=lambda j: norms[j])
    perm = order + list(range(layers, MAX_LAYERS))

    sorted_re = np.zeros_like(used_re)
    sorted_im = np.zeros_like(used_im)
    for k in range(layers):
        sorted_re[:, k] = used_re[:, perm[k]]
        sorted_im[:, k] = used_im[:, perm[k]]
    return sorted_re, sorted_im, perm, norms


def channel_ingress(h_re, h_im, sigma2, layers, ports):
    sorted_re, sorted_im, perm, norms = sort_channel(h_re, h_im, layers, ports)
    sigma, inv_s2 = noise_terms(sigma2)
    return {
        "h_re": sorted_re,
        "h_im": sorted_im,
        "perm": perm,
        "norms": norms,
        "sigma2": int(sigma2),
        "sigma": sigma,
        "inv_s2": inv_s2,
        "layers": int(layers),
        "ports": int(ports),
    }


def pack_perm(perm):
    return sum((int(p) & 7) << (3 * k) for k, p in enumerate(perm))
