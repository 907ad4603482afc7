import numpy as np

from .constants import MAX_LEVELS, METRIC_W
from .fixed import rnd, sat, usat

UNUSED = 1 << 40


def enumeration(centers_l, zmin, zmax, limit):
    """Children z of each parent in enumeration order, shape (..., min(limit, width))."""
    width = int(zmax - zmin + 1)
    values = np.arange(zmin, zmax + 1, dtype=np.int64)
    distance = np.abs(centers_l[..., None] - (values << 8))
    key = distance * 64 + (zmax - values)
    order = np.argsort(key, axis=-1, kind="stable")[..., :min(limit, width)]
    return values[order]


def window_enumeration(centers_l, zmin, zmax, limit):
    """Enumeration with bounds per parent: (children, present), both (..., limit).

    The limit nearest integers of [zmin, zmax] lie within limit - 1 of the clamped first child, so
    only that window is sorted. Children past the width of the interval are not present.
    """
    first = np.clip(rnd(centers_l, 8), zmin, zmax)
    values = first[..., None] + np.arange(-(limit - 1), limit, dtype=np.int64)
    inside = (values >= zmin[..., None]) & (values <= zmax[..., None])
    distance = np.abs(centers_l[..., None] - (values << 8))
    key = np.where(inside, distance * 1024 + (limit - 1 - (values - first[..., None])), UNUSED)
    order = np.argsort(key, axis=-1, kind="stable")[..., :limit]
    children = np.take_along_axis(values, order, axis=-1)
    present = np.take_along_axis(inside, order, axis=-1)
    return np.where(present, children, 0), present


def child_metric(parent_metric, centers_l, z, r2_l):
    error = centers_l - (z << 8)
    square = usat((error * error) >> 8, METRIC_W)
    increment = usat((r2_l * square) >> 10, METRIC_W)
    return usat(parent_metric + increment, METRIC_W)


def kbest(centers, nr, r2, zmin, zmax, layers, k, trace=None):
    """K-best search on a batch of REs sharing layers and K.

    centers (N, 16) S7.8, nr (N, 16, 16), r2 (N, 16), zmin/zmax scalars, per level (16,) or per RE
    and level (N, 16). Returns valid (N, K), metric (N, K), z (N, K, 16), all in survivor order.
    """
    centers = np.asarray(centers, dtype=np.int64).reshape(-1, MAX_LEVELS)
    count = centers.shape[0]
    nr = np.broadcast_to(np.asarray(nr, dtype=np.int64), (count, MAX_LEVELS, MAX_LEVELS))
    r2 = np.broadcast_to(np.asarray(r2, dtype=np.int64), (count, MAX_LEVELS))
    per_re = np.ndim(zmin) == 2 or np.ndim(zmax) == 2
    zmin = np.broadcast_to(np.asarray(zmin, dtype=np.int64), (count, MAX_LEVELS))
    zmax = np.broadcast_to(np.asarray(zmax, dtype=np.int64), (count, MAX_LEVELS))

    # ROOT PATH
    valid = np.ones((count, 1), dtype=bool)
    metric = np.zeros((count, 1), dtype=np.int64)
    z = np.zeros((count, 1, MAX_LEVELS), dtype=np.int64)
    path_centers = centers[:, None, :].copy()

    for level in range(2 * layers - 1, -1, -1):
        parents = valid.shape[1]

        # ENUMERATION PER PARENT
        if per_re:
            children, present = window_enumeration(path_centers[:, :, level], zmin[:, None, level],
                                                   zmax[:, None, level], k)
        else:
            children = enumeration(path_centers[:, :, level], int(zmin[0, level]), int(zmax[0, level]), k)
            present = np.ones(children.shape, dtype=bool)
        per_parent = children.shape[-1]
        child = child_metric(metric[:, :, None], path_centers[:, :, level, None], children,
                             r2[:, None, level, None])
        child = np.where(present, child, UNUSED)
        assert np.all(np.diff(child, axis=-1) >= 0), "metric decreases along the enumeration order"
        child = np.where(valid[:, :, None], child, UNUSED)

        # SELECTION
        flat = child.reshape(count, parents * per_parent)
        order = np.argsort(flat, axis=-1, kind="stable")[:, :k]
        keep = order.shape[1]
        parent_rank = order // per_parent
        rows = np.arange(count)[:, None]

        metric = flat[rows, order]
        valid = metric < UNUSED
        chosen = children.reshape(count, parents * per_parent)[rows, order]
        z = z[rows, parent_rank].copy()
        z[:, :, level] = chosen
        path_centers = path_centers[rows, parent_rank].copy()

        # SIC CENTER UPDATE
        column = nr[:, None, :level, level]
        path_centers[:, :, :level] = sat(path_centers[:, :, :level] - rnd(column * chosen[:, :, None], 3), 16)

        metric = np.where(valid, metric, 0)
        z = np.where(valid[:, :, None], z, 0)
        if trace is not None:
            trace.append((level, valid.copy(), metric.copy(), z.copy(),
                          np.where(valid[:, :, None], path_centers, 0)))
        if keep < k:
            pad = k - keep
            valid = np.concatenate([valid, np.zeros((count, pad), dtype=bool)], axis=1)
            metric = np.concatenate([metric, np.zeros((count, pad), dtype=np.int64)], axis=1)
            z = np.concatenate([z, np.zeros((count, pad, MAX_LEVELS), dtype=np.int64)], axis=1)
            path_centers = np.concatenate(
                [path_centers, np.zeros((count, pad, MAX_LEVELS), dtype=np.int64)], axis=1)

    if valid.shape[1] < k:
        pad = k - valid.shape[1]
        valid = np.concatenate([valid, np.zeros((count, pad), dtype=bool)], axis=1)
        metric = np.concatenate([metric, np.zeros((count, pad), dtype=np.int64)], axis=1)
        z = np.concatenate([z, np.zeros((count, pad, MAX_LEVELS), dtype=np.int64)], axis=1)
    return valid, metric, z
