import itertools

import numpy as np

from .constants import MU_MAX, OMEGA, T_MAX, Z_MAX, amplitude, bits_per_symbol, levels_per_dim
from .llr import label_table


def sorted_mmse_qr(h, sigma2, layers):
    """Sorted MMSE-extended QR in double precision: perm, R (L x L), Q1^H (L x P)."""
    h = np.asarray(h, dtype=complex)[:, :layers]
    ports = h.shape[0]
    norms = (np.abs(h) ** 2).sum(axis=0)
    perm = sorted(range(layers), key=lambda j: norms[j])
    extended = np.vstack([h[:, perm], np.sqrt(sigma2) * np.eye(layers)])
    q, r = np.linalg.qr(extended)
    phase = np.diag(r) / np.where(np.abs(np.diag(r)) > 0, np.abs(np.diag(r)), 1.0)
    phase = np.where(np.abs(phase) > 0, phase, 1.0)
    r = r / phase[:, None]
    q = q * phase[None, :]
    return perm, r, q[:ports].conj().T


def real_upper(r):
    layers = r.shape[0]
    out = np.zeros((2 * layers, 2 * layers))
    out[0::2, 0::2] = r.real
    out[0::2, 1::2] = -r.imag
    out[1::2, 0::2] = r.imag
    out[1::2, 1::2] = r.real
    return np.triu(out)


def real_rows(qh):
    """Real rows of Q1^H (L x P complex): (2L, 2P), entry 2k multiplying Re y_k and 2k+1 Im y_k."""
    layers, ports = qh.shape
    out = np.zeros((2 * layers, 2 * ports))
    out[0::2, 0::2] = qh.real
    out[0::2, 1::2] = -qh.imag
    out[1::2, 0::2] = qh.imag
    out[1::2, 1::2] = qh.real
    return out


# LATTICE REDUCTION


def lll_float(r, q, d, modulation, cap):
    """LLL with delta = 3/4 on the real R (n x n), rotating Q (n x 2P) and d (n), in double precision.

    The loop, the final size reduction in groups, the cap, the DEGENERATE rule and the integer limits on
    mu, T and Tinv are those of the bit-true reduction. R, Q and d have no word limit here, so a swap never
    overflows. There is no clean-up, so a multiplier or an integer entry out of range ends the loop with
    OVERFLOW where the bit-true loop would first run a clean-up.
    """
    r = np.array(r, dtype=float)
    q = np.array(q, dtype=float)
    d = np.array(d, dtype=float)
    n = r.shape[0]
    t = np.eye(n, dtype=np.int64)
    tinv = np.eye(n, dtype=np.int64)
    status = {"swaps": 0, "cap_reached": False, "overflow": False, "degenerate": False}

    def size_reduce(j, columns):
        if r[j, j] <= 0:
            if np.any(r[j, columns] != 0):
                status["degenerate"] = True
            return True
        mus = {k: int(np.floor(r[j, k] / r[j, j] + 0.5)) for k in columns}
        mus = {k: mu for k, mu in mus.items() if mu != 0}
        if not mus:
            return True
        if any(abs(mu) > MU_MAX for mu in mus.values()):
            return False
        new_t = {k: t[:, k] - mu * t[:, j] for k, mu in mus.items()}
        new_row = tinv[j] + sum(mu * tinv[k] for k, mu in mus.items())
        if any(np.abs(column).max() > T_MAX for column in new_t.values()):
            return False
        if np.abs(new_row).max() > T_MAX:
            return False
        for k, mu in mus.items():
            r[:j + 1, k] -= mu * r[:j + 1, j]
            t[:, k] = new_t[k]
        tinv[j] = new_row
        return True

    def swap(k):
        a, c = r[k - 1, k], r[k, k]
        rho = np.hypot(a, c)
        cg, sg = a / rho, c / rho
        r[:, [k - 1, k]] = r[:, [k, k - 1]]
        t[:, [k - 1, k]] = t[:, [k, k - 1]]
        tinv[[k - 1, k]] = tinv[[k, k - 1]]
        for block in (r[:, k - 1:], q):
            x, y = block[k - 1].copy(), block[k].copy()
            block[k - 1] = cg * x + sg * y
            block[k] = sg * x - cg * y
        d[k - 1], d[k] = cg * d[k - 1] + sg * d[k], sg * d[k - 1] - cg * d[k]
        r[k, k - 1] = 0.0

    k = 1
    while k < n:
        if not size_reduce(k - 1, [k]):
            status["overflow"] = True
            break
        if 3 * r[k - 1, k - 1] ** 2 <= 4 * (r[k - 1, k] ** 2 + r[k, k] ** 2):
            k += 1
            continue
        if status["swaps"] == cap:
            status["cap_reached"] = True
            break
        if r[k - 1, k] == 0 and r[k, k] == 0:
            status["degenerate"] = True
            break
        swap(k)
        status["swaps"] += 1
        k = max(k - 1, 1)

    for j in range(n - 2, -1, -1):
        if not size_reduce(j, list(range(j + 1, n))):
            status["overflow"] = True
    status.update({"r": r, "q": q, "d": d, "t": t, "tinv": tinv})
    return status


def bounds_float(tinv, modulation):
    wmin, wmax = OMEGA[modulation]
    positive = tinv > 0
    zmin = np.where(positive, tinv * wmin, tinv * wmax).sum(axis=1)
    zmax = np.where(positive, tinv * wmax, tinv * wmin).sum(axis=1)
    return np.maximum(zmin, -Z_MAX), np.minimum(zmax, Z_MAX)


# TREE SEARCH

def kbest_float(yhat, rreal, modulation, k, zmin=None, zmax=None):
    """Float K-best over a batch of REs of one channel. yhat (N, 2L). Returns metric (N, K'), z (N, K', 2L).

    zmin and zmax are per level (2L,), Omega' when not given.
    """
    count, levels = yhat.shape
    if zmin is None:
        zmin = np.full(levels, OMEGA[modulation][0])
        zmax = np.full(levels, OMEGA[modulation][1])
    diag = np.diag(rreal)
    safe = np.where(diag > 0, diag, 1e-300)

    metric = np.zeros((count, 1))
    z = np.zeros((count, 1, levels), dtype=np.int64)
    residual = np.repeat(yhat[:, None, :], 1, axis=1)
    for level in range(levels - 1, -1, -1):
        values = np.arange(zmin[level], zmax[level] + 1)
        parents = metric.shape[1]
        center = residual[:, :, level] / safe[level]
        distance = np.abs(center[..., None] - values)
        key = distance * 64 + (zmax[level] - values) * 1e-9
        order = np.argsort(key, axis=-1, kind="stable")[..., :min(k, values.size)]
        children = values[order]
        child = metric[:, :, None] + diag[level] ** 2 * (center[:, :, None] - children) ** 2
        per_parent = children.shape[-1]
        flat = child.reshape(count, parents * per_parent)
        pick = np.argsort(flat, axis=-1, kind="stable")[:, :k]
        rows = np.arange(count)[:, None]
        parent_rank = pick // per_parent
        chosen = children.reshape(count, -1)[rows, pick]
        metric = flat[rows, pick]
        z = z[rows, parent_rank].copy()
        z[:, :, level] = chosen
        residual = residual[rows, parent_rank] - rreal[None, None, :, level] * chosen[:, :, None]
    return metric, z


def llr_float(metric, z, layers, modulation, sigma2, t=None):
    """Max-log LLRs in nats, (N, L, Qm) in sorted layer order, from the K-best list and x = T z."""
    x = z if t is None else np.einsum("ij,nkj->nki", t, z)
    levels = levels_per_dim(modulation)
    e = 2 * x - 1
    energy = (e * e).sum(axis=-1)
    clamped = np.clip(e, -(levels - 1), levels - 1)
    zmin, table = label_table(modulation)
    labels = table[(clamped + 1) // 2 - zmin]
    qm = bits_per_symbol(modulation)
    bits = np.zeros(z.shape[:2] + (layers, qm), dtype=np.int64)
    bits[..., 0::2] = labels[..., 0::2, :]
    bits[..., 1::2] = labels[..., 1::2, :]
    corrected = metric - sigma2 * energy / 4.0
    scale = 4.0 * amplitude(modulation) ** 2 / sigma2
    value = corrected[:, :, None, None]
    min0 = np.where(bits == 0, value, np.inf).min(axis=1)
    min1 = np.where(bits == 1, value, np.inf).min(axis=1)
    return np.clip((min1 - min0) * scale, -1e9, 1e9)


def detect_float(h, y, sigma2, layers, modulation, k, lr=False, cap=16):
    """Float detector of the same algorithm, LLRs (N, L * Qm) in NR order, nats."""
    perm, r, qh = sorted_mmse_qr(h, sigma2, layers)
    a = amplitude(modulation)
    rreal = real_upper(r)
    q = real_rows(qh)
    d = rreal @ np.ones(2 * layers)
    t = zmin = zmax = None
    if lr:
        reduced = lll_float(rreal, q, d, modulation, cap)
        rreal, q, d, t = reduced["r"], reduced["q"], reduced["d"], reduced["t"]
        zmin, zmax = bounds_float(reduced["tinv"], modulation)
    u = np.zeros((y.shape[0], 2 * y.shape[1]))
    u[:, 0::2] = y.real
    u[:, 1::2] = y.imag
    yhat = u @ q.T / (2 * a) + d / 2
    metric, z = kbest_float(yhat, rreal, modulation, k, zmin, zmax)
    soft = llr_float(metric, z, layers, modulation, sigma2, t)
    out = np.zeros((y.shape[0], layers, bits_per_symbol(modulation)))
    for position in range(layers):
        out[:, perm[position], :] = soft[:, position, :]
    return out.reshape(y.shape[0], -1)


def constellation(modulation):
    from .channel import modulate
    qm = bits_per_symbol(modulation)
    labels = np.array(list(itertools.product([0, 1], repeat=qm)), dtype=np.int64)
    return modulate(labels, modulation), labels


def exhaustive_ml(h, y, sigma2, layers, modulation, chunk=65536):
    """Exhaustive max-log ML LLRs in nats, (N, L * Qm) in NR order."""
    points, labels = constellation(modulation)
    qm = labels.shape[1]
    size = points.size
    total = size ** layers
    count = y.shape[0]
    best = np.full((count, layers * qm, 2), np.inf)
    h = np.asarray(h)[:, :layers]
    for start in range(0, total, chunk):
        index = np.arange(start, min(total, start + chunk))
        digits = np.stack([(index // size ** (layers - 1 - j)) % size for j in range(layers)], axis=1)
        vectors = points[digits]
        cand_bits = labels[digits].reshape(index.size, layers * qm)
        distance = (np.abs(y[:, None, :] - (vectors @ h.T)[None, :, :]) ** 2).sum(axis=-1) / sigma2
        for bit in range(layers * qm):
            for value in (0, 1):
                mask = cand_bits[:, bit] == value
                if mask.any():
                    best[:, bit, value] = np.minimum(best[:, bit, value], distance[:, mask].min(axis=1))
    return best[:, :, 1] - best[:, :, 0]
