import numpy as np

from .constants import MAX_LEVELS, OMEGA

Z_MAX = 127


def bounds(tinv, layers, modulation):
    """Per-level integer bounds (zmin, zmax), 16 each, of the reduced lattice, clamped to [-Z_MAX, Z_MAX]."""
    wmin, wmax = OMEGA[int(modulation)]
    n = 2 * int(layers)
    zmin = np.full(MAX_LEVELS, wmin, dtype=np.int64)
    zmax = np.full(MAX_LEVELS, wmax, dtype=np.int64)
    for level in range(n):
        row = [int(v) for v in tinv[level][:n]]
        zmin[level] = max(sum(v * wmin if v > 0 else v * wmax for v in row), -Z_MAX)
        zmax[level] = min(sum(v * wmax if v > 0 else v * wmin for v in row), Z_MAX)
    return zmin, zmax
