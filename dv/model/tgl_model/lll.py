import numpy as np

from .constants import MAX_LEVELS, RECIP_FRAC, RECIP_W, R_FRAC
from .fixed import recip, rnd, sat, usat

T_MAX = 127
MU_MAX = 127
MU_FRAC = R_FRAC + RECIP_FRAC
MU_HALF = 1 << (MU_FRAC - 1)
RHO2_MIN = 1 << 10
INVSQRT_W = 24
INVSQRT_ITER = 20
GIVENS_FRAC = 14
GIVENS_HALF = 1 << (GIVENS_FRAC - 1)
R_W = 16
FINAL_R_W = 18  # R above the diagonal during the final size reduction


def invsqrt(v):
    """2^18 / sqrt(v / 2^20) in U5.18 for v >= RHO2_MIN, by shift-and-add normalization."""
    v = int(v)
    assert RHO2_MIN <= v < (1 << 32), "invsqrt input out of range"
    p = v.bit_length() - 1
    shift = 31 - p
    if shift & 1:
        shift -= 1
    x = v << shift
    y = 1 << 22
    for i in range(1, INVSQRT_ITER + 1):
        t = x + (x >> (i - 1)) + (x >> (2 * i))
        if t < (1 << 32):
            x = t
            y = y + (y >> i)
    return usat(rnd(y, 10 - shift // 2), INVSQRT_W)


def _recip(value):
    return recip(value, R_FRAC, RECIP_FRAC, RECIP_W)


def _sat16(value):
    return -32768 if value < -32768 else (32767 if value > 32767 else value)


def _round_givens(value):
    return (value + GIVENS_HALF) >> GIVENS_FRAC


def _givens(cg, sg, x, y):
    return _sat16(_round_givens(cg * x + sg * y)), _sat16(_round_givens(sg * x - cg * y))


def _fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def _r_fits(value):
    return _fits(value, R_W)


def _low_bits(value):
    return ((value + (1 << (R_W - 1))) & ((1 << R_W) - 1)) - (1 << (R_W - 1))


class _State:
    def __init__(self, real, layers, modulation):
        self.n = 2 * int(layers)
        self.r = [[int(v) for v in row] for row in real["r"]]
        self.q = [[int(v) for v in row] for row in real["q"]]
        self.d = [int(v) for v in real["d"]]
        self.recip = [int(v) for v in real["recip"]]
        self.t = [[int(i == j) for j in range(MAX_LEVELS)] for i in range(MAX_LEVELS)]
        self.tinv = [[int(i == j) for j in range(MAX_LEVELS)] for i in range(MAX_LEVELS)]
        self.rotations = []
        self.degenerate = False

    # SIZE REDUCTION

    def size_reduce_group(self, j, columns):
        """Reduce every column of columns by column j with mu taken from the R on entry (the loop's step).

        Returns False, changing nothing, when mu or any written entry overflows. A zero R[j][j] gives
        mu = 0 and marks the state degenerate when a column still has R[j][k].
        """
        mus = self._mus(j, columns)
        if not mus:
            return True
        if any(abs(mu) > MU_MAX for _, mu in mus):
            return False
        new_r, new_t, new_tinv = self._updates(j, mus)
        if any(not _r_fits(v) for column in new_r for v in column):
            return False
        if not self._integers_fit(new_t, new_tinv):
            return False
        self._commit(j, mus, new_r, new_t, new_tinv)
        return True

    def final_group(self, j):
        """Group j of the final size reduction, on R held in FINAL_R_W bits above the diagonal.

        Returns False, changing nothing, when some mu, a new entry of a row above j, the row j after the
        group, or a new T or Tinv entry overflows. Row j is checked for every group, though only a zero
        R[j][j] can leave it out of R_W bits.
        """
        columns = list(range(j + 1, self.n))
        mus = self._mus(j, columns)
        if any(abs(mu) > MU_MAX for _, mu in mus):
            return False
        new_r, new_t, new_tinv = self._updates(j, mus)
        if any(not _fits(v, FINAL_R_W) for column in new_r for v in column[:j]):
            return False
        row_j = {k: self.r[j][k] for k in columns}
        for (k, _), column in zip(mus, new_r):
            row_j[k] = column[j]
        if any(not _r_fits(v) for v in row_j.values()):
            return False
        if not self._integers_fit(new_t, new_tinv):
            return False
        self._commit(j, mus, new_r, new_t, new_tinv)
        return True

    def _mus(self, j, columns):
        """The nonzero (k, mu) of a group from the R on entry."""
        row = self.r[j]
        if row[j] == 0:
            if any(row[k] != 0 for k in columns):
                self.degenerate = True
            return []
        scale = self.recip[j]
        mus = [(k, (row[k] * scale + MU_HALF) >> MU_FRAC) for k in columns]
        return [(k, mu) for k, mu in mus if mu != 0]

    def _updates(self, j, mus):
        new_r = [[self.r[i][k] - mu * self.r[i][j] for i in range(j + 1)] for k, mu in mus]
        new_t = [[self.t[i][k] - mu * self.t[i][j] for i in range(MAX_LEVELS)] for k, mu in mus]
        new_tinv = list(self.tinv[j])
        for k, mu in mus:
            source = self.tinv[k]
            for m in range(MAX_LEVELS):
                new_tinv[m] += mu * source[m]
        return new_r, new_t, new_tinv

    @staticmethod
    def _integers_fit(new_t, new_tinv):
        return all(abs(v) <= T_MAX for column in new_t for v in column) and all(abs(v) <= T_MAX for v in new_tinv)

    def _commit(self, j, mus, new_r, new_t, new_tinv):
        for (k, _), r_column, t_column in zip(mus, new_r, new_t):
            for i in range(j + 1):
                self.r[i][k] = r_column[i]
            for i in range(MAX_LEVELS):
                self.t[i][k] = t_column[i]
        self.tinv[j] = new_tinv

    # SWAP

    def swap(self, k):
        """Swap columns k-1 and k. Returns False, changing nothing, when the rotation saturates R or d."""
        a = self.r[k - 1][k]
        c = self.r[k][k]
        rho2 = a * a + c * c
        w = invsqrt(rho2)
        cg = sat(rnd(a * w, GIVENS_FRAC), 16)
        sg = sat(rnd(c * w, GIVENS_FRAC), 16)

        # After the exchange, column k-1 of R holds the old column k and column k the old k-1.
        pairs = [(self.r[k - 1][k], self.r[k][k]), (self.r[k - 1][k - 1], self.r[k][k - 1])]
        pairs += [(self.r[k - 1][column], self.r[k][column]) for column in range(k + 1, self.n)]
        pairs.append((self.d[k - 1], self.d[k]))

        def fits(x, y):
            return _r_fits(_round_givens(cg * x + sg * y)) and _r_fits(_round_givens(sg * x - cg * y))

        if not all(fits(x, y) for x, y in pairs):
            return False
        self.rotations.append((k, cg, sg))

        for row in self.r:
            row[k - 1], row[k] = row[k], row[k - 1]
        for row in self.t:
            row[k - 1], row[k] = row[k], row[k - 1]
        self.tinv[k - 1], self.tinv[k] = self.tinv[k], self.tinv[k - 1]

        for upper, lower, columns in ((self.r[k - 1], self.r[k], range(k - 1, self.n)),
                                      (self.q[k - 1], self.q[k], range(len(self.q[0])))):
            for column in columns:
                upper[column], lower[column] = _givens(cg, sg, upper[column], lower[column])
        self.d[k - 1], self.d[k] = _givens(cg, sg, self.d[k - 1], self.d[k])
        self.r[k][k - 1] = 0

        self.recip[k - 1] = _recip(self.r[k - 1][k - 1])
        self.recip[k] = _recip(self.r[k][k])
        return True


def reduce(real, layers, modulation, cap, final=True):
    """LLL reduction of one context in real form (prep.real_form of a single context).

    Returns r, q, d, recip, t, tinv as int64 arrays, the status (swaps, cap_reached, overflow,
    degenerate), iterations (passes of the loop, the one that ends it included), rotations, the
    (k, cg, sg) of every swap in order, and skipped, the final size reduction groups j that were
    not made because they overflow, highest first, any of which marks the context in error. R is
    given as the low 16 bits of every entry. With final False the state is that after the loop.
    """
    state = _State(real, layers, modulation)
    n = state.n
    cap = int(cap)
    swaps = 0
    iterations = 0
    cap_reached = overflow = degenerate = False

    # LOOP
    k = 1
    while k < n:
        iterations += 1
        if not state.size_reduce_group(k - 1, [k]):
            overflow = True
            break

        r = state.r
        due = 3 * r[k - 1][k - 1] ** 2 > 4 * (r[k - 1][k] ** 2 + r[k][k] ** 2)
        if not due:
            k += 1
            continue
        if swaps == cap:
            cap_reached = True
            break
        if r[k - 1][k] ** 2 + r[k][k] ** 2 < RHO2_MIN:
            degenerate = True
            break
        if not state.swap(k):
            overflow = True
            break
        swaps += 1
        k = max(k - 1, 1)

    # FINAL SIZE REDUCTION
    skipped = []
    for j in range(n - 2 if final else -1, -1, -1):
        if not state.final_group(j):
            overflow = True
            skipped.append(j)
    state.r = [[_low_bits(v) for v in row] for row in state.r]

    return {"r": np.array(state.r, dtype=np.int64), "q": np.array(state.q, dtype=np.int64),
            "d": np.array(state.d, dtype=np.int64), "recip": np.array(state.recip, dtype=np.int64),
            "t": np.array(state.t, dtype=np.int64), "tinv": np.array(state.tinv, dtype=np.int64),
            "swaps": swaps, "cap_reached": cap_reached, "overflow": overflow,
            "degenerate": degenerate or state.degenerate, "iterations": iterations,
            "rotations": state.rotations, "skipped": skipped}


def marks_error(reduced):
    """A context whose final size reduction dropped a group is marked in error."""
    return bool(reduced["skipped"])


def identity(real):
    """The context of a build without reduction: the real form with T = Tinv = I and no status."""
    eye = np.eye(MAX_LEVELS, dtype=np.int64)
    return {"r": np.array(real["r"], dtype=np.int64), "q": np.array(real["q"], dtype=np.int64),
            "d": np.array(real["d"], dtype=np.int64), "recip": np.array(real["recip"], dtype=np.int64),
            "t": eye.copy(), "tinv": eye.copy(), "swaps": 0, "cap_reached": False, "overflow": False,
            "degenerate": False, "iterations": 0, "rotations": [], "skipped": []}
