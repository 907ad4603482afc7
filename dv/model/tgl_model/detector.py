import numpy as np

from . import context as context_store
from .ingress import channel_ingress
from .kbest import kbest
from .llr import llr
from .qrd import qrd
from .rotation import rotate_real


def prepare(h_re, h_im, sigma2, layers, ports, modulation=None, lr=False, cap=16):
    """Context of one matrix, from raw S4.11 codes [port][layer] and sigma^2 (U2.14)."""
    record = channel_ingress(h_re, h_im, sigma2, layers, ports)
    qr = qrd(record["h_re"][None], record["h_im"][None], record["sigma"], layers, ports)
    return context_store.build_context(record, qr, 0, modulation, lr, cap)


def prepare_batch(channels, sigma2, layers, ports, modulation=None, lr=False, cap=16):
    """Contexts of many matrices with one QR batch. channels: list of (h_re, h_im).

    layers and ports are one value for all matrices or one per matrix. modulation, lr and cap go to
    build_context.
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
    return [context_store.build_context(record, qr, n, modulation, lr, cap) for n, record in enumerate(records)]


def stack_contexts(contexts, owner):
    """Per-RE arrays of the fields detection reads, for REs whose context index is owner[n]."""
    def gather(values):
        return np.stack(values)[owner]
    return {"q": gather([ctx["reduced"]["q"] for ctx in contexts]),
            "d": gather([ctx["reduced"]["d"] for ctx in contexts]),
            "recip": gather([ctx["reduced"]["recip"] for ctx in contexts]),
            "nr": gather([ctx["nr"] for ctx in contexts]), "r2": gather([ctx["r2"] for ctx in contexts]),
            "zmin": gather([ctx["zmin"] for ctx in contexts]), "zmax": gather([ctx["zmax"] for ctx in contexts]),
            "t": gather([ctx["t"] for ctx in contexts]),
            "sigma2": gather([ctx["sigma2"] for ctx in contexts]),
            "inv_s2": gather([ctx["inv_s2"] for ctx in contexts])}


def detect_stacked(fields, y_re, y_im, layers, ports, modulation, k, erased=None, trace=None):
    """Rotation, tree search and LLRs of REs with per-RE context fields from stack_contexts.

    A trace list, when given, receives the search's survivors and SIC centers level by level (see kbest).
    """
    centers, _ = rotate_real(fields["q"], fields["d"], fields["recip"], y_re, y_im, ports, modulation)
    shared = all(np.array_equal(fields[key][0], fields[key]) for key in ("zmin", "zmax"))
    if shared:
        zmin, zmax = fields["zmin"][0], fields["zmax"][0]
    else:
        zmin, zmax = fields["zmin"], fields["zmax"]
    valid, metric, z = kbest(centers, fields["nr"], fields["r2"], zmin, zmax, layers, k, trace)
    soft = llr(valid, metric, z, layers, modulation, fields["sigma2"], fields["inv_s2"], erased, fields["t"])
    return soft, {"centers": centers, "valid": valid, "metric": metric, "z": z}


def detect(ctx, y_re, y_im, modulation, k, erased=None):
    """LLRs (N, 8, Qm) in sorted layer order and the candidate lists for REs of one context."""
    y_re = np.asarray(y_re, dtype=np.int64).reshape(-1, 16)
    y_im = np.asarray(y_im, dtype=np.int64).reshape(-1, 16)
    if ctx["zmin"] is None:
        ctx = dict(ctx)
        ctx["zmin"], ctx["zmax"] = context_store.bounds(modulation)
    fields = stack_contexts([ctx], np.zeros(y_re.shape[0], dtype=np.int64))
    return detect_stacked(fields, y_re, y_im, ctx["layers"], ctx["ports"], modulation, k, erased)


def to_nr_order(soft, perm, layers):
    """Undo the layer permutation: LLRs (N, L, Qm) in original layer order, bits flattened per RE."""
    soft = np.asarray(soft)
    out = np.zeros((soft.shape[0], layers, soft.shape[2]), dtype=np.int64)
    for k in range(layers):
        out[:, perm[k], :] = soft[:, k, :]
    return out.reshape(soft.shape[0], -1)


def detect_contexts(contexts, y_re, y_im, layers, ports, modulation, k):
    """Bit-true LLRs (N, R, L * Qm) in NR order for N contexts with R REs each, y_re, y_im (N, R, 16)."""
    count, per_channel = y_re.shape[0], y_re.shape[1]
    owner = np.repeat(np.arange(count), per_channel)
    fields = stack_contexts(contexts, owner)
    soft, _ = detect_stacked(fields, y_re.reshape(-1, 16), y_im.reshape(-1, 16), layers, ports, modulation, k)
    out = np.zeros((count * per_channel, layers * soft.shape[2]), dtype=np.int64)
    for n, ctx in enumerate(contexts):
        rows = slice(n * per_channel, (n + 1) * per_channel)
        out[rows] = to_nr_order(soft[rows], ctx["perm"], layers)
    return out.reshape(count, per_channel, -1)


def detect_channels(h_re, h_im, sigma2, y_re, y_im, layers, ports, modulation, k, lr=False, cap=16):
    """Bit-true LLRs (N, R, L * Qm) in NR order for N matrices with R REs each.

    h_re, h_im: (N, 16, 8) codes; y_re, y_im: (N, R, 16) codes; sigma2: U2.14 code.
    """
    contexts = prepare_batch(list(zip(h_re, h_im)), [sigma2] * y_re.shape[0], layers, ports, modulation, lr, cap)
    return detect_contexts(contexts, y_re, y_im, layers, ports, modulation, k)
