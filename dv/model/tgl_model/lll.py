import numpy as np

from .constants import (CLEANUP_CAP_STEP, FINAL_R_W, LOOP_DIAG_W, LOOP_R_W, MAX_LEVELS, MU_MAX, OUT_R_W,
                        RECIP_FRAC, RECIP_W, RHO2_MIN, RHO2_SHIFT, R_FRAC, T_MAX)
from .fixed import recip, rnd, sat, usat

MU_FRAC = R_FRAC + RECIP_FRAC
MU_HALF = 1 << (MU_FRAC - 1)
INVSQRT_W = 24
INVSQRT_ITER = 20
GIVENS_FRAC = 14
GIVENS_HALF = 1 << (GIVENS_FRAC - 1)
R_W = OUT_R_W  # row j after a final group, and every word given out
SINGULAR_ROW_NORM = 0.25  # of a row of the inverse of the input R, in codes


def invsqrt(v):
    """2^18 / sqrt(v / 2^20) in U5.18 for RHO2_MIN <= v < 2^32, by shift-and-add normalization."""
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


def cleanups_of(cap):
    """Clean-ups a context has at swap cap C: max(1, ceil(C / 16))."""
    return max(1, -(-int(cap) // CLEANUP_CAP_STEP))


def givens(a, c):
    """(cg, sg) of the swap with a = R[k-1][k] and c = R[k][k], not both 0."""
    rho2 = a * a + c * c
    if rho2 < RHO2_MIN:
        a <<= RHO2_SHIFT // 2
        c <<= RHO2_SHIFT // 2
        rho2 <<= RHO2_SHIFT
    w = invsqrt(rho2)
    unit = 1 << GIVENS_FRAC
    return (max(-unit, min(unit, rnd(a * w, GIVENS_FRAC))), max(-unit, min(unit, rnd(c * w, GIVENS_FRAC))))


def _recip(value):
    return recip(value, R_FRAC, RECIP_FRAC, RECIP_W)


def _sat16(value):
    return -32768 if value < -32768 else (32767 if value > 32767 else value)


def _round_givens(value):
    return (value + GIVENS_HALF) >> GIVENS_FRAC


def _rotate(cg, sg, x, y):
    return _round_givens(cg * x + sg * y), _round_givens(sg * x - cg * y)


def _fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def _r_fits(value):
    return _fits(value, R_W)


def _wrap(value, width):
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def _low_bits(value):
    return _wrap(value, R_W)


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
        self.d_saturated = False

    # SIZE REDUCTION

    def size_reduce_group(self, j, columns):
        """Reduce every column of columns by column j with mu taken from the R on entry (the loop's step).

        Returns False, changing nothing, when some mu, a new R entry (LOOP_R_W bits) or a new T or Tinv
        entry overflows. A zero R[j][j] gives mu = 0 and marks the state degenerate when a column still
        has R[j][k].
        """
        mus = self._mus(j, columns)
        if not mus:
            return True
        if any(abs(mu) > MU_MAX for _, mu in mus):
            return False
        new_r, new_t, new_tinv = self._updates(j, mus)
        if any(not _fits(v, LOOP_R_W) for column in new_r for v in column):
            return False
        if not self._integers_fit(new_t, new_tinv):
            return False
        self._commit(j, mus, new_r, new_t, new_tinv)
        return True

    def final_group(self, j):
        """Group j of the final size reduction or of a clean-up, on R held in FINAL_R_W bits above the
        diagonal.

        Returns False, changing nothing, when some mu, a new entry of a row above j, the row j after the
        group (R_W bits), or a new T or Tinv entry overflows. Row j is checked for every group, though only
        a zero R[j][j] can leave it out of R_W bits.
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

    def final_groups(self):
        """Groups n-2 down to 0. Returns the groups not made, highest first."""
        return [j for j in range(self.n - 2, -1, -1) if not self.final_group(j)]

    def cleanup(self):
        """The final size reduction's groups, with R left as its low LOOP_R_W bits for the loop to go on.

        Returns the groups not made, highest first.
        """
        skipped = self.final_groups()
        self.r = [[_wrap(v, LOOP_R_W) for v in row] for row in self.r]
        return skipped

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
        """Swap columns k-1 and k. Returns False, changing nothing, when a rotated R entry leaves LOOP_R_W
        bits or a new diagonal entry LOOP_DIAG_W bits. A swap that saturates d is made and sets d_saturated.
        """
        cg, sg = givens(self.r[k - 1][k], self.r[k][k])

        # After the exchange, column k-1 of R holds the old column k and column k the old k-1.
        rotated = {k - 1: _rotate(cg, sg, self.r[k - 1][k], self.r[k][k]),
                   k: _rotate(cg, sg, self.r[k - 1][k - 1], self.r[k][k - 1])}
        for column in range(k + 1, self.n):
            rotated[column] = _rotate(cg, sg, self.r[k - 1][column], self.r[k][column])
        if not all(_fits(v, LOOP_R_W) for pair in rotated.values() for v in pair):
            return False
        if not (_fits(rotated[k - 1][0], LOOP_DIAG_W) and _fits(rotated[k][1], LOOP_DIAG_W)):
            return False
        self.rotations.append((k, cg, sg))

        for row in self.r:
            row[k - 1], row[k] = row[k], row[k - 1]
        for row in self.t:
            row[k - 1], row[k] = row[k], row[k - 1]
        self.tinv[k - 1], self.tinv[k] = self.tinv[k], self.tinv[k - 1]

        for column, (upper, lower) in rotated.items():
            self.r[k - 1][column], self.r[k][column] = upper, lower
        self.r[k][k - 1] = 0
        upper, lower = self.q[k - 1], self.q[k]
        for column in range(len(upper)):
            x, y = _rotate(cg, sg, upper[column], lower[column])
            upper[column], lower[column] = _sat16(x), _sat16(y)
        x, y = _rotate(cg, sg, self.d[k - 1], self.d[k])
        if _sat16(x) != x or _sat16(y) != y:
            self.d_saturated = True
        self.d[k - 1], self.d[k] = _sat16(x), _sat16(y)

        self.recip[k - 1] = _recip(self.r[k - 1][k - 1])
        self.recip[k] = _recip(self.r[k][k])
        return True


def reduce(real, layers, modulation, cap, final=True):
    """LLL reduction of one context in real form (prep.real_form of a single context).

    Returns a dict:

    r, q, d, recip, t, tinv
        int64 arrays. R is given as the low 16 bits of every entry, or, with final False, as the loop
        left it (entries up to LOOP_R_W bits) before any final size reduction.
    swaps, cap_reached, overflow, degenerate
        The status word. overflow is set by a loop that ends on a word limit, a swap that saturates d,
        or a group of the final size reduction that is not made.
    iterations
        Passes of the loop, every repeat after a clean-up and the pass that ends the loop included.
    passes
        (k, outcome) of every pass in order, len(passes) == iterations. outcome is "keep" (no swap due,
        k + 1), "swap" (made, k - 1 or 1), "cap", "degenerate", "size_cleanup" or "swap_cleanup" (the size
        reduction or the swap overflowed and a clean-up ran, so the next pass repeats this k unless the
        clean-up ended the loop), or "size_overflow" or "swap_overflow" (the same with no clean-up left,
        so the loop ends).
    end
        Why the loop ended: "done" (k reached n), "cap", "degenerate", "overflow" (a word limit with no
        clean-up left) or "cleanup" (a clean-up with a group not made).
    rotations
        (k, cg, sg) of every swap made, in order.
    cleanups
        Clean-ups run, at most cleanups_of(cap).
    cleanup_passes
        (pass, k) of every clean-up in order, with pass numbered from 1 as in passes.
    cleanup_skipped
        Groups j not made in the clean-up that ended the loop, highest first, else empty.
    d_saturated
        Whether the rotation of some swap made saturated d.
    skipped
        Groups j of the final size reduction not made, highest first.

    marks_error() gives the error mark of the context from these fields.
    """
    state = _State(real, layers, modulation)
    n = state.n
    cap = int(cap)
    cleanups_left = cleanups_of(cap)
    swaps = 0
    passes = []
    cleanup_passes = []
    cleanup_skipped = []
    end = "done"

    # LOOP
    k = 1
    while k < n:
        if state.size_reduce_group(k - 1, [k]):
            r = state.r
            a, b, c = r[k - 1][k], r[k - 1][k - 1], r[k][k]
            if 3 * b * b <= 4 * (a * a + c * c):
                passes.append((k, "keep"))
                k += 1
                continue
            if swaps == cap:
                passes.append((k, "cap"))
                end = "cap"
                break
            if a == 0 and c == 0:
                passes.append((k, "degenerate"))
                end = "degenerate"
                break
            if state.swap(k):
                passes.append((k, "swap"))
                swaps += 1
                k = max(k - 1, 1)
                continue
            cause = "swap"
        else:
            cause = "size"

        # WORD LIMIT
        if cleanups_left == 0:
            passes.append((k, cause + "_overflow"))
            end = "overflow"
            break
        cleanups_left -= 1
        passes.append((k, cause + "_cleanup"))
        cleanup_passes.append((len(passes), k))
        cleanup_skipped = state.cleanup()
        if cleanup_skipped:
            end = "cleanup"
            break

    # FINAL SIZE REDUCTION
    skipped = state.final_groups() if final else []
    if final:
        state.r = [[_low_bits(v) for v in row] for row in state.r]

    overflow = end in ("overflow", "cleanup") or state.d_saturated or bool(skipped)
    return {"r": np.array(state.r, dtype=np.int64), "q": np.array(state.q, dtype=np.int64),
            "d": np.array(state.d, dtype=np.int64), "recip": np.array(state.recip, dtype=np.int64),
            "t": np.array(state.t, dtype=np.int64), "tinv": np.array(state.tinv, dtype=np.int64),
            "swaps": swaps, "cap_reached": end == "cap", "overflow": overflow,
            "degenerate": end == "degenerate" or state.degenerate, "iterations": len(passes),
            "passes": passes, "end": end, "rotations": state.rotations, "cleanups": len(cleanup_passes),
            "cleanup_passes": cleanup_passes, "cleanup_skipped": cleanup_skipped,
            "d_saturated": state.d_saturated, "skipped": skipped}


def marks_error(reduced):
    """A group not made in a clean-up or in the final size reduction, or a saturated d, marks the context
    in error."""
    return bool(reduced["skipped"]) or bool(reduced["cleanup_skipped"]) or bool(reduced["d_saturated"])


def singular(real_r, n):
    """Whether the basis of the leading n dimensions of the reduction's input R counts as singular: a zero
    diagonal, or a row of the inverse with a norm above SINGULAR_ROW_NORM.

    The inverse is taken on the codes by back substitution, column by column and in the order of the
    testbench's monitor, so both give the same verdict at the threshold.
    """
    r = [[float(v) for v in row[:n]] for row in np.asarray(real_r)[:n]]
    if any(r[i][i] == 0.0 for i in range(n)):
        return True
    inverse = [[0.0] * n for _ in range(n)]
    for j in range(n):
        for i in range(n - 1, -1, -1):
            total = 1.0 if i == j else 0.0
            for k in range(i + 1, n):
                total -= r[i][k] * inverse[k][j]
            inverse[i][j] = total / r[i][i]
    return any(sum(v * v for v in row) > SINGULAR_ROW_NORM * SINGULAR_ROW_NORM for row in inverse)


def singular_excuse(singular_basis, reduced):
    """Whether a singular basis excuses the size and Lovasz conditions: only when its context ends with
    DEGENERATE or OVERFLOW."""
    return bool(singular_basis) and bool(reduced["degenerate"] or reduced["overflow"])


def identity(real):
    """The context of a build without reduction: the real form with T = Tinv = I and no status."""
    eye = np.eye(MAX_LEVELS, dtype=np.int64)
    return {"r": np.array(real["r"], dtype=np.int64), "q": np.array(real["q"], dtype=np.int64),
            "d": np.array(real["d"], dtype=np.int64), "recip": np.array(real["recip"], dtype=np.int64),
            "t": eye.copy(), "tinv": eye.copy(), "swaps": 0, "cap_reached": False, "overflow": False,
            "degenerate": False, "iterations": 0, "passes": [], "end": "done", "rotations": [],
            "cleanups": 0, "cleanup_passes": [], "cleanup_skipped": [], "d_saturated": False, "skipped": []}
