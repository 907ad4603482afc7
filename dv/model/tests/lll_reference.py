import numpy as np
from reference import rnd, sat, usat

from tgl_model.fixed import recip

LOOP_LOW, LOOP_HIGH = -131072, 131071
FINAL_LOW, FINAL_HIGH = -524288, 524287
T_LIMIT = 32767


def inverse_sqrt(v):
    shift = 0
    while (v << (shift + 2)) < (1 << 32):
        shift += 2
    x, y = v << shift, 4194304
    for i in range(1, 21):
        grown = x + (x >> (i - 1)) + (x >> (2 * i))
        if grown <= 4294967295:
            x, y = grown, y + (y >> i)
    return usat(rnd(y, 10 - shift // 2), 24)


def reciprocal(value):
    return recip(value, 10, 14, 24)


def lll(r_in, q_in, d_in, layers, modulation, cap):
    """Element-by-element LLL of the numerics note on nested lists. Returns a dict like lll.reduce."""
    n = 2 * layers
    r = [list(map(int, row)) for row in r_in]
    q = [list(map(int, row)) for row in q_in]
    d = list(map(int, d_in))
    t = [[1 if a == b else 0 for b in range(16)] for a in range(16)]
    ti = [[1 if a == b else 0 for b in range(16)] for a in range(16)]
    inv = [reciprocal(r[i][i]) for i in range(16)]
    status = {"swaps": 0, "cap_reached": False, "overflow": False, "degenerate": False, "skipped": [],
              "cleanups": 0, "cleanup_passes": [], "cleanup_skipped": [], "d_saturated": False}

    def mu_of(j, k):
        if r[j][j] != 0:
            return rnd(r[j][k] * inv[j], 24)
        if r[j][k] != 0:
            status["degenerate"] = True
        return 0

    def try_group(j, ks, final=False):
        mu = {}
        for k in ks:
            value = mu_of(j, k)
            if value:
                mu[k] = value
        for k in mu:
            if mu[k] > T_LIMIT or mu[k] < -T_LIMIT:
                return False
        r_new, t_new = {}, {}
        for k in mu:
            for i in range(j + 1):
                value = r[i][k] - mu[k] * r[i][j]
                if final and i < j:
                    if value > FINAL_HIGH or value < FINAL_LOW:
                        return False
                elif not final and (value > LOOP_HIGH or value < LOOP_LOW):
                    return False
                r_new[(i, k)] = value
            for i in range(16):
                value = t[i][k] - mu[k] * t[i][j]
                if abs(value) > T_LIMIT:
                    return False
                t_new[(i, k)] = value
        if final:
            for k in ks:
                if not -32768 <= r_new.get((j, k), r[j][k]) <= 32767:
                    return False
        row = []
        for m in range(16):
            value = ti[j][m]
            for k in mu:
                value += mu[k] * ti[k][m]
            if abs(value) > T_LIMIT:
                return False
            row.append(value)
        for (i, k), value in r_new.items():
            r[i][k] = value
        for (i, k), value in t_new.items():
            t[i][k] = value
        ti[j] = row
        return True

    def all_groups():
        return [j for j in reversed(range(n - 1)) if not try_group(j, list(reversed(range(j + 1, n))), final=True)]

    def swap(k):
        a, c = r[k - 1][k], r[k][k]
        if a * a + c * c < 1024:
            a, c = 32 * a, 32 * c
        w = inverse_sqrt(a * a + c * c)
        cg = max(-16384, min(16384, rnd(a * w, 14)))
        sg = max(-16384, min(16384, rnd(c * w, 14)))

        new = {}
        for col in range(k - 1, n):
            source = k if col == k - 1 else (k - 1 if col == k else col)
            x, y = r[k - 1][source], r[k][source]
            new[col] = (rnd(cg * x + sg * y, 14), rnd(sg * x - cg * y, 14))
            if any(value < LOOP_LOW or value > LOOP_HIGH for value in new[col]):
                return False
        if new[k - 1][0] > 32767 or new[k][1] > 32767 or new[k - 1][0] < -32768 or new[k][1] < -32768:
            return False

        for i in range(16):
            r[i][k - 1], r[i][k] = r[i][k], r[i][k - 1]
            t[i][k - 1], t[i][k] = t[i][k], t[i][k - 1]
        ti[k - 1], ti[k] = ti[k], ti[k - 1]
        for col in range(k - 1, n):
            r[k - 1][col], r[k][col] = new[col]
        for col in range(32):
            x, y = q[k - 1][col], q[k][col]
            q[k - 1][col] = sat(rnd(cg * x + sg * y, 14), 16)
            q[k][col] = sat(rnd(sg * x - cg * y, 14), 16)
        x, y = d[k - 1], d[k]
        wide = (rnd(cg * x + sg * y, 14), rnd(sg * x - cg * y, 14))
        d[k - 1], d[k] = sat(wide[0], 16), sat(wide[1], 16)
        if (d[k - 1], d[k]) != wide:
            status["d_saturated"] = True
        r[k][k - 1] = 0
        inv[k - 1] = reciprocal(r[k - 1][k - 1])
        inv[k] = reciprocal(r[k][k])
        return True

    left_over = max(1, (cap + 15) // 16)
    passes = 0
    k = 1
    while k < n:
        passes += 1
        if try_group(k - 1, [k]):
            left = 3 * r[k - 1][k - 1] * r[k - 1][k - 1]
            right = 4 * (r[k - 1][k] * r[k - 1][k] + r[k][k] * r[k][k])
            if left <= right:
                k += 1
                continue
            if status["swaps"] == cap:
                status["cap_reached"] = True
                break
            if r[k - 1][k] == 0 and r[k][k] == 0:
                status["degenerate"] = True
                break
            if swap(k):
                status["swaps"] += 1
                k = k - 1 if k > 1 else 1
                continue
        if left_over == 0:
            status["overflow"] = True
            break
        left_over -= 1
        status["cleanups"] += 1
        status["cleanup_passes"].append((passes, k))
        status["cleanup_skipped"] = all_groups()
        r = [[(value + 131072) % 262144 - 131072 for value in row] for row in r]
        if status["cleanup_skipped"]:
            status["overflow"] = True
            break
    status["iterations"] = passes

    status["skipped"] = all_groups()
    if status["skipped"] or status["d_saturated"]:
        status["overflow"] = True
    r = [[(value + 32768) % 65536 - 32768 for value in row] for row in r]

    status.update({"r": r, "q": q, "d": d, "recip": inv, "t": t, "tinv": ti})
    return status


# CHANNELS WHOSE NEXT SWAP WOULD SATURATE
def dft_channel(rng, layers):
    """The first L columns of the unitary 16-point DFT times an upper-triangular matrix with large entries.

    R then keeps entries near 27 above the diagonal, and rotating two such rows saturates.
    """
    dft = np.exp(-2j * np.pi * np.outer(np.arange(16), np.arange(layers)) / 16) / 4
    upper = np.triu(27.0 * np.exp(2j * np.pi * rng.random((layers, layers))), 1)
    upper += np.diag(rng.uniform(2.0, 12.0, layers))
    h = dft @ upper
    largest = max(np.abs(h.real).max(), np.abs(h.imag).max())
    return h * min(1.0, 15.0 / largest)


def rotation_saturates(r, d, k, n):
    """Whether the swap of columns k-1 and k would saturate R or d, computed entry by entry."""
    a, c = int(r[k - 1][k]), int(r[k][k])
    if a * a + c * c < 1024:
        a, c = 32 * a, 32 * c
    w = inverse_sqrt(a * a + c * c)
    cg = max(-16384, min(16384, rnd(a * w, 14)))
    sg = max(-16384, min(16384, rnd(c * w, 14)))
    pairs = [(int(r[k - 1][k]), int(r[k][k])), (int(r[k - 1][k - 1]), 0)]
    pairs += [(int(r[k - 1][j]), int(r[k][j])) for j in range(k + 1, n)] + [(int(d[k - 1]), int(d[k]))]
    values = [rnd(cg * x + sg * y, 14) for x, y in pairs] + [rnd(sg * x - cg * y, 14) for x, y in pairs]
    return any(not -32768 <= v <= 32767 for v in values)
