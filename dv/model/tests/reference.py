import itertools


def rnd(x, n):
    return (x + (1 << (n - 1))) >> n if n else x


def sat(x, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, x))


def usat(x, width):
    return max(0, min((1 << width) - 1, x))


def children(center, zmin, zmax, limit):
    values = list(range(zmin, zmax + 1))
    values.sort(key=lambda z: (abs(center - z * 256), -z))
    return values[:limit]


def step(metric, centers, level, z, nr, r2):
    error = centers[level] - (z << 8)
    square = usat((error * error) >> 8, 24)
    increment = usat((r2[level] * square) >> 10, 24)
    new_centers = list(centers)
    for i in range(level):
        new_centers[i] = sat(new_centers[i] - rnd(nr[i][level] * z, 3), 16)
    return usat(metric + increment, 24), new_centers


def kbest(centers, nr, r2, zmin, zmax, layers, k):
    paths = [(0, [0] * 16, list(centers))]
    for level in range(2 * layers - 1, -1, -1):
        pool = []
        for rank, (metric, z, path_centers) in enumerate(paths):
            for order, value in enumerate(children(path_centers[level], zmin[level], zmax[level], k)):
                child_metric, child_centers = step(metric, path_centers, level, value, nr, r2)
                child_z = list(z)
                child_z[level] = value
                pool.append((child_metric, rank, order, child_z, child_centers))
        pool.sort(key=lambda item: (item[0], item[1], item[2]))
        paths = [(item[0], item[3], item[4]) for item in pool[:k]]
    return paths


def exhaustive(centers, nr, r2, zmin, zmax, layers):
    """Every leaf with its metric, by walking the tree with the same integer arithmetic."""
    leaves = []
    levels = list(range(2 * layers - 1, -1, -1))
    for values in itertools.product(*[range(zmin[l], zmax[l] + 1) for l in levels]):
        metric, path_centers = 0, list(centers)
        z = [0] * 16
        for level, value in zip(levels, values):
            metric, path_centers = step(metric, path_centers, level, value, nr, r2)
            z[level] = value
        leaves.append((metric, z))
    return leaves


KINV = 39797


def comp(u):
    return rnd(u * KINV, 16)


def vector(x, y):
    directions = []
    for i in range(16):
        d = 1 if y < 0 else -1
        directions.append(d)
        x, y = x - d * (y >> i), y + d * (x >> i)
    return x, y, directions


def rotate_pair(x, y, directions):
    for i, d in enumerate(directions):
        x, y = x - d * (y >> i), y + d * (x >> i)
    return x, y


def qr(h_sorted, sigma, layers, ports):
    """Array outputs from sorted S4.11 rows h_sorted[k][j] = (re, im)."""
    width = 25
    state = [[[0, 0] for _ in range(width)] for _ in range(8)]
    for i in range(8):
        state[i][i] = [sigma, 0]
        if i < layers:
            state[i][24] = [sigma, sigma]

    for k in range(ports):
        x = [[0, 0] for _ in range(width)]
        for j in range(8):
            x[j] = [h_sorted[k][j][0] << 3, h_sorted[k][j][1] << 3]
        x[8 + k] = [1 << 14, 0]
        x[24] = [sum(h_sorted[k][j][0] - h_sorted[k][j][1] for j in range(layers)) << 3,
                 sum(h_sorted[k][j][0] + h_sorted[k][j][1] for j in range(layers)) << 3]
        for i in range(8):
            negate = x[i][0] < 0
            a = [-x[i][0], -x[i][1]] if negate else list(x[i])
            mag, _, first = vector(a[0], a[1])
            diag, _, second = vector(state[i][i][0], comp(mag))
            state[i][i][0] = comp(diag)
            for j in range(i + 1, width):
                value = [-x[j][0], -x[j][1]] if negate else list(x[j])
                value = [comp(part) for part in rotate_pair(value[0], value[1], first)]
                s_re, x_re = rotate_pair(state[i][j][0], value[0], second)
                s_im, x_im = rotate_pair(state[i][j][1], value[1], second)
                state[i][j] = [comp(s_re), comp(s_im)]
                x[j] = [comp(x_re), comp(x_im)]

    r = [[(sat(rnd(state[i][j][0], 4), 16), sat(rnd(state[i][j][1], 4), 16)) if i <= j else (0, 0)
          for j in range(8)] for i in range(8)]
    q = [[(sat(state[i][8 + m][0], 16), sat(state[i][8 + m][1], 16)) for m in range(16)] for i in range(8)]
    d = []
    for i in range(8):
        d += [sat(rnd(state[i][24][0], 6), 16), sat(rnd(state[i][24][1], 6), 16)]
    return r, q, d


def recip(v, frac_in, frac_out, width_out):
    if v == 0:
        return (1 << width_out) - 1
    p = v.bit_length() - 1
    m = v >> (p - 15) if p >= 15 else v << (15 - p)
    idx = (m >> 9) & 63
    x = ((1 << 23) + (129 + 2 * idx) // 2) // (129 + 2 * idx)
    for _ in range(2):
        t = (1 << 17) - ((m * x) >> 15)
        x = usat((x * t) >> 16, 17)
    shift = frac_in + frac_out - p - 16
    return usat(x << shift if shift >= 0 else x >> -shift, width_out)


def detect(h, sigma2, y, layers, ports, modulation, k, g_mod, four_a2, omega, labels, cap=None):
    """One RE from raw codes h[k][j] = (re, im), y[k] = (re, im) to LLRs per sorted layer and perm.

    With a swap cap the context goes through the lattice reduction of lll_reference first.
    """
    norms = [sum(h[p][j][0] ** 2 + h[p][j][1] ** 2 for p in range(ports)) for j in range(layers)]
    perm = sorted(range(layers), key=lambda j: norms[j]) + list(range(layers, 8))
    h_sorted = [[h[p][perm[j]] if (p < ports and j < layers) else (0, 0) for j in range(8)] for p in range(16)]
    sigma = math_isqrt(sigma2 << 14)
    inv_s2 = recip(sigma2, 14, 10, 24)
    r, q, d = qr(h_sorted, sigma, layers, ports)

    # REAL FORM
    real = [[0] * 16 for _ in range(16)]
    for a in range(8):
        for b in range(a, 8):
            real[2 * a][2 * b] = r[a][b][0]
            real[2 * a][2 * b + 1] = sat(-r[a][b][1], 16)
            real[2 * a + 1][2 * b] = r[a][b][1]
            real[2 * a + 1][2 * b + 1] = r[a][b][0]
    q_real = [[0] * 32 for _ in range(16)]
    for a in range(8):
        for p in range(16):
            q_real[2 * a][2 * p] = q[a][p][0]
            q_real[2 * a][2 * p + 1] = sat(-q[a][p][1], 16)
            q_real[2 * a + 1][2 * p] = q[a][p][1]
            q_real[2 * a + 1][2 * p + 1] = q[a][p][0]
    recips = [recip(real[i][i], 10, 14, 24) for i in range(16)]
    t = [[int(i == j) for j in range(16)] for i in range(16)]
    zmin, zmax = [omega[0]] * 16, [omega[1]] * 16

    # REDUCTION AND BOUNDS
    if cap is not None:
        from lll_reference import lll
        reduced = lll(real, q_real, d, layers, modulation, cap)
        real, q_real, d, recips, t = reduced["r"], reduced["q"], reduced["d"], reduced["recip"], reduced["t"]
        for level in range(2 * layers):
            row = reduced["tinv"][level]
            zmin[level] = max(sum(row[j] * (omega[0] if row[j] > 0 else omega[1]) for j in range(2 * layers)), -127)
            zmax[level] = min(sum(row[j] * (omega[1] if row[j] > 0 else omega[0]) for j in range(2 * layers)), 127)

    nr = [[sat(rnd(real[i][l] * recips[i], 13), 16) if i < l else 0 for l in range(16)] for i in range(16)]
    r2 = [usat(rnd(real[l][l] ** 2, 12), 16) for l in range(16)]

    # ROTATION
    u = [0] * 32
    for p in range(ports):
        u[2 * p], u[2 * p + 1] = y[p]
    centers = []
    for level in range(16):
        acc = sum(q_real[level][m] * u[m] for m in range(32))
        yhat = sat(rnd(acc * g_mod, 30) + (d[level] >> 1), 16)
        centers.append(sat(rnd(yhat * recips[level], 14), 16))

    # SEARCH AND LLR
    paths = kbest(centers, nr, r2, zmin, zmax, layers, k)
    levels = omega[1] - omega[0] + 1
    scale = usat((inv_s2 * four_a2) >> 14, 32)
    qm = 2 * len(labels[1])
    cands = []
    for metric, z, _ in paths:
        x = [sum(t[i][j] * z[j] for j in range(2 * layers)) for i in range(2 * layers)]
        e = [sat(2 * value - 1, 9) for value in x]
        energy = sum(value * value for value in e)
        bits = []
        for layer in range(layers):
            label_i = labels[min(max(e[2 * layer], -(levels - 1)), levels - 1)]
            label_q = labels[min(max(e[2 * layer + 1], -(levels - 1)), levels - 1)]
            per_layer = [0] * qm
            per_layer[0::2] = label_i
            per_layer[1::2] = label_q
            bits.append(per_layer)
        cands.append((metric - ((sigma2 * energy) >> 10), bits))
    out = []
    for layer in range(layers):
        row = []
        for bit in range(qm):
            zero = [m for m, b in cands if b[layer][bit] == 0]
            one = [m for m, b in cands if b[layer][bit] == 1]
            if zero and one:
                row.append(max(-127, min(127, sat(rnd((min(one) - min(zero)) * scale, 22), 8))))
            else:
                row.append(127 if zero else -127)
        out.append(row)
    return out, perm[:layers]


def math_isqrt(v):
    root = 0
    for bit in range(15, -1, -1):
        trial = root | (1 << bit)
        if trial * trial <= v:
            root = trial
    return root
