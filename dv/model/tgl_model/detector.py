import numpy as np

from . import context as context_store
from .ingress import channel_ingress
from .kbest import kbest
from .llr import llr
from .qrd import qrd
from .rotation import rotate


def prepare(h_re, h_im, sigma2, layers, ports):
    """Context of one matrix, from raw S4.11 codes [port][layer] and sigma^2 (U2.14)."""
    record = channel_ingress(h_re, h_im, sigma2, layers, ports)
    qr = qrd(record["h_re"][None], record["h_im"][None], record["sigma"], layers, ports)
    return context_store.build_context(record, qr, 0)


def prepare_batch(channels, sigma2, layers, ports):
    """Contexts of many matrices with one QR batch. channels: list of (h_re, h_im).

    layers and ports are one value for all matrices or one per matrix.
    """
    count = len(channels)
    layers = np.broadcast_to(np.asarray(layers, dtype=np.int64), (count,))
    ports = np.broadcast_to(np.asarray(ports, dtype=np.int64), (count,))
    records = [channel_ingress(h_re, h_im, s2, int(lay), int(por))
               for (h_re, h_im), s2, lay, por in zip(channels, sigma2, layers, ports)]
    h_re = np.stack([record["h_re"] for record in records])
    h_im = np.stack([record["h_im"] for record in records])
    sigma = np.array([record["sigma"] for record in records], dtype=np.int64)
    qr = qrd(h_re, h_im, sigma, layers, ports)
    return [context_store.build_context(record, qr, n) for n, record in enumerate(records)]


def detect(ctx, y_re, y_im, modulation, k, erased=None):
    """LLRs (N, 8, Qm) in sorted layer order and the candidate lists for REs of one context."""
    y_re = np.asarray(y_re, dtype=np.int64).reshape(-1, 16)
    y_im = np.asarray(y_im, dtype=np.int64).reshape(-1, 16)
    layers = ctx["layers"]
    centers, _ = rotate(ctx["q_re"], ctx["q_im"], ctx["disp"], ctx["recip"], y_re, y_im, ctx["ports"],
                        modulation)
    zmin, zmax = context_store.bounds(modulation)
    valid, metric, z = kbest(centers, ctx["nr"], ctx["r2"], zmin, zmax, layers, k)
    soft = llr(valid, metric, z, layers, modulation, ctx["sigma2"], ctx["inv_s2"], erased)
    return soft, {"centers": centers, "valid": valid, "metric": metric, "z": z}


def to_nr_order(soft, perm, layers):
    """Undo the layer permutation: LLRs (N, L, Qm) in original layer order, bits flattened per RE."""
    soft = np.asarray(soft)
    out = np.zeros((soft.shape[0], layers, soft.shape[2]), dtype=np.int64)
    for k in range(layers):
        out[:, perm[k], :] = soft[:, k, :]
    return out.reshape(soft.shape[0], -1)


def detect_channels(h_re, h_im, sigma2, y_re, y_im, layers, ports, modulation, k):
    """Bit-true LLRs (N, R, L * Qm) in NR order for N matrices with R REs each.

    h_re, h_im: (N, 16, 8) codes; y_re, y_im: (N, R, 16) codes; sigma2: U2.14 code.
    """
    count, per_channel = y_re.shape[0], y_re.shape[1]
    contexts = prepare_batch(list(zip(h_re, h_im)), [sigma2] * count, layers, ports)

    def per_re(key):
        return np.repeat(np.stack([ctx[key] for ctx in contexts]), per_channel, axis=0)

    flat_re = y_re.reshape(-1, 16)
    flat_im = y_im.reshape(-1, 16)
    centers, _ = rotate(per_re("q_re"), per_re("q_im"), per_re("disp"), per_re("recip"), flat_re, flat_im,
                        ports, modulation)
    zmin, zmax = context_store.bounds(modulation)
    valid, metric, z = kbest(centers, per_re("nr"), per_re("r2"), zmin, zmax, layers, k)
    soft = llr(valid, metric, z, layers, modulation, sigma2, contexts[0]["inv_s2"])
    out = np.zeros((count * per_channel, layers * soft.shape[2]), dtype=np.int64)
    for n, ctx in enumerate(contexts):
        rows = slice(n * per_channel, (n + 1) * per_channel)
        out[rows] = to_nr_order(soft[rows], ctx["perm"], layers)
    return out.reshape(count, per_channel, -1)
