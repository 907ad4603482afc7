import numpy as np

from .constants import BOUND_SUM_W, MAX_LEVELS, OMEGA, Z_MAX


def bounds(tinv, layers, modulation):
    """Per-level integer bounds (zmin, zmax), 16 each, of the reduced lattice, clamped to [-Z_MAX, Z_MAX]."""
    wmin, wmax = OMEGA[int(modulation)]
    n = 2 * int(layers)
    zmin = np.full(MAX_LEVELS, wmin, dtype=np.int64)
    zmax = np.full(MAX_LEVELS, wmax, dtype=np.int64)
    limit = 1 << (BOUND_SUM_W - 1)
    for level in range(n):
        row = [int(v) for v in tinv[level][:n]]
        low = sum(v * wmin if v > 0 else v * wmax for v in row)
        high = sum(v * wmax if v > 0 else v * wmin for v in row)
        assert -limit <= low and high < limit, "bound row sum past {} bits".format(BOUND_SUM_W)
        zmin[level] = max(low, -Z_MAX)
        zmax[level] = min(high, Z_MAX)
    return zmin, zmax
