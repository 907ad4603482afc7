import functools
import json
import os

import numpy as np
import pytest
from lll_reference import dft_channel, inverse_sqrt, lll as reference_lll, rotation_saturates

from tgl_model import channel, lll, prep, qrd
from tgl_model.bounds import bounds
from tgl_model.constants import MAX_LAYERS, OMEGA, T_MAX, Z_MAX
from tgl_model.detector import prepare_batch
from tgl_model.fixed import recip, rnd

# The short population runs in CI, the full one with the long runs.
POPULATIONS = {"short": (240, (0, 1, 16)), "full": (2400, (0, 1, 16, 255))}
_BUILT = {}


# RANDOM CONTEXTS

def draw(rng, index):
    layers = 1 + index % 8
    ports = int(rng.integers(layers, 17))
    style = (index // 8) % 6
    sigma2 = float(10 ** rng.uniform(-4.0, 0.6))
    if style == 0:
        sigma2 = 0.0
    gain = float(rng.choice([0.25, 0.5, 1.0, 1.0, 2.0]))
    if style == 5:
        h = channel.cap_heavy(rng, ports, layers)
        sigma2 = min(sigma2, 1e-3)
    else:
        h = channel.rayleigh(rng, ports, layers, gain=gain)
    return h, channel.quantize_sigma2(sigma2), layers, ports


def contexts_of(draws):
    channels = [channel.pad_channel(*channel.quantize(h)) for h, _, _, _ in draws]
    return prepare_batch(channels, [s2 for _, s2, _, _ in draws], [d[2] for d in draws], [d[3] for d in draws])


def qr_saturates(contexts):
    """Per context, whether sat changed any QR output of its layers, the real form included."""
    h_re = np.stack([ctx["h_re"] for ctx in contexts])
    h_im = np.stack([ctx["h_im"] for ctx in contexts])
    sigma = np.array([ctx["sigma"] for ctx in contexts], dtype=np.int64)
    layers = np.array([ctx["layers"] for ctx in contexts], dtype=np.int64)
    ports = np.array([ctx["ports"] for ctx in contexts], dtype=np.int64)
    s_re, s_im = qrd.qr_array(h_re, h_im, sigma, layers, ports)

    def outside(values):
        return (values < -32768) | (values > 32767)

    def negation_saturates(values):
        return values == -32768

    r = (outside(rnd(s_re[:, :, :MAX_LAYERS], 4)) | outside(rnd(s_im[:, :, :MAX_LAYERS], 4))
         | negation_saturates(rnd(s_im[:, :, :MAX_LAYERS], 4)))
    r &= np.triu(np.ones((MAX_LAYERS, MAX_LAYERS), dtype=bool))
    q = (outside(s_re[:, :, MAX_LAYERS:qrd.DISP_COLUMN]) | outside(s_im[:, :, MAX_LAYERS:qrd.DISP_COLUMN])
         | negation_saturates(s_im[:, :, MAX_LAYERS:qrd.DISP_COLUMN]))
    d = outside(rnd(s_re[:, :, qrd.DISP_COLUMN], 6)) | outside(rnd(s_im[:, :, qrd.DISP_COLUMN], 6))
    used = np.arange(MAX_LAYERS)[None, :] < layers[:, None]
    hit = (r.any(axis=2) | q.any(axis=2) | d) & used
    return hit.any(axis=1)


def build(name):
    """Runs (ctx, real, modulation, cap, reduced, qr_saturated) of a population, built once."""
    if name not in _BUILT:
        count, caps = POPULATIONS[name]
        rng = np.random.default_rng(11)
        contexts = contexts_of([draw(rng, index) for index in range(count)])
        saturated = qr_saturates(contexts)
        runs = []
        for index, ctx in enumerate(contexts):
            real = prep.real_form(ctx)
            modulation = index % 4
            for cap in caps:
                reduced = lll.reduce(real, ctx["layers"], modulation, cap)
                runs.append((ctx, real, modulation, cap, reduced, bool(saturated[index])))
        _BUILT[name] = runs
    return _BUILT[name]


@pytest.fixture(scope="module", params=["short", pytest.param("full", marks=pytest.mark.long)])
def population(request):
    return build(request.param)


@pytest.fixture(scope="module")
def full_population():
    return build("full")


# HELPERS

def exact_det(matrix):
    """Determinant of an integer matrix by fraction-free elimination."""
    a = [[int(v) for v in row] for row in matrix]
    size = len(a)
    sign, previous = 1, 1
    for k in range(size - 1):
        if a[k][k] == 0:
            swap = next((i for i in range(k + 1, size) if a[i][k] != 0), None)
            if swap is None:
                return 0
            a[k], a[swap] = a[swap], a[k]
            sign = -sign
        for i in range(k + 1, size):
            for j in range(k + 1, size):
                a[i][j] = (a[i][j] * a[k][k] - a[i][k] * a[k][j]) // previous
        previous = a[k][k]
    return sign * a[-1][-1]


def real_of_complex(h):
    rows, columns = h.shape
    out = np.zeros((2 * rows, 2 * columns))
    out[0::2, 0::2] = h.real
    out[0::2, 1::2] = -h.imag
    out[1::2, 0::2] = h.imag
    out[1::2, 1::2] = h.real
    return out


def givens_product(rotations, n):
    g = np.eye(n)
    for k, cg, sg in rotations:
        step = np.eye(n)
        step[k - 1:k + 1, k - 1:k + 1] = np.array([[cg, sg], [sg, -cg]]) / 16384.0
        g = step @ g
    return g


def extension_product(ctx):
    """Q2^T sigma I of the double-precision QR of the extended sorted channel, in real form.

    With Hbar = [H; sigma I] = Qf Rf, Q2 = sigma Rf^-1, so the product is sigma^2 Rf^-H. Rf is the
    Cholesky factor of H^H H + sigma^2 I, which fixes the same real positive diagonal as the array.
    """
    layers = ctx["layers"]
    sigma2 = (ctx["sigma"] / 16384.0) ** 2
    if sigma2 == 0:
        return np.zeros((2 * layers, 2 * layers))
    h = ((ctx["h_re"] + 1j * ctx["h_im"]) / 2048.0)[:, :layers]
    rf = np.linalg.cholesky(h.conj().T @ h + sigma2 * np.eye(layers)).conj().T
    return real_of_complex(sigma2 * np.linalg.inv(rf).conj().T)


def residual_ratio(ctx, reduced):
    """Largest |R - Q^T Hbar T| over its column tolerance 2^-5 (1 + max |R|) c_k, leading n x n block.

    The port rows of Q are the model's own. The array does not keep the extension rows, so their
    part is taken from the double-precision QR and carried through the model's own rotations.
    """
    n = 2 * ctx["layers"]
    h = (ctx["h_re"] + 1j * ctx["h_im"]) / 2048.0
    hr = real_of_complex(h)[:, :n]
    t = reduced["t"][:n, :n].astype(float)
    rotated = givens_product(reduced["rotations"], n) @ extension_product(ctx)
    product = reduced["q"][:n] / 16384.0 @ hr @ t + rotated @ t
    r = reduced["r"][:n, :n] / 1024.0
    tolerance = 2 ** -5 * (1 + np.abs(r).max()) * np.abs(t).sum(axis=0)
    return (np.abs(r - product) / tolerance[None, :]).max()


def size_holds(r, j, n):
    return all(abs(r[j][k]) <= r[j][j] / 2 + r[j][j] / 64 + 2 for k in range(j + 1, n))


def singular(real, n):
    return lll.singular(real["r"], n)


def excused(real, n, reduced):
    """Whether the basis is singular and its context ends with DEGENERATE or OVERFLOW."""
    return lll.singular_excuse(singular(real, n), reduced)


def group_dropped(reduced):
    return bool(reduced.get("skipped")) or bool(reduced.get("cleanup_skipped"))


def size_breaks(reduced, n, singular_excuse=False):
    """(j, k) of every R entry outside the size tolerance. The excuse of a singular basis covers them, and so
    does CAP when a group was not made.
    """
    if singular_excuse or (reduced["cap_reached"] and group_dropped(reduced)):
        return []
    r = reduced["r"]
    return [(j, k) for j in range(n) for k in range(j + 1, n)
            if abs(int(r[j][k])) > r[j][j] / 2 + r[j][j] / 64 + 2]


def lovasz_breaks(reduced, n, singular_excuse=False):
    """Every k outside the Lovasz tolerance, in codes squared. CAP or the excuse of a singular basis covers
    all."""
    if reduced["cap_reached"] or singular_excuse:
        return []
    r = [[int(v) for v in row] for row in reduced["r"]]
    return [k for k in range(1, n)
            if 64 * 3 * r[k - 1][k - 1] ** 2 > 64 * 4 * (r[k - 1][k] ** 2 + r[k][k] ** 2) + r[k - 1][k - 1] ** 2
            + 64 * 256]


def lovasz_due(r, k):
    return 3 * int(r[k - 1][k - 1]) ** 2 > 4 * (int(r[k - 1][k]) ** 2 + int(r[k][k]) ** 2)


def same_state(first, second):
    return all(np.array_equal(first[key], second[key]) for key in ("r", "q", "d", "recip", "t", "tinv"))


# INVARIANTS

def test_unimodular_and_identity_outside(population):
    for ctx, _, _, _, reduced, _ in population:
        t, tinv = reduced["t"], reduced["tinv"]
        assert abs(exact_det(t)) == 1
        assert np.abs(t).max() <= T_MAX and np.abs(tinv).max() <= T_MAX
        n = 2 * ctx["layers"]
        assert np.array_equal(t[n:, :], np.eye(16, dtype=np.int64)[n:, :])
        assert np.array_equal(t[:, n:], np.eye(16, dtype=np.int64)[:, n:])
        assert np.array_equal(t @ tinv, np.eye(16, dtype=np.int64))
        assert np.array_equal(tinv @ t, np.eye(16, dtype=np.int64))


def test_bounds_are_clamped(population):
    for ctx, _, modulation, _, reduced, _ in population:
        n = 2 * ctx["layers"]
        wmin, wmax = OMEGA[modulation]
        tinv = reduced["tinv"][:n, :n]
        low = np.where(tinv > 0, tinv * wmin, tinv * wmax).sum(axis=1)
        high = np.where(tinv > 0, tinv * wmax, tinv * wmin).sum(axis=1)
        zmin, zmax = bounds(reduced["tinv"], ctx["layers"], modulation)
        assert np.array_equal(zmin[:n], np.maximum(low, -Z_MAX)) and np.array_equal(zmax[:n], np.minimum(high, Z_MAX))
        assert -(1 << 22) <= low.min() and high.max() < (1 << 22)
        assert np.all(zmin <= zmax)
        assert np.all(zmin[n:] == wmin) and np.all(zmax[n:] == wmax)


def test_clamp_reaches_both_ends():
    tinv = np.eye(16, dtype=np.int64)
    tinv[0, :4] = [1, -20, 0, 3]
    tinv[1, :4] = [0, 1, 127, 0]
    # Row 0 gives [-188, 172] and row 1 [-896, 1024] at 256-QAM.
    zmin, zmax = bounds(tinv, 2, 3)
    assert (zmin[0], zmax[0]) == (-127, 127) and (zmin[1], zmax[1]) == (-127, 127)
    assert (zmin[2], zmax[2]) == (-7, 8) and (zmin[4], zmax[4]) == (-7, 8)
    zmin, zmax = bounds(tinv, 2, 0)
    assert (zmin[0], zmax[0]) == (-20, 4) and (zmin[1], zmax[1]) == (0, 127)


def test_upper_triangular_and_untouched_levels(population):
    for ctx, real, _, _, reduced, _ in population:
        r = reduced["r"]
        assert not np.tril(r, -1).any()
        assert np.all(np.diagonal(r) >= 0)
        n = 2 * ctx["layers"]
        assert np.array_equal(r[n:, :], real["r"][n:, :]) and np.array_equal(r[:, n:], real["r"][:, n:])
        assert np.array_equal(reduced["q"][n:], real["q"][n:])
        assert np.array_equal(reduced["d"][n:], real["d"][n:])
        for i in range(16):
            assert reduced["recip"][i] == recip(int(r[i][i]), 10, 14, 24)


def test_reduction_never_zeroes_a_row(population):
    for ctx, real, _, cap, reduced, _ in population:
        n = 2 * ctx["layers"]
        for i in range(n):
            assert reduced["r"][i, :n].any() or not real["r"][i, :n].any(), (i, cap)


def condition_failures(population, breaks_of):
    """(layers, cap, sigma^2, status, first breaks) of every run whose R breaks a condition without an excuse."""
    failures = []
    for ctx, real, _, cap, reduced, _ in population:
        n = 2 * ctx["layers"]
        breaks = breaks_of(reduced, n, excused(real, n, reduced))
        if breaks:
            failures.append((ctx["layers"], cap, ctx["sigma2"], prep.status_word(reduced), breaks[:3]))
    return failures


def test_size_condition(population):
    failures = condition_failures(population, size_breaks)
    assert not failures, (len(failures), failures[:5])
    checked = [run for run in population if not excused(run[1], 2 * run[0]["layers"], run[4])]
    assert len(checked) > len(population) // 2
    assert sum(run[4]["cap_reached"] for run in checked) > len(population) // 10


def test_lovasz_condition(population):
    below = [run for run in population if run[3] != 255]
    failures = condition_failures(below, lovasz_breaks)
    assert not failures, (len(failures), failures[:5])
    for ctx, real, _, _, reduced, _ in population:
        n = 2 * ctx["layers"]
        if lovasz_breaks(reduced, n, excused(real, n, reduced)):
            assert reduced["cleanup_skipped"] and lll.marks_error(reduced)
    checked = sum(not (run[4]["cap_reached"] or excused(run[1], 2 * run[0]["layers"], run[4]))
                  for run in population)
    assert checked > len(population) // 4


@pytest.mark.long
@pytest.mark.xfail(strict=True, reason="at a cap of 255 the clean-up of a few cap-heavy channels would take an R "
                   "entry past 20 bits, a limit of the formats, so a group is not made and the Lovasz condition "
                   "stays broken")
def test_lovasz_condition_at_cap_255(full_population):
    failures = condition_failures([run for run in full_population if run[3] == 255], lovasz_breaks)
    assert not failures, (len(failures), failures[:5])


def test_condition_checks_fail_where_they_should():
    # The size tolerance of R[0][0] = 1000 is 500 + 15.625 + 2.
    r = np.eye(16, dtype=np.int64) * 1000
    r[0][1] = 518
    r[2][2] = 500
    plain = {"r": r, "cap_reached": False, "overflow": False, "degenerate": False}
    assert size_breaks(plain, 4) == [(0, 1)] and lovasz_breaks(plain, 4) == [2]
    assert size_breaks(dict(plain, r=np.where(r == 518, 517, r)), 4) == []
    assert size_breaks(dict(plain, overflow=True), 4) == [(0, 1)]
    assert lovasz_breaks(dict(plain, overflow=True), 4) == [2]
    assert size_breaks(dict(plain, degenerate=True), 4) == [(0, 1)]
    assert lovasz_breaks(dict(plain, degenerate=True, overflow=True), 4) == [2]
    assert size_breaks(plain, 4, True) == [] and lovasz_breaks(plain, 4, True) == []
    capped = dict(plain, cap_reached=True)
    assert size_breaks(capped, 4) == [(0, 1)] and lovasz_breaks(capped, 4) == []
    assert size_breaks(dict(capped, skipped=[0]), 4) == [] and lovasz_breaks(dict(capped, skipped=[0]), 4) == []
    assert size_breaks(dict(capped, cleanup_skipped=[1]), 4) == []
    assert size_breaks(dict(plain, overflow=True, skipped=[0]), 4) == [(0, 1)]
    r[0][0] = 0
    assert size_breaks(plain, 4) == [(0, 1)]


def test_singular_test():
    r = np.eye(16, dtype=np.int64) * 1000
    r[0][1] = 400
    assert not lll.singular(r, 4)
    # The rows of the inverse are (1/1000, -R[0][1]/5000) and (0, 1/5), so 1300 passes 1/4 and 1100 does not.
    r[1][1] = 5
    assert not lll.singular(r, 4)
    r[0][1] = 1300
    assert lll.singular(r, 4) and not lll.singular(r, 1)
    r[0][1] = 1100
    assert not lll.singular(r, 4)
    r[1][1] = 3
    assert lll.singular(r, 4)
    r[1][1] = 1000
    r[3][3] = 0
    assert lll.singular(r, 4) and not lll.singular(r, 3)
    # Dimensions past n are not looked at.
    r[3][3] = 1000
    r[6][6] = 0
    assert not lll.singular(r, 4) and lll.singular(r, 8)


def test_singular_excuse_needs_degenerate_or_overflow():
    quiet = {"cap_reached": False, "overflow": False, "degenerate": False}
    assert not lll.singular_excuse(True, quiet) and not lll.singular_excuse(True, dict(quiet, cap_reached=True))
    assert lll.singular_excuse(True, dict(quiet, overflow=True))
    assert lll.singular_excuse(True, dict(quiet, degenerate=True))
    assert not lll.singular_excuse(False, dict(quiet, overflow=True, degenerate=True))


def residual_ratios(population, caps):
    """(ratio, cap, swaps) of every run at the caps, leaving out OVERFLOW and saturated QR outputs."""
    ratios = []
    for ctx, _, _, cap, reduced, saturated in population:
        if cap in caps and not reduced["overflow"] and not saturated:
            ratios.append((residual_ratio(ctx, reduced), cap, reduced["swaps"]))
    assert len(ratios) > len([run for run in population if run[3] in caps]) // 2
    return ratios


def test_against_double_precision(population):
    ratios = residual_ratios(population, (0, 1, 16))
    assert max(ratios) < (1.0,), sorted(ratios)[-5:]
    assert max(ratios)[0] > 0


def test_residual_check_sees_a_wrong_transform():
    wrong = []
    for ctx, _, _, cap, reduced, _ in build("short"):
        if cap == 16 and reduced["swaps"] >= 3 and not reduced["overflow"]:
            wrong.append(residual_ratio(ctx, dict(reduced, t=np.eye(16, dtype=np.int64))))
    assert len(wrong) > 30 and min(wrong) > 1.0, (len(wrong), min(wrong))


@pytest.mark.long
def test_against_double_precision_long_runs(full_population):
    ratios = residual_ratios(full_population, (255,))
    assert max(ratios) < (1.0,), sorted(ratios)[-5:]


def test_swaps_and_iterations(population):
    caps = sorted({run[3] for run in population})
    capped = {cap: 0 for cap in caps}
    for ctx, _, _, cap, reduced, _ in population:
        n = 2 * ctx["layers"]
        assert reduced["swaps"] <= cap
        assert reduced["iterations"] <= max(n - 1 + 2 * cap + 1, 0) + reduced["cleanups"]
        assert reduced["cleanups"] <= lll.cleanups_of(cap)
        assert len(reduced["rotations"]) == reduced["swaps"]
        if reduced["cap_reached"]:
            assert reduced["swaps"] == cap
            capped[cap] += 1
    assert capped[0] > 0 and capped[1] > 0 and capped[16] > 0
    if 255 in caps:
        assert max(red["swaps"] for _, _, _, cap, red, _ in population if cap == 255) > 16


def test_cap_heavy_channel_needs_more_than_cap():
    rng = np.random.default_rng(12)
    draws = [(channel.cap_heavy(rng, 8, 8), channel.quantize_sigma2(1e-4), 8, 8) for _ in range(12)]
    reached = 0
    for ctx in contexts_of(draws):
        real = prep.real_form(ctx)
        capped = lll.reduce(real, 8, 0, 16)
        free = lll.reduce(real, 8, 0, 255)
        if capped["cap_reached"]:
            reached += 1
            assert capped["swaps"] == 16 and free["swaps"] > 16
    assert reached >= 9


# REFERENCE LOOP

def agrees(reduced, expected):
    for key in ("swaps", "cap_reached", "overflow", "degenerate", "skipped", "iterations", "cleanups",
                "cleanup_passes", "cleanup_skipped", "d_saturated"):
        assert reduced[key] == expected[key], key
    for key in ("r", "q", "d", "recip", "t", "tinv"):
        assert np.array_equal(reduced[key], np.array(expected[key], dtype=np.int64)), key


def test_agrees_with_element_loop(population):
    for ctx, real, modulation, cap, reduced, _ in population[::5]:
        agrees(reduced, reference_lll(real["r"], real["q"], real["d"], ctx["layers"], modulation, cap))


def test_agrees_with_element_loop_on_random_real_forms():
    rng = np.random.default_rng(13)
    for trial in range(400):
        layers = int(rng.integers(1, 9))
        r = np.triu(rng.integers(-4000, 4000, (16, 16)))
        np.fill_diagonal(r, rng.integers(0, 6000, 16))
        if trial % 4 == 0:
            r[rng.integers(0, 16)] //= 64
        if trial % 5 == 0:
            r[rng.integers(0, 16)] *= 8
        if trial % 7 == 0:
            level = rng.integers(0, 16)
            r[level][level] = 0
        r = np.clip(r, -32768, 32767)
        swing = 32768 if trial % 3 == 0 else 8192
        real = {"r": r, "q": rng.integers(-16384, 16384, (16, 32)), "d": rng.integers(-swing, swing, 16)}
        real["recip"] = np.array([recip(int(v), 10, 14, 24) for v in np.diagonal(r)])
        modulation = int(rng.integers(0, 4))
        cap = int(rng.choice((0, 1, 16, 255)))
        reduced = lll.reduce(real, layers, modulation, cap)
        agrees(reduced, reference_lll(real["r"], real["q"], real["d"], layers, modulation, cap))


# INVERSE SQUARE ROOT

@pytest.mark.parametrize("count", [5000, pytest.param(200000, marks=pytest.mark.long)])
def test_invsqrt_error(count):
    rng = np.random.default_rng(14)
    values = list(range(1 << 10, 1 << 16)) + [int(v) for v in rng.integers(1 << 10, 1 << 31, count)]
    values += [(1 << p) + delta for p in range(10, 31) for delta in (-1, 0, 1) if (1 << p) + delta >= 1 << 10]
    values += [1 << 31, 2 * 32768 * 32768]
    for v in values:
        result = lll.invsqrt(v)
        exact = 2 ** 28 / np.sqrt(v)
        assert abs(result - exact) <= 2 + exact * 2 ** -19, (v, result, exact)
        assert result == inverse_sqrt(v)


def test_invsqrt_rejects_small_input():
    with pytest.raises(AssertionError):
        lll.invsqrt(1023)


# DIRECTED CASES

def complex_real_form(r_complex):
    """Real form of a complex upper-triangular code matrix (up to 8 x 8)."""
    layers = r_complex.shape[0]
    r_re = np.zeros((8, 8), dtype=np.int64)
    r_im = np.zeros((8, 8), dtype=np.int64)
    r_re[:layers, :layers] = np.real(r_complex)
    r_im[:layers, :layers] = np.imag(r_complex)
    for i in range(layers, 8):
        r_re[i][i] = 1024
    qr_out = {"r_re": r_re, "r_im": r_im, "q_re": np.zeros((8, 16), dtype=np.int64),
              "q_im": np.zeros((8, 16), dtype=np.int64), "disp": np.zeros(16, dtype=np.int64)}
    return prep.real_form(qr_out)


def test_overflow_in_loop_keeps_state():
    # k = 1 takes mu = 32767 into T[0][1]. At k = 2, mu = 2 would take T[0][2] to 65534, and so would group 1 of
    # the clean-up, so the loop ends there with the state that k = 1 left.
    real = real_upper_form([[1, 32767, 0, 0], [0, 1000, 2000, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["overflow"] and not reduced["cap_reached"] and not reduced["degenerate"]
    assert reduced["end"] == "cleanup" and reduced["cleanup_skipped"] == [1] and lll.marks_error(reduced)
    assert reduced["passes"] == [(1, "keep"), (2, "size_cleanup")]
    expected_t = np.eye(16, dtype=np.int64)
    expected_t[0][1] = -32767
    assert np.array_equal(reduced["t"], expected_t)
    assert reduced["tinv"][0][1] == 32767
    assert reduced["r"][0][1] == 0 and reduced["r"][1][2] == 2000
    assert size_breaks(reduced, 4) == [(1, 2)]
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


def test_overflow_in_final_reduction_keeps_state():
    # The loop leaves T[0][1] = -32767. Group 1 would take T[0][3] to 65534, so it is not made and leaves
    # R[1][3] above the size tolerance. R[0][0] = 1 makes the basis singular, and OVERFLOW excuses the break.
    real = real_upper_form([[1, 32767, 0, 0], [0, 1000, 0, 2000], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    after_loop = lll.reduce(real, 2, 0, 16, final=False)
    reduced = lll.reduce(real, 2, 0, 16)
    assert not after_loop["overflow"] and after_loop["end"] == "done"
    assert reduced["overflow"] and reduced["swaps"] == 0 and reduced["skipped"] == [1] and lll.marks_error(reduced)
    assert same_state(reduced, after_loop)
    assert size_breaks(reduced, 4) == [(1, 3)]
    assert singular(real, 4) and size_breaks(reduced, 4, excused(real, 4, reduced)) == []
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


def real_upper_form(upper):
    """A real form from a real upper-triangular code matrix, 1024 on the diagonal past its size."""
    size = len(upper)
    r = np.eye(16, dtype=np.int64) * 1024
    r[:size, :size] = np.array(upper, dtype=np.int64)
    return {"r": r, "q": np.zeros((16, 32), dtype=np.int64), "d": np.zeros(16, dtype=np.int64),
            "recip": np.array([recip(int(v), 10, 14, 24) for v in np.diagonal(r)])}


def test_final_group_pushes_a_row_past_16_bits():
    # Group 1 takes R[0][3] to -53600 and group 0 brings it back.
    real = real_upper_form([[1100, 540, 0, -32000], [0, 800, 0, 32000], [0, 0, 800, 0], [0, 0, 0, 800]])
    after_loop = lll.reduce(real, 2, 0, 16, final=False)
    assert after_loop["swaps"] == 0 and not after_loop["overflow"]
    reduced = lll.reduce(real, 2, 0, 16)
    assert not reduced["overflow"] and reduced["skipped"] == []
    assert reduced["t"][1][3] == -40 and reduced["t"][0][3] == 49
    assert reduced["r"][0][3] == -53600 + 49 * 1100 and reduced["r"][1][3] == 0
    assert not singular(real, 4)
    assert size_breaks(reduced, 4) == [] and lovasz_breaks(reduced, 4) == []
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


def test_final_group_leaving_18_bits_is_not_made():
    # The cap of 0 stops the loop at k = 1. Group 2 would take R[0][3] to -600000.
    real = real_upper_form([[1000, 0, 30000, 0], [0, 100, 0, 0], [0, 0, 1000, 20000], [0, 0, 0, 1000]])
    reduced = lll.reduce(real, 2, 0, 0)
    assert reduced["cap_reached"] and reduced["overflow"] and not reduced["degenerate"]
    assert reduced["skipped"] == [2]
    assert reduced["r"][2][3] == 20000 and reduced["t"][2][3] == 0
    assert reduced["r"][0][2] == 30000 - 30 * 1000 and reduced["t"][0][2] == -30
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 0))


def test_zero_diagonal_row_past_16_bits_overflows():
    # The loop ends DEGENERATE at k = 1. Group 2 takes R[1][3] to -60000 and group 1, with a zero
    # diagonal, cannot bring it back, so R[1][3] leaves as its low 16 bits.
    real = real_upper_form([[1000, 0, 0, 0], [0, 0, 3000, 0], [0, 0, 1000, 20000], [0, 0, 0, 1000]])
    reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["degenerate"] and reduced["overflow"] and not reduced["cap_reached"]
    assert reduced["swaps"] == 0 and reduced["skipped"] == [1]
    assert reduced["r"][1][3] == -60000 + 65536 and reduced["r"][2][3] == 0 and reduced["t"][2][3] == -20
    assert singular(real, 4) and size_breaks(reduced, 4) != []
    assert size_breaks(reduced, 4, True) == [] and lovasz_breaks(reduced, 4, True) == []
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


# Only the final size reduction sees the zero diagonal of row 0. Group 2 takes R[0][4] to -60000.
ZERO_ROW_UPPER = [[0, 0, 3000, 0, 0, 0], [0, 1000, 0, 0, 0, 0], [0, 0, 1000, 0, 20000, 0], [0, 0, 0, 1000, 0, 0],
                  [0, 0, 0, 0, 1000, 0], [0, 0, 0, 0, 0, 1000]]


def test_zero_diagonal_group_sets_both_flags():
    real = real_upper_form(ZERO_ROW_UPPER)
    after_loop = lll.reduce(real, 3, 0, 16, final=False)
    assert not after_loop["degenerate"] and not after_loop["overflow"] and after_loop["swaps"] == 0
    reduced = lll.reduce(real, 3, 0, 16)
    assert reduced["degenerate"] and reduced["overflow"] and reduced["skipped"] == [0]
    assert reduced["r"][0][4] == -60000 + 65536 and reduced["t"][2][4] == -20
    assert excused(real, 6, reduced) and size_breaks(reduced, 6, True) == [] and lovasz_breaks(reduced, 6, True) == []
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 16))


def wide_row_context():
    return prepare_batch([channel.wide_row_channel()], [channel.WIDE_ROW_SIGMA2], [8], [8])[0]


def widest_final_row(real, layers, modulation, cap):
    """The largest |R| above the diagonal after each final group, replayed on the model's state."""
    after_loop = lll.reduce(real, layers, modulation, cap, final=False)
    state = lll._State(after_loop, layers, modulation)
    state.t = [[int(v) for v in row] for row in after_loop["t"]]
    state.tinv = [[int(v) for v in row] for row in after_loop["tinv"]]
    widest = 0
    for j in range(2 * layers - 2, -1, -1):
        assert state.final_group(j)
        widest = max(widest, max(abs(state.r[i][k]) for i in range(16) for k in range(i + 1, 16)))
    return widest


@pytest.mark.parametrize("modulation", [0, 1, 2, 3])
def test_wide_row_channel_meets_both_conditions(modulation):
    ctx = wide_row_context()
    real = prep.real_form(ctx)
    reduced = lll.reduce(real, 8, modulation, 16)
    assert reduced["swaps"] == 16 and not reduced["cap_reached"]
    assert not reduced["overflow"] and not reduced["degenerate"] and reduced["skipped"] == []
    assert not singular(real, 16)
    assert size_breaks(reduced, 16) == [] and lovasz_breaks(reduced, 16) == []
    assert widest_final_row(real, 8, modulation, 16) > 32767
    assert np.abs(reduced["tinv"]).sum(axis=1).max() > 15
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 8, modulation, 16))


def test_zero_diagonal_in_the_loop_sets_degenerate_and_goes_on():
    real = complex_real_form(np.array([[0, 500 + 300j, 0], [0, 3000, 1400], [0, 0, 500]]))
    reduced = lll.reduce(real, 3, 0, 16)
    assert reduced["degenerate"] and not reduced["overflow"] and not reduced["cap_reached"]
    assert reduced["swaps"] > 0
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 16))


def test_zero_diagonal_in_the_final_reduction_sets_degenerate():
    real = complex_real_form(np.array([[0, 0, 700], [0, 2000, 0], [0, 0, 2000]]))
    after_loop = lll.reduce(real, 3, 0, 16, final=False)
    assert not after_loop["degenerate"] and after_loop["swaps"] == 0
    reduced = lll.reduce(real, 3, 0, 16)
    assert reduced["degenerate"] and not reduced["overflow"] and not reduced["cap_reached"]
    assert same_state(reduced, after_loop)
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 16))


def test_zero_diagonal_with_zero_row_is_not_degenerate():
    real = complex_real_form(np.array([[0, 0], [0, 2000]]))
    reduced = lll.reduce(real, 2, 0, 16)
    assert not reduced["degenerate"] and not reduced["overflow"] and reduced["swaps"] == 0


def test_row_sum_does_not_limit_the_reduction():
    real = complex_real_form(np.array([[1000, 20000], [0, 3000]]))
    results = [lll.reduce(real, 2, modulation, 16) for modulation in range(4)]
    assert all(not reduced["overflow"] for reduced in results)
    assert np.abs(results[0]["tinv"]).sum(axis=1).max() == 21
    for reduced in results[1:]:
        assert same_state(reduced, results[0])
    zmin, zmax = bounds(results[3]["tinv"], 2, 3)
    assert zmin.min() == -127 and zmax.max() == 127


def test_overflow_channel():
    rng = np.random.default_rng(15)
    draws = [(channel.overflow_channel(rng, ports, layers), 0, layers, ports)
             for layers, ports in [(3, 3), (3, 8), (4, 8), (6, 12), (8, 16)] * 2]
    overflow = 0
    for ctx in contexts_of(draws):
        real = prep.real_form(ctx)
        reduced = lll.reduce(real, ctx["layers"], 2, 16)
        assert singular(real, 2 * ctx["layers"])
        assert not reduced["overflow"] or lll.marks_error(reduced)
        overflow += reduced["overflow"]
    assert overflow >= 8, overflow


def zero_column_contexts():
    rng = np.random.default_rng(17)
    draws = []
    for layers, ports in [(2, 2), (2, 4), (3, 4), (4, 8), (6, 12), (8, 16)] * 2:
        h = channel.rayleigh(rng, ports, layers)
        h[:, int(rng.integers(0, layers))] = 0.0
        draws.append((h, 0, layers, ports))
    return contexts_of(draws)


def test_zero_column_without_noise_ends_degenerate():
    for ctx in zero_column_contexts():
        real = prep.real_form(ctx)
        n = 2 * ctx["layers"]
        r = real["r"]
        assert r[0][0] == 0 and r[1][1] == 0
        assert r[0, 2:n].any() and r[1, 2:n].any()
        for cap in (0, 16):
            reduced = lll.reduce(real, ctx["layers"], 1, cap)
            assert reduced["degenerate"], cap
            agrees(reduced, reference_lll(r, real["q"], real["d"], ctx["layers"], 1, cap))


@functools.lru_cache(maxsize=None)
def equal_column_runs(caps=(16,)):
    rng = np.random.default_rng(16)
    draws = []
    for layers, ports in [(2, 2), (2, 4), (2, 16), (3, 4), (8, 16)] * 12:
        h = channel.rayleigh(rng, ports, layers)
        h[:, 1] = h[:, 0]
        draws.append((h, 0, layers, ports))
    runs = []
    for ctx in contexts_of(draws):
        real = prep.real_form(ctx)
        for cap in caps:
            runs.append((ctx, real, cap, lll.reduce(real, ctx["layers"], 1, cap)))
    return runs


def test_equal_columns_without_noise():
    """Quantization leaves these bases singular or just short of it. Only a pair with R[k-1][k] = R[k][k] = 0
    ends DEGENERATE, and such a basis must count as singular. A basis that is not singular, or is singular and
    ends with neither DEGENERATE nor OVERFLOW, must meet both conditions."""
    degenerate = singular_count = excused_count = 0
    for ctx, real, _, reduced in equal_column_runs():
        n = 2 * ctx["layers"]
        for i in range(n):
            assert reduced["q"][i].any()
        singular_count += singular(real, n)
        if reduced["degenerate"]:
            degenerate += 1
            assert singular(real, n)
        excuse = excused(real, n, reduced)
        excused_count += excuse
        assert size_breaks(reduced, n, excuse) == [] and lovasz_breaks(reduced, n, excuse) == [], ctx["layers"]
    assert 0 < degenerate and 0 < excused_count <= singular_count < len(equal_column_runs())
    assert excused_count < singular_count, (degenerate, excused_count, singular_count)


# Layers 3 and 4 equal on 9 ports, from the equal-column population of the survey at sigma^2 = 0 (seed 1, draw
# 18692). Final group 9 takes R[7][12] to -438098, 223.5 times R[7][7] = 1960, and group 7 rounds mu to -223 where
# -224 is nearest, so R[7][12] ends at -1018, 5 codes above the size tolerance.
CAPPED_SINGULAR_CODES = (
    ((372, 1173), (-2112, 1564), (1879, 1839), (1749, 2355), (1749, 2355), (90, 1721), (2947, -478), (-2101, -3477)),
    ((717, -745), (2170, 2032), (-373, -29), (-733, -927), (-733, -927), (-356, 108), (-2812, -1619), (-647, -1087)),
    ((-2793, -1946), (356, 617), (-1471, 43), (759, -834), (759, -834), (-1333, -981), (-709, -2202), (295, 896)),
    ((368, 1319), (1362, 848), (-714, 671), (-551, -2635), (-551, -2635), (2536, 820), (-874, 781), (-399, 760)),
    ((256, 1008), (1499, 1308), (-481, 697), (-673, 146), (-673, 146), (-439, 764), (-134, 743), (2746, 1155)),
    ((-352, 979), (-22, -458), (284, -1042), (713, -781), (713, -781), (-1066, -1289), (-1049, -555), (81, 1186)),
    ((-545, -245), (-1462, -1667), (623, 455), (1235, -208), (1235, -208), (-1977, 1262), (-535, -499), (524, -479)),
    ((567, -990), (-289, 338), (-3980, -1374), (-2102, -2210), (-2102, -2210), (2808, 202), (1752, -2002),
     (947, -2282)),
    ((-684, 322), (-1047, -1079), (16, -303), (-240, 320), (-240, 320), (26, -1290), (32, -70), (-1186, -1969)),
)


@pytest.mark.xfail(strict=True, reason="the reciprocal of R[7][7] rounds mu of final group 7 to the integer beside "
                   "the nearest one, and this singular basis ends with CAP alone, which excuses no size break")
def test_capped_singular_basis_is_size_reduced():
    ctx = prepare_batch([channel.directed_channel(CAPPED_SINGULAR_CODES)], [0], [8], [9])[0]
    real = prep.real_form(ctx)
    reduced = lll.reduce(real, 8, 2, 16)
    assert singular(real, 16) and reduced["cap_reached"] and not reduced["skipped"]
    assert not reduced["overflow"] and not reduced["degenerate"] and not excused(real, 16, reduced)
    assert reduced["r"][7][7] == 1960 and reduced["r"][7][12] == -1018
    assert size_breaks(reduced, 16) == [], size_breaks(reduced, 16)


def test_equal_columns_without_noise_keep_nonzero_rows():
    for ctx, real, cap, reduced in equal_column_runs((0, 1, 16, 255)):
        n = 2 * ctx["layers"]
        for i in range(n):
            assert reduced["r"][i, :n].any() or not real["r"][i, :n].any(), (i, cap)


def test_zero_rows_from_the_qr_are_flagged():
    """The QR itself outputs zero rows for some of these channels. They must leave with a status flag."""
    zero_row_runs = 0
    for ctx, real, cap, reduced in equal_column_runs((0, 1, 16, 255)):
        n = 2 * ctx["layers"]
        if all(real["r"][i, :n].any() for i in range(n)):
            continue
        zero_row_runs += 1
        assert singular(real, n)
        assert reduced["degenerate"] or reduced["overflow"] or reduced["cap_reached"], (ctx["layers"], cap)
    assert zero_row_runs >= 4, zero_row_runs


def test_final_group_overflow_leaves_lower_groups():
    # The cap of 0 stops the loop at k = 5 with T[0][1] = -32767. Group 1 would take T[0][3] to 65534 and is
    # not made, and group 0 still clears R[0][5] with mu = 700.
    real = real_upper_form([[1, 32767, 0, 0, 0, 700], [0, 1000, 0, 2000, 0, 0], [0, 0, 1000, 0, 0, 0],
                            [0, 0, 0, 1000, 0, 0], [0, 0, 0, 0, 1000, 0], [0, 0, 0, 0, 0, 100]])
    after_loop = lll.reduce(real, 3, 0, 0, final=False)
    reduced = lll.reduce(real, 3, 0, 0)
    assert after_loop["passes"][-1] == (5, "cap") and not after_loop["overflow"]
    assert reduced["cap_reached"] and reduced["overflow"] and reduced["skipped"] == [1] and lll.marks_error(reduced)
    assert np.array_equal(reduced["tinv"][1], after_loop["tinv"][1])
    assert reduced["r"][1][3] == 2000 and reduced["r"][0][5] == 0 and reduced["t"][0][5] == -700
    assert not size_holds(reduced["r"], 1, 6) and size_holds(reduced["r"], 0, 6)
    assert size_breaks(reduced, 6) == [] and lovasz_breaks(reduced, 6) == []
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 0))


class SixteenBitLoop:
    """The loop's words cut to 16 bits and no clean-up, as the reduction stood before its 18-bit loop."""

    def __enter__(self):
        self.saved = lll.LOOP_R_W, lll.cleanups_of
        lll.LOOP_R_W = 16
        lll.cleanups_of = lambda cap: 0
        return self

    def __exit__(self, *_):
        lll.LOOP_R_W, lll.cleanups_of = self.saved


def test_swap_past_16_bits_is_made():
    rng = np.random.default_rng(18)
    layers = [int(rng.integers(3, 5)) for _ in range(60)]
    draws = [(dft_channel(rng, count), channel.quantize_sigma2(1e-3), count, 16) for count in layers]
    contexts = contexts_of(draws)
    saturated = qr_saturates(contexts)
    cases = complete = 0
    for ctx, qr_saturated in zip(contexts, saturated):
        real = prep.real_form(ctx)
        n = 2 * ctx["layers"]
        with SixteenBitLoop():
            narrow = lll.reduce(real, ctx["layers"], 0, 16, final=False)
        if narrow["end"] != "overflow" or narrow["passes"][-1][1] != "swap_overflow":
            continue
        cases += not qr_saturated
        k = narrow["passes"][-1][0]
        assert lovasz_due(narrow["r"], k) and rotation_saturates(narrow["r"], narrow["d"], k, n)
        after_loop = lll.reduce(real, ctx["layers"], 0, 16, final=False)
        assert after_loop["passes"][:len(narrow["passes"]) - 1] == narrow["passes"][:-1]
        assert after_loop["passes"][len(narrow["passes"]) - 1] in ((k, "swap"), (k, "swap_cleanup"))
        reduced = lll.reduce(real, ctx["layers"], 0, 16)
        complete += not reduced["overflow"]
        excuse = excused(real, n, reduced)
        assert size_breaks(reduced, n, excuse) == [] and lovasz_breaks(reduced, n, excuse) == []
        agrees(reduced, reference_lll(real["r"], real["q"], real["d"], ctx["layers"], 0, 16))
    assert cases >= 3 and complete >= 3, (cases, complete)


@pytest.mark.xfail(strict=True, reason="the 256-QAM channel needs an R entry past 20 bits in final group 2, a "
                   "limit of the formats, so the group is not made and the size condition stays broken")
def test_swap_saturation_case():
    """The given channels of the case stopped on a swap past 16 bits. With the 18-bit loop that swap is made,
    and every one of them must meet both conditions, with or without OVERFLOW."""
    path = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "lll_swap_saturates.json")
    with open(path) as handle:
        jobs = [job for job in json.load(handle)["jobs"] if job.get("channel") == "given"]
    assert jobs
    failures = []
    for index, job in enumerate(jobs):
        h = np.array([[complex(*entry) for entry in row] for row in job["matrix"]])
        ctx = contexts_of([(h, channel.quantize_sigma2(job["sigma2"]), job["layers"], job["ports"])])[0]
        assert not qr_saturates([ctx])[0]
        n = 2 * job["layers"]
        real = prep.real_form(ctx)
        with SixteenBitLoop():
            narrow = lll.reduce(real, job["layers"], 0, 16, final=False)
        k = narrow["passes"][-1][0]
        assert narrow["passes"][-1][1] == "swap_overflow" and not narrow["cap_reached"]
        assert rotation_saturates(narrow["r"], narrow["d"], k, n)
        after_loop = lll.reduce(real, job["layers"], 0, 16, final=False)
        assert after_loop["passes"][len(narrow["passes"]) - 1] in ((k, "swap"), (k, "swap_cleanup"))
        reduced = lll.reduce(real, job["layers"], 0, 16)
        assert not reduced["cap_reached"] and not reduced["degenerate"]
        assert not singular(real, n)
        if size_breaks(reduced, n) or lovasz_breaks(reduced, n):
            failures.append((index, reduced["skipped"], size_breaks(reduced, n), lovasz_breaks(reduced, n)))
    assert not failures, failures


def test_real_form_saturates_negated_imaginary():
    qr_out = {"r_re": np.eye(8, dtype=np.int64) * 1024, "r_im": np.zeros((8, 8), dtype=np.int64),
              "q_re": np.zeros((8, 16), dtype=np.int64), "q_im": np.zeros((8, 16), dtype=np.int64),
              "disp": np.arange(16)}
    qr_out["r_im"][0][1] = -32768
    qr_out["q_im"][2][3] = -32768
    real = prep.real_form(qr_out)
    assert real["r"][0][3] == 32767 and real["r"][1][2] == -32768
    assert real["q"][4][7] == 32767 and real["q"][5][6] == -32768
    assert real["r"][2][2] == real["r"][3][3] == 1024 and real["r"][3][2] == 0
    assert list(real["recip"]) == [recip(1024, 10, 14, 24)] * 16
