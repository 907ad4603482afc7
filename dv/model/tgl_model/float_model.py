import itertools

import numpy as np

from .constants import OMEGA, amplitude, bits_per_symbol
from .llr import candidate_bits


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


def kbest_float(yhat, rreal, modulation, k):
    """Float K-best over a batch of REs of one channel. yhat (N, 2L). Returns metric (N, K'), z (N, K', 2L)."""
    count, levels = yhat.shape
    zmin, zmax = OMEGA[modulation]
    values = np.arange(zmin, zmax + 1)
    diag = np.diag(rreal)
    safe = np.where(diag > 0, diag, 1e-300)

    metric = np.zeros((count, 1))
    z = np.zeros((count, 1, levels), dtype=np.int64)
    residual = np.repeat(yhat[:, None, :], 1, axis=1)
    for level in range(levels - 1, -1, -1):
        parents = metric.shape[1]
        center = residual[:, :, level] / safe[level]
        distance = np.abs(center[..., None] - values)
        key = distance * 64 + (zmax - values) * 1e-9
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


def llr_float(metric, z, layers, modulation, sigma2):
    """Max-log LLRs in nats, (N, L, Qm) in sorted layer order, from the K-best list."""
    bits, energy = candidate_bits(np.pad(z, ((0, 0), (0, 0), (0, 16 - z.shape[-1]))), layers, modulation)
    bits = bits[:, :, :layers]
    corrected = metric - sigma2 * energy / 4.0
    scale = 4.0 * amplitude(modulation) ** 2 / sigma2
    value = corrected[:, :, None, None]
    min0 = np.where(bits == 0, value, np.inf).min(axis=1)
    min1 = np.where(bits == 1, value, np.inf).min(axis=1)
    return np.clip((min1 - min0) * scale, -1e9, 1e9)


def detect_float(h, y, sigma2, layers, modulation, k):
    """Float detector of the same algorithm, LLRs (N, L * Qm) in NR order, nats."""
    perm, r, qh = sorted_mmse_qr(h, sigma2, layers)
    a = amplitude(modulation)
    yhat_c = (y @ qh.T) / (2 * a) + (r @ np.full(layers, 1 + 1j)) / 2
    yhat = np.zeros((y.shape[0], 2 * layers))
    yhat[:, 0::2] = yhat_c.real
    yhat[:, 1::2] = yhat_c.imag
    metric, z = kbest_float(yhat, real_upper(r), modulation, k)
    soft = llr_float(metric, z, layers, modulation, sigma2)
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
