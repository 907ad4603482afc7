import numpy as np

from . import lll, prep
from .bounds import bounds as reduced_bounds
from .constants import MAX_LEVELS, OMEGA
from .fixed import rnd, sat, usat


def tree_fields(r, recips):
    """Normalized columns nr[i][l] (S4.11, i < l) and r2[l] (U8.8) from a real R and its 16 reciprocals."""
    r = np.asarray(r, dtype=np.int64)
    recips = np.asarray(recips, dtype=np.int64)
    strict = np.triu(np.ones((MAX_LEVELS, MAX_LEVELS), dtype=bool), 1)
    nr = np.where(strict, sat(rnd(r * recips[..., :, None], 13), 16), 0)
    diag = np.diagonal(r, axis1=-2, axis2=-1)
    r2 = usat(rnd(diag * diag, 12), 16)
    return nr, r2


def bounds(modulation):
    zmin, zmax = OMEGA[modulation]
    return (np.full(MAX_LEVELS, zmin, dtype=np.int64), np.full(MAX_LEVELS, zmax, dtype=np.int64))


def build_context(ingress, qr, index=None, modulation=None, lr=False, cap=16):
    """One context from the channel ingress record and batch QR outputs (row index of the batch).

    With lr the real form goes through the lattice reduction at the job's modulation and swap cap,
    otherwise T is the identity. The tree fields come from the final R, and the bounds from Tinv
    (or Omega' without the reduction). The bounds are None when no modulation is given.
    """
    pick = (lambda a: a[index]) if index is not None else (lambda a: a)
    ctx = dict(ingress)
    for key in ("r_re", "r_im", "q_re", "q_im", "disp", "recip"):
        ctx[key] = np.array(pick(qr[key]), dtype=np.int64)

    ctx["real"] = prep.real_form(ctx)
    return with_reduction(ctx, modulation, lr, cap)


def with_reduction(ctx, modulation=None, lr=False, cap=16):
    """A copy of a context with the reduction (or T = I), tree fields and bounds of its real form."""
    ctx = dict(ctx)
    if lr:
        if modulation is None:
            raise ValueError("the reduction needs the job's modulation")
        ctx["reduced"] = lll.reduce(ctx["real"], ctx["layers"], modulation, cap)
    else:
        ctx["reduced"] = lll.identity(ctx["real"])
    final = ctx["reduced"]
    r = np.asarray(final["r"], dtype=np.int64)
    if np.any(np.tril(r, -1)) or np.any(np.diagonal(r) < 0):
        raise ValueError("R of a context is not upper triangular with a non-negative diagonal")
    ctx["t"] = final["t"]
    ctx["nr"], ctx["r2"] = tree_fields(final["r"], final["recip"])

    ctx["zmin"] = ctx["zmax"] = None
    if modulation is not None:
        if lr:
            ctx["zmin"], ctx["zmax"] = reduced_bounds(final["tinv"], ctx["layers"], modulation)
        else:
            ctx["zmin"], ctx["zmax"] = bounds(modulation)
    return ctx
