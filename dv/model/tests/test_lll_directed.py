import numpy as np
import pytest
from lll_reference import inverse_sqrt, lll as reference_lll
from test_lll import agrees, complex_real_form, real_upper_form

from tgl_model import channel, lll, prep
from tgl_model.constants import parse_modulation
from tgl_model.detector import prepare_batch


# CONDITIONS FROM R ALONE

def size_breaks(r, n):
    return [(j, k) for j in range(n) for k in range(j + 1, n)
            if abs(int(r[j][k])) > r[j][j] / 2 + r[j][j] / 64 + 2]


def lovasz_breaks(r, n):
    r = [[int(v) for v in row] for row in r]
    return [k for k in range(1, n)
            if 64 * 3 * r[k - 1][k - 1] ** 2 > 64 * 4 * (r[k - 1][k] ** 2 + r[k][k] ** 2) + r[k - 1][k - 1] ** 2
            + 64 * 256]


class Recorder:
    """Every rho2 given to the rotation and the widest |R| above the diagonal after each step of the loop."""

    def __enter__(self):
        self.rho2 = []
        self.loop_r_max = 0
        self.saved = lll.givens, lll._State.swap, lll._State.size_reduce_group
        recorder = self
        givens, swap, size_reduce_group = self.saved

        def record(state):
            widest = max(abs(state.r[i][k]) for i in range(state.n) for k in range(i + 1, state.n))
            recorder.loop_r_max = max(recorder.loop_r_max, widest)

        def recorded_givens(a, c):
            recorder.rho2.append(a * a + c * c)
            return givens(a, c)

        def recorded_swap(state, k):
            made = swap(state, k)
            record(state)
            return made

        def recorded_group(state, j, columns):
            made = size_reduce_group(state, j, columns)
            record(state)
            return made

        lll.givens = recorded_givens
        lll._State.swap = recorded_swap
        lll._State.size_reduce_group = recorded_group
        return self

    def __exit__(self, *_):
        lll.givens, lll._State.swap, lll._State.size_reduce_group = self.saved


# DIRECTED CHANNELS

def wide_row_job():
    return {"layers": 8, "ports": 8, "sigma2": channel.WIDE_ROW_SIGMA2, "modulation": "256QAM", "k": 8, "cap": 16}


CHANNELS = {
    "equal_columns": (channel.equal_columns_channel, channel.EQUAL_COLUMNS_JOB),
    "loop_row": (channel.loop_row_channel, channel.LOOP_ROW_JOB),
    "strong_pair": (channel.strong_pair_channel, channel.STRONG_PAIR_JOB),
    "capped_group": (channel.capped_group_channel, channel.CAPPED_GROUP_JOB),
    "wide_row": (channel.wide_row_channel, wide_row_job()),
    "one_cleanup": (channel.one_cleanup_channel, channel.ONE_CLEANUP_JOB),
    "d_saturated": (channel.d_saturated_channel, channel.D_SATURATED_JOB),
    "diagonal_round": (channel.diagonal_round_channel, channel.DIAGONAL_ROUND_JOB),
    "recip_size": (channel.recip_size_channel, channel.RECIP_SIZE_JOB),
    "correlated_three": (channel.correlated_three_channel, channel.CORRELATED_THREE_JOB),
    "full_rank_zero": (channel.full_rank_zero_channel, channel.FULL_RANK_ZERO_JOB),
}

# Flags and loop end of each channel at its own cap.
STATUS = {
    "equal_columns": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done"},
    "loop_row": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done"},
    "strong_pair": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done"},
    "capped_group": {"cap_reached": True, "overflow": False, "degenerate": False, "end": "cap", "skipped": []},
    "wide_row": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done", "swaps": 16},
    "one_cleanup": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done", "cleanups": 1},
    "d_saturated": {"cap_reached": False, "overflow": True, "degenerate": False, "end": "done", "cleanups": 0,
                    "d_saturated": True},
    "diagonal_round": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done", "cleanups": 0,
                       "swaps": 5},
    "recip_size": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done"},
    "correlated_three": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done", "swaps": 9,
                         "cleanups": 0},
    "full_rank_zero": {"cap_reached": False, "overflow": False, "degenerate": False, "end": "done", "swaps": 8,
                       "cleanups": 0},
}


def run(name):
    build, job = CHANNELS[name]
    ctx = prepare_batch([build()], [job["sigma2"]], [job["layers"]], [job["ports"]])[0]
    real = prep.real_form(ctx)
    with Recorder() as recorder:
        reduced = lll.reduce(real, job["layers"], parse_modulation(job["modulation"]), job["cap"])
    return job, ctx, real, reduced, recorder


@pytest.mark.parametrize("name", sorted(CHANNELS))
def test_directed_status(name):
    job, ctx, real, reduced, _ = run(name)
    for key, value in STATUS[name].items():
        assert reduced[key] == value, (key, reduced[key])
    assert lll.marks_error(reduced) == (bool(reduced["skipped"]) or reduced["d_saturated"])
    assert reduced["swaps"] <= job["cap"] and reduced["cleanups"] <= lll.cleanups_of(job["cap"])
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], job["layers"], parse_modulation(job["modulation"]),
                                  job["cap"]))


@pytest.mark.parametrize("name", sorted(CHANNELS))
def test_directed_conditions(name):
    """Both conditions from R with the note's tolerances. No basis here is singular, so only CAP can excuse a
    break: the Lovasz condition always, the size condition when a group was not made."""
    job, ctx, real, reduced, _ = run(name)
    n = 2 * job["layers"]
    assert not lll.singular(real["r"], n)
    size = size_breaks(reduced["r"], n)
    lovasz = lovasz_breaks(reduced["r"], n)
    if reduced["cap_reached"]:
        lovasz = []
        if reduced["skipped"]:
            size = []
    assert size == [] and lovasz == [], (size[:4], lovasz, reduced["passes"][-2:])


class NarrowWords:
    """T and mu held to S7.0 again, as the reduction stood before its 16-bit transform."""

    def __enter__(self):
        self.saved = lll.T_MAX, lll.MU_MAX
        lll.T_MAX = lll.MU_MAX = 127
        return self

    def __exit__(self, *_):
        lll.T_MAX, lll.MU_MAX = self.saved


@pytest.mark.parametrize("name, lovasz_before", [("correlated_three", [4, 5]), ("full_rank_zero", [5])])
def test_correlated_layers_meet_both_conditions(name, lovasz_before):
    """Three nearly parallel layers need transform entries past S7.0. With the 16-bit words they meet both
    conditions without a flag, where the 8-bit words ended with OVERFLOW after 6 swaps and broke the Lovasz
    condition."""
    job, ctx, real, reduced, _ = run(name)
    n = 2 * job["layers"]
    assert not reduced["cap_reached"] and not reduced["overflow"] and not lll.marks_error(reduced)
    assert size_breaks(reduced["r"], n) == [] and lovasz_breaks(reduced["r"], n) == []
    assert np.array_equal(reduced["t"] @ reduced["tinv"], np.eye(16, dtype=np.int64))
    assert 16 <= np.abs(reduced["t"]).max() <= 25
    with NarrowWords():
        narrow = lll.reduce(real, job["layers"], parse_modulation(job["modulation"]), job["cap"])
    assert narrow["overflow"] and narrow["swaps"] == 6 and prep.status_word(narrow) == 0x206
    assert lovasz_breaks(narrow["r"], n) == lovasz_before


def test_correlated_three_narrow_state():
    job, _, real, _, _ = run("correlated_three")
    with NarrowWords():
        narrow = lll.reduce(real, job["layers"], parse_modulation(job["modulation"]), job["cap"])
    assert narrow["r"][4][4] == 1491 and narrow["r"][4][5] == -30 and narrow["r"][5][5] == 59


def test_full_rank_zero_is_not_singular():
    job, ctx, real, _, _ = run("full_rank_zero")
    n = 2 * job["layers"]
    assert ctx["sigma2"] == 0 and not lll.singular(real["r"], n)
    rows = np.linalg.norm(np.linalg.inv(real["r"][:n, :n].astype(float)), axis=1)
    assert 0.03 < rows.max() < 0.04


def test_dependent_column_is_singular():
    # Layer 1 equals layer 0, so the real form has a zero diagonal at dimensions 2 and 3.
    real = complex_real_form(np.array([[1000 + 300j, 1000 + 300j], [0, 0]]))
    assert real["r"][2][2] == 0 and lll.singular(real["r"], 4) and not lll.singular(real["r"], 2)
    rng = np.random.default_rng(25)
    h = channel.rayleigh(rng, 6, 3)
    h[:, 2] = 0.0
    ctx = prepare_batch([channel.pad_channel(*channel.quantize(h))], [0], [3], [6])[0]
    real = prep.real_form(ctx)
    assert 0 in np.diagonal(real["r"])[:6] and lll.singular(real["r"], 6)


class StartingTransform:
    """The model's state starts from the given T and T^-1 rather than the identity. No channel of the
    populations takes T^-1 past 16 bits, so its limit is tested from such a state."""

    def __init__(self, pairs):
        self.t = np.eye(16, dtype=np.int64)
        self.tinv = np.eye(16, dtype=np.int64)
        for row, column, value in pairs:
            self.t[row][column] = -value
            self.tinv[row][column] = value
        assert np.array_equal(self.t @ self.tinv, np.eye(16, dtype=np.int64))

    def __enter__(self):
        start = self.saved = lll._State.__init__
        transform = self

        def started(state, real, layers, modulation):
            start(state, real, layers, modulation)
            state.t = [[int(v) for v in row] for row in transform.t]
            state.tinv = [[int(v) for v in row] for row in transform.tinv]

        lll._State.__init__ = started
        return self

    def __exit__(self, *_):
        lll._State.__init__ = self.saved


def exact_inverse(reduced):
    return np.array_equal(reduced["t"] @ reduced["tinv"], np.eye(16, dtype=np.int64))


@pytest.mark.parametrize("sign", [1, -1])
def test_tinv_limit_in_the_loop(sign):
    # mu = 1 at k = 1 would add row 1 of T^-1 to row 0 and take Tinv[0][2] to 40000 times the sign. Group 0 of
    # the clean-up asks for the same update, so the loop ends there and the final group 0 is not made either.
    real = real_upper_form([[1000, 600, 0, 0], [0, 1000, 0, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    with StartingTransform([(0, 2, sign * 20000), (1, 2, sign * 20000)]):
        reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["passes"] == [(1, "size_cleanup")] and reduced["end"] == "cleanup"
    assert reduced["cleanup_skipped"] == [0] and reduced["skipped"] == [0]
    assert reduced["overflow"] and not reduced["cap_reached"] and lll.marks_error(reduced)
    assert reduced["tinv"][0][:3].tolist() == [1, 0, sign * 20000] and reduced["t"][0][1] == 0
    assert reduced["r"][0][1] == 600 and exact_inverse(reduced)
    assert prep.status_word(reduced) == 0x200


def test_tinv_limit_in_a_final_group():
    # The loop changes nothing. Group 0 would take mu = 1 for column 2 and add row 2 of T^-1 to row 0, which
    # takes Tinv[0][3] to 40000, so the group is not made and R[0][2] stays above the size tolerance.
    real = real_upper_form([[1000, 0, 600, 0], [0, 1000, 0, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    with StartingTransform([(0, 3, 20000), (2, 3, 20000)]):
        after_loop = lll.reduce(real, 2, 0, 16, final=False)
        reduced = lll.reduce(real, 2, 0, 16)
    assert not after_loop["overflow"] and after_loop["end"] == "done"
    assert reduced["skipped"] == [0] and reduced["overflow"] and lll.marks_error(reduced)
    assert reduced["tinv"][0][3] == 20000 and reduced["t"][0][2] == 0 and reduced["r"][0][2] == 600
    assert exact_inverse(reduced)


def test_tinv_limit_at_the_edge():
    # Tinv[0][2] reaches 32767 and the update is made. One more takes it to 32768, and the update is not made.
    real = real_upper_form([[1000, 0, 600, 0], [0, 1000, 0, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    with StartingTransform([(0, 3, 16384), (2, 3, 16383)]):
        reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["skipped"] == [] and not reduced["overflow"] and reduced["tinv"][0][3] == 32767
    assert exact_inverse(reduced)
    with StartingTransform([(0, 3, 16384), (2, 3, 16384)]):
        reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["skipped"] == [0] and reduced["overflow"] and reduced["tinv"][0][3] == 16384


def test_update_past_both_limits_is_not_made():
    # mu = 2 at k = 1 would take T[3][1] to -40000 and Tinv[0][2] to 40000. Neither the update nor the
    # clean-up's group 0 is made.
    real = real_upper_form([[1000, 2000, 0, 0], [0, 1000, 0, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    with StartingTransform([(3, 0, -20000), (1, 2, 20000)]):
        reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["end"] == "cleanup" and reduced["cleanup_skipped"] == [0] and reduced["overflow"]
    assert reduced["tinv"][0][2] == 0 and reduced["r"][0][1] == 2000 and exact_inverse(reduced)


def test_equal_columns_swap_below_the_rho2_limit():
    _, _, _, reduced, recorder = run("equal_columns")
    assert reduced["swaps"] > 0 and min(recorder.rho2) < lll.RHO2_MIN


@pytest.mark.parametrize("name", ["loop_row", "strong_pair"])
def test_loop_words_past_16_bits(name):
    _, _, _, reduced, recorder = run(name)
    assert 32767 < recorder.loop_r_max <= 131071 and reduced["cleanups"] == 0


def test_capped_group_is_size_reduced_under_cap():
    # The final size reduction makes every group of this capped context, so CAP excuses only the Lovasz breaks.
    job, _, _, reduced, _ = run("capped_group")
    n = 2 * job["layers"]
    assert reduced["cap_reached"] and not reduced["skipped"] and not lll.marks_error(reduced)
    assert size_breaks(reduced["r"], n) == [] and lovasz_breaks(reduced["r"], n) != []


def test_one_cleanup_repeats_its_pass():
    _, _, _, reduced, _ = run("one_cleanup")
    [(number, k)] = reduced["cleanup_passes"]
    assert reduced["passes"][number - 1] == (k, "size_cleanup") or reduced["passes"][number - 1] == (k, "swap_cleanup")
    assert reduced["passes"][number][0] == k
    assert not lll.marks_error(reduced)


def test_d_saturated_marks_the_context():
    _, _, _, reduced, _ = run("d_saturated")
    assert lll.marks_error(reduced) and not reduced["skipped"] and not reduced["cleanup_skipped"]


def test_recip_size_mu_from_the_reciprocal():
    # mu = rnd(42573 * 591, 24) = 1, where 42573 / 28341 = 1.502 asks for 2. The 14232 left over needs the
    # 2^-6 R[j][j] term of the tolerance.
    assert lll._recip(28341) == 591 and (42573 * 591 + (1 << 23)) >> 24 == 1
    _, _, _, reduced, _ = run("recip_size")
    assert reduced["r"][1][1] == 28341 and reduced["r"][1][7] == 42573 - 28341
    assert 28341 / 2 + 2 < 14232 <= 28341 / 2 + 28341 / 64 + 2


def test_diagonal_round_swap_is_made():
    # w = invsqrt(20915^2) rounds c w to 16385, which the clamp takes to 2^14.
    w = lll.invsqrt(20915 * 20915)
    assert (20915 * w + (1 << 13)) >> 14 == 16385 and lll.givens(0, 20915) == (0, 16384)
    _, _, real, reduced, _ = run("diagonal_round")
    assert real["r"][0][0] == 32767
    assert reduced["passes"][:3] == [(1, "keep"), (2, "swap"), (1, "swap")]
    assert reduced["rotations"][1] == (1, 0, 16384)
    assert reduced["r"][0][0] == 20915 and reduced["cleanups"] == 0 and not lll.marks_error(reduced)


# BIT LEVEL

def test_cleanups_of_the_cap():
    assert [lll.cleanups_of(cap) for cap in (0, 1, 15, 16, 17, 32, 33, 128, 255)] == [1, 1, 1, 1, 2, 2, 3, 8, 16]


@pytest.mark.parametrize("a, c, expected", [
    (3, 4, (9830, 13107)),  # 0.6 and 0.8, rho2 25 taken as 25600
    (7, 31, (3609, 15982)),  # rho2 1010, just below the limit
    (1, 1, (11585, 11585)),
    (0, 1, (0, 16384)),
    (0, 32, (0, 16384)),  # rho2 1024 is not scaled
])
def test_small_rho2_is_scaled(a, c, expected):
    assert lll.givens(a, c) == expected
    norm = np.hypot(a, c)
    assert abs(expected[0] - 16384 * a / norm) < 0.6 and abs(expected[1] - 16384 * c / norm) < 0.6


def swap_case(d=(0, 0), q=(0, 0)):
    real = real_upper_form([[1000, 3], [0, 4]])
    real["d"][:2] = d
    real["q"][:2, 0] = q
    return real


def test_swap_with_small_rho2():
    # cg = 9830, sg = 13107. The new diagonal is 5 and 800, and mu = 120 then clears R[0][1].
    real = swap_case()
    reduced = lll.reduce(real, 1, 0, 16)
    assert reduced["passes"] == [(1, "swap"), (1, "keep")] and reduced["rotations"] == [(1, 9830, 13107)]
    assert reduced["r"][:2, :2].tolist() == [[5, 0], [0, 800]]
    assert reduced["t"][:2, :2].tolist() == [[0, 1], [1, -120]]
    assert reduced["tinv"][:2, :2].tolist() == [[120, 1], [1, 0]]
    assert not reduced["overflow"] and reduced["end"] == "done"
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 1, 0, 16))


def test_swap_that_saturates_d_is_made():
    # d' = (rnd(22937 * 30000, 14), rnd(3277 * 30000, 14)) = (41999, 6000) before sat.
    real = swap_case(d=(30000, 30000))
    reduced = lll.reduce(real, 1, 0, 16)
    assert reduced["swaps"] == 1 and reduced["d"][:2].tolist() == [32767, 6000]
    assert reduced["d_saturated"] and reduced["overflow"] and not reduced["cap_reached"]
    assert reduced["end"] == "done" and lll.marks_error(reduced)
    assert reduced["r"][:2, :2].tolist() == [[5, 0], [0, 800]]
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 1, 0, 16))


def test_swap_that_keeps_d_in_range():
    reduced = lll.reduce(swap_case(d=(10000, 10000)), 1, 0, 16)
    assert reduced["d"][:2].tolist() == [14000, 2000]
    assert not reduced["d_saturated"] and not reduced["overflow"] and not lll.marks_error(reduced)


def test_saturated_q_sets_nothing():
    reduced = lll.reduce(swap_case(q=(32767, 32767)), 1, 0, 16)
    assert reduced["q"][0][0] == 32767 and reduced["q"][1][0] == 3277 * 32767 + 8192 >> 14
    assert not reduced["overflow"] and not lll.marks_error(reduced)


CLEANUP_UPPER = [[2000, 0, 30000, 0], [0, 2000, 0, 0], [0, 0, 2000, 10000], [0, 0, 0, 2000]]


def test_cleanup_repeats_the_pass():
    # At k = 3, mu = 5 would take R[0][3] to -150000, past 18 bits. The clean-up's group 2 makes that update
    # in 20 bits, group 0 then takes mu 15 and -75, and the repeated pass finds R[2][3] = 0.
    real = real_upper_form(CLEANUP_UPPER)
    reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["passes"] == [(1, "keep"), (2, "keep"), (3, "size_cleanup"), (3, "keep")]
    assert reduced["cleanups"] == 1 and reduced["cleanup_passes"] == [(3, 3)] and reduced["cleanup_skipped"] == []
    assert reduced["end"] == "done" and not reduced["overflow"] and not lll.marks_error(reduced)
    assert reduced["r"][:4, :4].tolist() == (np.eye(4, dtype=int) * 2000).tolist()
    assert reduced["t"][:4, :4].tolist() == [[1, 0, -15, 75], [0, 1, 0, 0], [0, 0, 1, -5], [0, 0, 0, 1]]
    assert reduced["tinv"][:4, :4].tolist() == [[1, 0, 15, 0], [0, 1, 0, 0], [0, 0, 1, 5], [0, 0, 0, 1]]
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


@pytest.mark.parametrize("upper_entry, cleanups", [(26214, 0), (26215, 1)])
def test_loop_word_limit_is_18_bits(upper_entry, cleanups):
    # 5 * 26214 = 131070 fits 18 bits and 5 * 26215 = 131075 does not.
    upper = [list(row) for row in CLEANUP_UPPER]
    upper[0][2] = upper_entry
    reduced = lll.reduce(real_upper_form(upper), 2, 0, 16, final=False)
    assert reduced["cleanups"] == cleanups
    if not cleanups:
        assert reduced["r"][0][3] == -131070


# A basis from a random search over 16-bit upper-triangular codes. At k = 3 its size reduction leaves 18 bits on
# pass 15 and asks for a T entry past 32767 at k = 4 on pass 21, and group 3 of a second clean-up needs one too.
NO_CLEANUP_UPPER = [[165, 10992, 10944, -3172, 30672, 29013], [0, 364, -16898, -26825, -12741, -18723],
                    [0, 0, 24424, -6449, -21658, -28596], [0, 0, 0, 27561, 12836, -3415],
                    [0, 0, 0, 0, 12114, -21542], [0, 0, 0, 0, 0, 2256]]


def test_no_cleanup_left_ends_the_loop():
    real = real_upper_form(NO_CLEANUP_UPPER)
    reduced = lll.reduce(real, 3, 0, 16)
    assert reduced["iterations"] == 21 and reduced["passes"][14] == (3, "size_cleanup")
    assert reduced["passes"][-1] == (4, "size_overflow") and reduced["end"] == "overflow"
    assert reduced["cleanup_passes"] == [(15, 3)] and reduced["cleanup_skipped"] == []
    assert reduced["overflow"] and reduced["swaps"] == 8 and not reduced["cap_reached"]
    assert reduced["skipped"] == [3]
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 16))

    reduced = lll.reduce(real, 3, 0, 17)
    assert reduced["passes"][-1] == (4, "size_cleanup") and reduced["cleanup_passes"] == [(15, 3), (21, 4)]
    assert reduced["end"] == "cleanup" and reduced["cleanup_skipped"] == [3] and lll.marks_error(reduced)
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 3, 0, 17))


@pytest.mark.parametrize("b", [30481, 32766, 32767])
def test_clamp_keeps_the_new_diagonal(b):
    # a = 0 and c = 26396 give w = 10170 and rnd(c w, 14) = 16385, so without the clamp the new R[1][1]
    # would be rnd(16385 b, 14), past b and for the two largest b past 16 bits.
    assert inverse_sqrt(26396 * 26396) == 10170 and (26396 * 10170 + (1 << 13)) >> 14 == 16385
    real = real_upper_form([[b, 0], [0, 26396]])
    reduced = lll.reduce(real, 1, 0, 16)
    assert reduced["passes"] == [(1, "swap"), (1, "keep")] and reduced["rotations"] == [(1, 0, 16384)]
    assert reduced["r"][:2, :2].tolist() == [[26396, 0], [0, b]]
    assert not reduced["overflow"] and reduced["cleanups"] == 0
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 1, 0, 16))


def test_new_diagonal_never_passes_b():
    """Both new diagonal entries of a due swap lie in [0, b], so the 16-bit diagonal limit never refuses one."""
    rng = np.random.default_rng(24)
    checked = 0
    for _ in range(40000):
        b = int(rng.integers(32000, 32768)) if rng.random() < 0.5 else int(rng.integers(1, 32768))
        a = int(rng.integers(-(b // 2) - 2, b // 2 + 3))
        c = int(rng.integers(0, 40)) if rng.random() < 0.3 else int(rng.integers(0, b))
        if 3 * b * b <= 4 * (a * a + c * c) or a == c == 0:
            continue
        cg, sg = lll.givens(a, c)
        upper = (cg * a + sg * c + (1 << 13)) >> 14
        lower = (sg * b + (1 << 13)) >> 14
        assert 0 <= upper <= b and 0 <= lower <= b, (a, b, c)
        checked += 1
    assert checked > 10000


def test_cleanup_with_a_group_not_made_ends_the_loop():
    # k = 1 leaves T[0][1] = -32767, so mu = 2 at k = 2 would take T[0][2] to 65534. Group 1 of the clean-up
    # asks for the same update and group 0 has nothing to do.
    real = real_upper_form([[1, 32767, 0, 0], [0, 1000, 2000, 0], [0, 0, 1000, 0], [0, 0, 0, 1000]])
    reduced = lll.reduce(real, 2, 0, 16)
    assert reduced["passes"] == [(1, "keep"), (2, "size_cleanup")] and reduced["end"] == "cleanup"
    assert reduced["cleanup_skipped"] == [1] and reduced["skipped"] == [1]
    assert reduced["overflow"] and lll.marks_error(reduced)
    agrees(reduced, reference_lll(real["r"], real["q"], real["d"], 2, 0, 16))


def test_degenerate_needs_both_entries_zero():
    # R[1][1] = 0 with R[0][1] = 0 ends DEGENERATE. R[0][1] = 1 gives rho2 = 1, which the swap takes. The swap
    # leaves R[0][0] = 1 above R[0][1] = 1000 and a zero R[1][1], so mu = 1000 clears the pair and the next
    # due swap ends DEGENERATE.
    reduced = lll.reduce(real_upper_form([[1000, 0], [0, 0]]), 1, 0, 16)
    assert reduced["degenerate"] and reduced["end"] == "degenerate" and reduced["swaps"] == 0
    reduced = lll.reduce(real_upper_form([[1000, 1], [0, 0]]), 1, 0, 16)
    assert reduced["swaps"] == 1 and reduced["rotations"][0][1:] == (16384, 0)
    assert reduced["passes"] == [(1, "swap"), (1, "degenerate")] and reduced["t"][1][1] == -1000


def test_error_mark_sources():
    quiet = lll.identity(real_upper_form([[1000]]))
    assert not lll.marks_error(quiet)
    assert lll.marks_error(dict(quiet, skipped=[3]))
    assert lll.marks_error(dict(quiet, cleanup_skipped=[0]))
    assert lll.marks_error(dict(quiet, d_saturated=True))
    assert not lll.marks_error(dict(quiet, overflow=True))
