Numerics
========

This note fixes every number format, rounding, saturation and tie-break of the detector. The RTL and the bit-true model both follow it, and they must agree bit for bit. Where a step is not listed, values are exact integers of sufficient width.

Conventions
-----------

* ``S<i>.<f>`` is a two's-complement word with ``i`` integer bits besides the sign and ``f`` fractional bits. ``U<i>.<f>`` is unsigned. A value is its integer code divided by ``2^f``.
* ``x >> n`` on a signed integer is an arithmetic shift, that is floor division by ``2^n``.
* ``rnd(x, n)`` is ``(x + 2^(n-1)) >> n``, round half up. ``rnd(x, 0)`` is ``x``.
* ``sat(x, W)`` clamps a signed integer to ``[-2^(W-1), 2^(W-1)-1]``. ``usat(x, W)`` clamps to ``[0, 2^W-1]``.
* Complex words on the streams and inside the store are 32 bits, I in ``[15:0]`` and Q in ``[31:16]``.
* A real vector of a complex layer vector interleaves the parts: real dimension ``2l`` is I of layer ``l`` and ``2l+1`` is Q. For a complex upper-triangular ``R`` with real diagonal, the real ``R`` has, for ``a <= b``, ``R[2a][2b] = Re r_ab``, ``R[2a][2b+1] = -Im r_ab``, ``R[2a+1][2b] = Im r_ab`` and ``R[2a+1][2b+1] = Re r_ab``. It is upper triangular.

Formats
-------

=====================================  ==========  ====================================
Quantity                               Format      Where
=====================================  ==========  ====================================
H entries, y samples                   S4.11       s_ch, s_re
noise variance sigma^2                 U2.14       s_ch header beat
sigma                                  U1.14       channel ingress
1/sigma^2                              U14.10      24 bits, channel ingress
QR array state                         S13.14      28 bits
R entries out of the array             S5.10       context store
Q1^H entries                           S1.14       context store
displacement                           S7.8        context store
1/R_ii                                 U10.14      24 bits, context store
normalized column R_il / R_ii          S4.11       context store, tree stages
R_ll^2                                 U8.8        context store, tree stages
y-hat and SIC centers                  S7.8        rotation, tree stages
T and T^-1 entries                     S15.0       16 bits, within [-32767, 32767]
lattice integers z, bounds             S7.0        8 bits, within [-127, 127]
partial metric                         U18.6       24 bits
LLR scale                              U16.16      32 bits
LLR                                    S7.0        8 bits, in quarters of a nat
=====================================  ==========  ====================================

The constellation scale ``a`` is ``1/sqrt(2)``, ``1/sqrt(10)``, ``1/sqrt(42)`` and ``1/sqrt(170)`` for QPSK, 16-, 64- and 256-QAM. Two constants per modulation are used.

==========  =================  =====================
Modulation  G_MOD (U3.13)      FOUR_A2 (U2.22)
==========  =================  =====================
QPSK        5793               8388608
16-QAM      12953              1677722
64-QAM      26545              399458
256-QAM     53405              98690
==========  =================  =====================

``G_MOD`` is ``rnd`` of ``2^13 / (2a)`` and ``FOUR_A2`` is ``rnd`` of ``2^22 * 4 a^2``.

The shifted constellation per real dimension is ``Omega' = [zmin, zmax]`` with ``(0, 1)``, ``(-1, 2)``, ``(-3, 4)`` and ``(-7, 8)``. A lattice integer ``z`` stands for the amplitude level ``v = 2z - 1``, and the transmitted real part is ``a v``.

Shared arithmetic
-----------------

Reciprocal by Newton-Raphson
    ``recip(v, FI, FO, WO)`` returns ``1/(v / 2^FI)`` with ``FO`` fractional bits in ``WO`` bits.

    1. If ``v = 0`` the result is ``2^WO - 1``.
    2. ``p`` is the index of the leading one of ``v``. ``m = v >> (p - 15)`` if ``p >= 15``, else ``m = v << (15 - p)``. So ``2^15 <= m < 2^16``.
    3. ``idx = (m >> 9) & 63`` and the seed is ``x0 = (2^23 + (129 + 2 idx) / 2) / (129 + 2 idx)`` with integer division, which is ``2^31 / m`` rounded at the middle of the seed interval. This is a 64-entry constant table.
    4. Two iterations, each ``e = (m * x) >> 15``, ``t = 2^17 - e``, ``x = usat((x * t) >> 16, 17)``. ``t`` is never negative for these seeds.
    5. ``sh = FI + FO - p - 16``. The result is ``usat(x << sh, WO)`` for ``sh >= 0``, else ``usat(x >> -sh, WO)``.

Integer square root
    ``isqrt(v)`` is the largest integer whose square does not exceed ``v``. It is computed by digit recurrence, one result bit per pipeline step.

CORDIC
    A CORDIC operation works on a pair ``(x, y)`` of S13.14 words through 16 iterations ``i = 0 .. 15``:

    * ``x' = x - d_i (y >> i)`` and ``y' = y + d_i (x >> i)``.
    * In vectoring mode ``d_i = +1`` if ``y < 0`` else ``-1``. Note that ``y = 0`` gives ``d_i = -1``.
    * In rotation mode ``d_i`` is taken from a vectoring operation.

    After the iterations each output is compensated for the gain, ``comp(u) = rnd(u * 39797, 16)``, where ``39797 = rnd(2^16 / G16)`` and ``G16 = prod(sqrt(1 + 2^(-2i)))`` over the 16 iterations. A complex vectoring operation first negates both parts when ``x < 0`` and records that flag, and a rotation driven by it negates its input first in the same way. Inputs stay within ``2^8`` in magnitude, so the 28-bit words never overflow.

Channel ingress
---------------

For a matrix with ``P`` ports and ``L`` layers, only ``h[k][j]`` with ``k < P`` and ``j < L`` are read. The rest of the 16 x 8 array is taken as zero.

1. Column norms ``n_j = sum over k < P of (Re h_kj)^2 + (Im h_kj)^2`` for ``j < L``, exact.
2. Sorting is stable and ascending by ``n_j``, so ties keep the lower layer first. ``perm[k]`` is the original layer at sorted position ``k`` for ``k < L``, and ``perm[k] = k`` for ``k >= L``. Columns ``k >= L`` of the sorted matrix are zero.
3. ``sigma = isqrt(sigma2 * 2^14)`` in U1.14, and ``inv_s2 = recip(sigma2, 14, 10, 24)``. A zero ``sigma2`` gives ``sigma = 0`` and the saturated ``inv_s2``.

QR decomposition
----------------

The array keeps, in S13.14, a real diagonal ``R_ii``, complex ``R_ij`` for ``i < j``, a complex ``8 x 16`` block ``Qs`` and a complex 8-vector ``D``. At the start ``R_ii = sigma`` for every ``i`` (with ``sigma`` of U1.14 taken as S13.14 directly), ``R_ij = 0``, ``Qs = 0``, and ``D_i = sigma (1 + j)`` for ``i < L`` and 0 otherwise. These are the values the eight extension rows ``sigma I`` would have left.

Rows ``k = 0 .. P-1`` of the sorted matrix enter in order. Row ``k`` is the 25-entry complex vector ``x``:

* ``x_j = h_s[k][j] << 3`` for ``j = 0 .. 7``;
* ``x_(8+m) = 2^14`` for ``m = k`` and 0 for the other ``m = 0 .. 15``;
* ``x_24 = (sum over j < L of (Re h - Im h) + j (Re h + Im h)) << 3`` with ``h = h_s[k][j]``.

Then for ``i = 0 .. 7`` in order, the boundary cell of row ``i`` and its internal cells act on the current ``x``:

1. Complex vectoring of ``x_i``: negate when ``Re x_i < 0``, run 16 vectoring iterations on ``(Re, Im)``, and ``xm = comp(x_16)``. This gives flag ``n1`` and directions ``d1``.
2. Vectoring of ``(R_ii, xm)``: 16 iterations, then ``R_ii = comp(x_16)``. This gives directions ``d2``.
3. For every column ``j`` of ``i+1 .. 7`` (state ``R_ij``), of the 16 ``Qs`` columns (state ``Qs[i][m]``) and of ``D`` (state ``D_i``), with state ``s`` and input ``x_j``:

   * ``x'`` is ``x_j`` negated when ``n1``, rotated by ``d1``, and both parts compensated;
   * ``(Re s, Re x')`` and ``(Im s, Im x')`` are each rotated by ``d2`` and compensated, giving ``(Re s, Re x_j)`` and ``(Im s, Im x_j)``.

The cells of row ``i`` for columns ``j < i`` do nothing. All eight rows are processed for every ``L``, and padded rows ``i >= L`` never affect rows below ``L``.

The outputs are:

* ``R`` out: ``sat(rnd(v, 4), 16)`` of every ``R_ij`` part, S5.10;
* ``Q1^H`` out: ``sat(v, 16)`` of every ``Qs`` part, S1.14 (the same scale);
* displacement: ``sat(rnd(v, 6), 16)`` of every ``D_i`` part, S7.8, as the real vector ``d`` of 16.

The array hands its outputs on in real form, which is the form of every later step:

* ``Rr``, the 16 x 16 real ``R`` of the S5.10 codes by the interleaving rule of the conventions, where ``-Im r_ab`` is ``sat(-Im r_ab, 16)``;
* ``Qr``, 16 real rows of 32 entries with ``Qr[2a][2k] = Re q_ak``, ``Qr[2a][2k+1] = sat(-Im q_ak, 16)``, ``Qr[2a+1][2k] = Im q_ak`` and ``Qr[2a+1][2k+1] = Re q_ak``, where ``q_ak`` is entry ``(a, k)`` of ``Q1^H``. Entry ``2k`` of a row multiplies ``Re y_k`` and entry ``2k+1`` multiplies ``Im y_k``;
* ``d``, the displacement;
* ``recip_i = recip(Rr[i][i], 10, 14, 24)`` for the 16 real levels. A zero diagonal saturates.

Without lattice reduction these go to the context store as they are, with ``T = I``.

Lattice reduction
-----------------

The reduction works on the leading ``n = 2L`` real dimensions of ``Rr``, ``Qr`` and ``d``. Dimensions ``n .. 15`` are never touched, and ``T`` and ``T^-1`` are the identity there. The state is ``R`` (S5.10 codes), ``Q`` (S1.14, 16 bits), ``d`` (S7.8, 16 bits), the integer matrices ``T`` and ``Tinv`` (S15.0, every entry in ``[-32767, 32767]``), and ``recip_i``, which is always ``recip(R[i][i], 10, 14, 24)`` of the current diagonal. The loop holds every ``R`` entry in 18 bits (``[-131072, 131071]``) and the diagonal in 16 bits. At the start ``R = Rr``, ``Q = Qr``, ``T = Tinv = I``. All products and sums below are exact integers until the stated rounding.

The loop is the LLL loop that size reduces column ``k`` only by column ``k-1``. The size reductions by the lower columns do not change the Gram-Schmidt diagonal or any swap decision, so they are left to the final size reduction. The entries above row ``k-1`` can then grow with the swaps. When an update would take a word out of its range, the loop first size reduces every column (a clean-up) and then repeats the pass, so that the growth of these entries does not end the reduction short of its conditions. The limits of the formats that remain are listed below.

Size reduction of column ``k`` by column ``j`` (``j < k``)
    1. ``mu = 0`` when ``R[j][j] = 0``, else ``mu = rnd(R[j][k] * recip_j, 24)``. A zero ``R[j][j]`` with a nonzero ``R[j][k]`` sets DEGENERATE, because column ``k`` then cannot be size reduced.
    2. Nothing changes when ``mu = 0``.
    3. The update is ``R[i][k] -= mu R[i][j]`` for ``i <= j``, ``T[i][k] -= mu T[i][j]`` for every ``i``, and ``Tinv[j][m] += mu Tinv[k][m]`` for every ``m``.
    4. The update overflows when ``|mu| > 32767``, when a new ``R`` entry leaves 18 bits, or when a new ``T`` or ``Tinv`` entry leaves ``[-32767, 32767]``. An update that overflows is not made.

Swap of columns ``k-1`` and ``k``
    With ``a = R[k-1][k]``, ``c = R[k][k]`` and ``b = R[k-1][k-1]``:

    1. ``rho2 = a^2 + c^2`` (fraction 20). When ``rho2 < 2^10``, ``a`` and ``c`` are taken times ``2^5`` and ``rho2`` times ``2^10`` in steps 2 and 3, so the inverse square root always sees at least ``2^10``.
    2. ``w = invsqrt(rho2)``, U5.18 in 24 bits.
    3. ``cg = rnd(a * w, 14)`` and ``sg = rnd(c * w, 14)``, S1.14, each clamped to ``[-2^14, 2^14]``. The clamp keeps a diagonal at the top of S5.10 from rounding past it in step 5.
    4. Columns ``k-1`` and ``k`` of ``R`` and of ``T`` are exchanged, and rows ``k-1`` and ``k`` of ``Tinv``.
    5. Rows ``k-1`` and ``k`` are rotated. For every pair ``(x, y)`` of row ``k-1`` and row ``k`` entries in the same column, ``x' = rnd(cg x + sg y, 14)`` and ``y' = rnd(sg x - cg y, 14)``. This applies to the ``R`` columns ``k-1 .. n-1`` and, with ``sat(..., 16)`` on both results, to all 32 columns of ``Q`` and to ``d`` (``x = d[k-1]``, ``y = d[k]``).
    6. ``R[k][k-1]`` is set to 0.
    7. ``recip_(k-1)`` and ``recip_k`` are recomputed from the new diagonal.

    The rotation is a reflection, so the new ``R[k][k]`` is ``sg b`` rounded and not negative, and the two new diagonal entries are at most ``b``. A swap overflows when a rotated ``R`` entry leaves 18 bits or a new diagonal entry leaves 16 bits, which the clamp of step 3 leaves to rotated entries above the diagonal. Such a swap is not made. The original ``a`` and ``c`` lie within 16 bits, because ``R[k-1][k]`` has just been size reduced by a nonzero ``b`` (a swap is never due when ``b = 0``).

    A swap whose rotation saturates ``d`` is made. It sets OVERFLOW, and the context is marked in error (see Status), because its displacement is no longer that of the basis.

Inverse square root ``invsqrt(v)``, for ``2^10 <= v < 2^32``
    A shift-and-add normalization of the CORDIC family.

    1. ``p`` is the index of the leading one of ``v``. ``s = 31 - p``, less 1 when odd, so ``s`` is even and ``m = v << s`` lies in ``[2^30, 2^32)``.
    2. ``x = m`` and ``y = 2^22``. For ``i = 1 .. 20`` in order: ``t = x + (x >> (i-1)) + (x >> 2i)``; when ``t < 2^32``, ``x = t`` and ``y = y + (y >> i)``.
    3. The result is ``usat(rnd(y, 10 - s/2), 24)``.

    ``y`` approaches ``2^22 / sqrt(m / 2^32)``, so the result is ``2^18 / sqrt(v / 2^20)``.

Clean-up
    The groups ``j = n-2`` down to 0 of the final size reduction (below), with its ranges. A context has ``max(1, ceil(C / 16))`` clean-ups, where ``C`` is its swap cap, so one at the default cap. A clean-up in which a group is not made ends the loop with status OVERFLOW.

The loop
    ``k = 1`` and ``swaps = 0``. While ``k < n``:

    1. Size reduction of column ``k`` by column ``k-1``. If it overflows, the loop runs a clean-up and repeats this pass, or ends with status OVERFLOW when the context has no clean-up left.
    2. The Lovasz test with ``delta = 3/4``: a swap is due when ``3 R[k-1][k-1]^2 > 4 (R[k-1][k]^2 + R[k][k]^2)``, in exact integers.
    3. No swap due: ``k = k + 1``.
    4. Swap due and ``swaps`` equal to the job's cap: the loop ends with status CAP.
    5. Swap due and ``R[k-1][k] = R[k][k] = 0``: the loop ends with status DEGENERATE, and the swap is not made, because column ``k`` has no component left. This needs ``R[k-1][k-1] > 0`` with a zero ``R[k][k]``, which only a singular basis has.
    6. Swap due and its rotation overflows: as in step 1, the loop runs a clean-up and repeats this pass, or ends with status OVERFLOW when the context has no clean-up left. The swap is not made.
    7. Otherwise the swap is made, ``swaps = swaps + 1`` and ``k = max(k - 1, 1)``.

    With a cap of ``C`` the loop runs at most ``n - 1 + 2C + 1`` passes besides the passes that a clean-up repeats.

Final size reduction
    After the loop, whatever its status, the columns are size reduced in groups ``j = n-2`` down to 0. From the start of the final size reduction to its end, the entries of ``R`` above the diagonal are held in 20 bits (``[-524288, 524287]``), because a group can push the rows above its own out of 18 bits and the groups below bring them back. Group ``j`` computes ``mu_k`` for every ``k`` of ``j+1 .. n-1`` from the ``R`` it starts with, then makes all of its updates: ``R[i][k] -= mu_k R[i][j]`` for ``i <= j``, ``T[i][k] -= mu_k T[i][j]``, and ``Tinv[j][m] += sum over k of mu_k Tinv[k][m]``. Column ``j`` and rows ``k > j`` of ``Tinv`` are not changed by their own group, so the group's result does not depend on the order of its updates. As in the loop, a zero ``R[j][j]`` makes every ``mu_k`` of the group 0 and sets DEGENERATE when some ``R[j][k]`` is not 0.

    A group overflows when some ``|mu_k| > 32767``, when a new ``R`` entry of a row ``i < j`` leaves 20 bits, when an entry of row ``j`` after the group leaves ``[-32768, 32767]``, or when a new ``T`` or ``Tinv`` entry leaves ``[-32767, 32767]``. Such a group is not made and sets OVERFLOW (in addition to a status from the loop), and the lower groups still run. Row ``j`` of a group with a nonzero ``R[j][j]`` always fits 16 bits once the group is made, so its check fires only for a zero diagonal. A group that is not made leaves row ``j`` as the groups above left it, and no later group changes that row, so the context is not size reduced and an entry of that row can stay outside ``[-32768, 32767]``. When the final size reduction ends, every ``R`` entry is given as its low 16 bits, which is its value whenever every group was made. A clean-up leaves every word as its low 18 bits, which is its value whenever every group was made, and the loop, or after a dropped group the final size reduction, goes on from these words.

Status
    ``swaps`` (8 bits) and the flags CAP, OVERFLOW and DEGENERATE. Each flag is counted in ``CNT_LLL_CAP`` (CAP only) and sets its ``ERROR`` bit when the context is written. A context with a group that was not made, in a clean-up or in the final size reduction, or with a saturated ``d`` is marked in error as if its matrix had a framing error, so every RE detected on it leaves with ``tuser[8]`` set. An OVERFLOW of the loop alone marks nothing, because the loop never leaves ``R`` outside its words.

Outputs
    ``R``, ``Q``, ``d``, ``recip``, ``T``, ``Tinv`` and the status. ``T Tinv = I`` holds exactly and ``det T = +-1`` after every step, because every update is an exact elementary integer operation applied to both, and an update that would take either past its word is not made.

Widths of the transform
    We hold ``T`` in 16 bits because of a bound on a size-reduced basis. The reduction gives ``R = G Rr T`` with ``G`` a product of rotations, so ``|T[i][j]| <= ||row i of Rr^-1|| ||column j of R||``. No diagonal of ``R`` grows past the largest diagonal of ``Rr``, which is at most 32767 codes, and size reduction keeps every entry above the diagonal within ``R[j][j]/2 + R[j][j]/64 + 2``. A column of 16 dimensions therefore has a norm of at most about 73,200 codes. Every row of ``Rr^-1`` has a norm of at most ``1/sigma_min(Rr)``. The extended channel at ``sigma^2`` code ``c >= 1`` has a smallest singular value of at least ``sigma = 8 sqrt(c)`` codes, and the rounding of the QR moves ``sigma_min(Rr)`` a little below it. We measured ``sigma_min(Rr)`` down to 0.92 of ``8 sqrt(c)`` on near-full-scale channels, which gives ``|T| <= 73,200 / (0.92 * 8)``, about 9,950, at every ``sigma^2`` above 0. A basis that is not singular by the test below has rows of ``Rr^-1`` within 1/4 at any ``sigma^2``, which gives ``|T| <= 18,300``. Both lie within 32,767.

    ``mu`` is held in the width of ``T``. A multiplier beyond 16 bits does not always take ``T`` out of its range, because column ``k`` of ``T`` can cancel most of ``mu`` times column ``j``, but the reduction treats such a multiplier as an overflow.

    No bound of this kind keeps ``Tinv`` within 16 bits, because the rows of the inverse of a reduced ``R`` can grow like ``(3/2)^n`` over 16 dimensions. ``Tinv`` must stay the exact inverse of ``T``, so an update that would take it past 16 bits is an overflow like one of ``T``.

Limits of the formats
    A few bases still need more than the words above. Such a context ends with OVERFLOW and can break a condition, and it is marked in error when a group was not made:

    * an ``R`` entry that a clean-up or a final group would take past 20 bits, or a word of the loop past 18 bits when no clean-up is left;
    * a ``T`` or ``Tinv`` entry, or a multiplier, that an intermediate step of the loop, a clean-up or the final size reduction would take past 16 bits, although the finished basis needs far less.

    At caps of 16 and 255, ``make lll-survey`` reaches neither limit in 20,000 channels of each of its 8 x 8, wide, uniform-entry, near-full-scale, equal-column and correlated populations (seed 1). The 20-bit limit on ``R`` is reached at a cap of 16 by one context of ``lll_swap_saturates``, a DFT-like channel of 4 layers on 16 ports at ``sigma^2`` code 16, and at a cap of 255 by 11 of the 2,400 random channels of the model's long tests, each a Rayleigh channel times a unimodular matrix whose clean-up drops a group.

    Products of a channel with a unimodular matrix of large entries reach the limits more often. The survey's unimodular population breaks a condition in 109 of 20,000 channels at a cap of 16 and in 1,155 at a cap of 255, nearly all at the 20-bit limit and 6 at a ``T`` entry of a clean-up or a final group. No population takes ``Tinv`` past 16 bits. Singular bases reach the 20-bit limit as well (43 of 20,000 with two equal columns at ``sigma^2 = 0`` and a cap of 16), and their OVERFLOW excuses both conditions.

Tolerances that verification uses
    Against double precision on the same ``H``, ``sigma^2`` and permutation, with ``Rf``, ``Qf`` the double-precision QR of the extended sorted channel:

    * ``R`` is upper triangular with ``R[i][i] >= 0`` exactly;
    * size: ``|R[j][k]| <= R[j][j] / 2 + 2^-6 R[j][j] + 2`` LSB for ``j < k < n``, unless the basis is singular and its context ends with DEGENERATE or OVERFLOW, or CAP is set and a group was not made. The ``2^-6`` term allows for the precision of the reciprocal (below);
    * Lovasz: ``3 R[k-1][k-1]^2 <= 4 (R[k-1][k]^2 + R[k][k]^2) + 2^-6 R[k-1][k-1]^2 + 2^8`` (codes squared) for ``1 <= k < n``, unless CAP is set, or the basis is singular and its context ends with DEGENERATE or OVERFLOW;
    * ``|R - Q^T Hbar T|`` below ``2^-5 (1 + max |R|) c_k`` entry by entry in column ``k``, where ``c_k`` is the sum of ``|T[j][k]|`` over ``j`` (the QR's own error is carried through ``T``), with ``Q^T Hbar`` formed in double precision from the model's ``Q`` and the extended sorted channel scaled as the array sees it, unless OVERFLOW, and only for channels whose QR outputs do not saturate (a column norm above about 32 saturates ``R`` before the reduction).

    The reciprocal of a diagonal near the top of S5.10 is only good to about ``2^-9``, so ``mu`` can round to the integer beside the nearest one. Two states show what this allows, although no channel of ``make lll-survey`` has reached them: a group that starts from an entry about 15.5 times such a diagonal leaves it above the size tolerance, and a final group can turn a reduced ``R[k-1][k]`` just above ``b/2`` into the value just below ``-b/2``, which breaks the Lovasz tolerance at ``k`` when the loop's test there was close.

    A final group that starts from an entry far above its diagonal can round ``mu`` the same way with any diagonal. One basis of ``make lll-survey`` reached this, with two equal columns at ``sigma^2 = 0`` and a cap of 16. A final group took ``R[7][12]`` to 223.5 times ``R[7][7] = 1960``, the next one rounded ``mu`` to -223 where -224 is nearest, and the entry ended 5 codes above the size tolerance. The basis is singular, but its context ends with CAP alone and is not marked, so nothing excuses the break.

    The final size reduction runs whatever the loop's status. Under CAP the basis need not be Lovasz reduced, and size reducing it can ask for a ``T`` or ``Tinv`` entry past 16 bits, so CAP excuses the Lovasz condition and, when a group was not made, the size condition.

    A basis counts as singular when some diagonal entry of the reduction's input ``Rr`` in the leading ``n`` dimensions is 0, or when some row of ``Rr^-1`` has a Euclidean norm above 1/4. ``Rr^-1`` is the ``n x n`` inverse of the S5.10 codes, taken by back substitution in double precision. The test depends on ``Rr`` alone. At a ``sigma^2`` code ``c >= 1`` the rows of ``Rr^-1`` have norms of at most about ``1/(8 sqrt(c))``, a little more for the rounding of the QR (above), so only ``sigma^2 = 0`` or an ``R`` given directly to the reduction can reach it. The QR rounds the diagonal of a dependent column to a few LSB rather than to 0, and such a basis fails the row test.

    A singular basis excuses both conditions only when its context ends with DEGENERATE or OVERFLOW. A singular basis that ends with neither must meet both. CAP excuses as above, and nothing else excuses a condition. DEGENERATE marks a zero diagonal or a due swap with ``R[k-1][k] = R[k][k] = 0``.

Bounds
------

With the reduction, for each level ``l < n`` and the job's ``Omega' = [wmin, wmax]``:

* ``zmin_l = sum over j < n of (Tinv[l][j] > 0 ? Tinv[l][j] wmin : Tinv[l][j] wmax)``;
* ``zmax_l = sum over j < n of (Tinv[l][j] > 0 ? Tinv[l][j] wmax : Tinv[l][j] wmin)``.

The sums are exact in 23 bits. Each bound is then clamped to ``[-127, 127]``, the range of the lattice integers of the search, so ``zmin_l = max(zmin_l, -127)`` and ``zmax_l = min(zmax_l, 127)``. Levels ``l >= n`` take ``Omega'``. Without the reduction every level takes ``Omega'``.

The search cannot reach a transmitted point whose lattice integer at some level lies beyond the clamp. At a cap of 16 we see it only at 256-QAM. Over 20,000 random channels of each shape from 10 to 35 dB, a bound passes the clamp in 19 channels with 8 layers and 8 ports, 4 with 4 layers and 4 ports and none with 8 layers and 16 ports, and the point lies outside in 28 of 20 million REs drawn on the 4-layer channels and in none drawn on the others. A clamp of 255 leaves the BER of 8 layers and 8 ports at K = 8 unchanged from 24 to 32 dB (``make bound-clamp``).

Context store
-------------

The store derives the tree fields from the final ``R`` and reciprocals when it writes a context:

* ``nr[i][l] = sat(rnd(R[i][l] * recip_i, 13), 16)`` for ``i < l`` (S4.11);
* ``r2[l] = usat(rnd(R[l][l]^2, 12), 16)`` (U8.8);
* the bounds of the section above.

Rotation
--------

For an RE with ports ``P`` and modulation ``g = G_MOD``, and ``u`` the real vector of 32 with ``u[2k] = Re y_k`` and ``u[2k+1] = Im y_k`` for ``k < P`` and 0 otherwise:

1. ``acc_r = sum over m of Q[r][m] * u[m]`` for each real row ``r``, exact (fraction 25).
2. ``t_r = rnd(acc_r * g, 30)``, giving fraction 8.
3. ``yhat[r] = sat(t_r + (d[r] >> 1), 16)``.
4. ``c[r] = sat(rnd(yhat[r] * recip_r, 14), 16)``, the initial centers (S7.8).

Without the reduction these are the sums of the complex rows of ``Q1^H``, exactly.

Tree search
-----------

The search runs over real levels ``l = 2L-1`` down to 0. Levels ``2L .. 15`` take the single root path with ``z = 0`` and metric 0. A path carries its metric, its integers ``z`` for the levels already fixed, and centers for the levels still to come.

Children of a path at level ``l`` are the integers ``z`` of ``[zmin_l, zmax_l]`` in enumeration order: ascending ``|c_l - z|``, and on equal distance the larger ``z`` first. The first child is therefore ``clamp(rnd(c_l, 8), zmin, zmax)``, and the order does not depend on the arithmetic below. At most ``K`` children of a parent are enumerated.

A child's metric:

1. ``e = c_l - (z << 8)``, exact.
2. ``q = usat((e * e) >> 8, 24)``.
3. ``inc = usat((r2_l * q) >> 10, 24)``.
4. ``metric = usat(parent metric + inc, 24)``.

The metric is non-decreasing along the enumeration order.

Fixing ``z_l`` updates the centers of the levels below, ``c_i = sat(c_i - rnd(nr[i][l] * z_l, 3), 16)`` for every ``i < l``.

Selection keeps, at every level, the ``K`` children of smallest metric among all children of all parents. Equal metrics are ordered by the lower parent rank, then by enumeration order. The survivors leave in that order, and their position is their rank at the next level. When fewer than ``K`` children exist, the list is shorter and the rest are invalid. The root path has rank 0.

LLR
---

For each valid candidate of an RE with ``L`` layers and modulation of ``Qm`` bits:

1. The back-transform ``x_i = sum over j < 2L of T[i][j] z_j`` for ``i < 2L``, exact (27 bits hold it). Without the reduction ``x = z``.
2. ``e_i = sat(2 x_i - 1, 9)``, and ``v_i`` is ``e_i`` clamped to ``[-(sqrt(M)-1), sqrt(M)-1]``.
3. The corrected metric is ``m' = metric - ((sigma2 * S) >> 10)`` with ``S`` the sum of ``e_i^2`` over ``i < 2L``. It removes the regularization term ``sigma^2 |s|^2`` that the extended channel adds to every metric.
4. Bits come from the labels of ``v_i`` below. Real dimension ``2k`` carries bits ``b0, b2, ..`` and ``2k+1`` carries ``b1, b3, ..`` of sorted layer ``k``.
5. For each bit, ``min0`` and ``min1`` are the smallest ``m'`` over the candidates with that bit 0 or 1.
6. The scale is ``SC = usat((inv_s2 * FOUR_A2) >> 14, 32)``, U16.16 and four times ``4a^2/sigma^2``.
7. With both minima present, ``LLR = sat(rnd((min1 - min0) * SC, 22), 8)`` further limited to ``[-127, 127]``. When no candidate has bit value 1, LLR is ``+127``, and when none has value 0, ``-127``.

A positive LLR favours bit 0. An erased RE gives LLR 0 for every bit.

Per-dimension labels, with bits ``b0 b2 b4 b6`` on I (likewise ``b1 b3 b5 b7`` on Q), for ``v`` from the most negative level up:

==========  ==============================================================================
Modulation  labels
==========  ==============================================================================
QPSK        -1: 1, +1: 0
16-QAM      -3: 11, -1: 10, +1: 00, +3: 01
64-QAM      -7: 111, -5: 110, -3: 100, -1: 101, +1: 001, +3: 000, +5: 010, +7: 011
256-QAM     -15: 1111, -13: 1110, -11: 1100, -9: 1101, -7: 1001, -5: 1000, -3: 1010,
            -1: 1011, +1: 0011, +3: 0010, +5: 0000, +7: 0001, +9: 0101, +11: 0100,
            +13: 0110, +15: 0111
==========  ==============================================================================

These are the labels of the NR symbol mapper (TS 38.211, section 5.1), where each dimension is ``(1-2b0)(2^(m-1) - (1-2b2)(2^(m-2) - ...))`` with ``m`` bits.

Candidate window
----------------

A store job writes, for each of its REs, one window entry at ``(window base + RE index) mod 2048``:

* for each of the ``K`` candidate positions in list order: a valid flag, the bits of every sorted layer (``L * Qm`` bits, as in LLR step 4), and ``D = usat(m' - m'_best, 24)``, where ``m'_best`` is the smallest ``m'`` of the RE's valid candidates;
* the LLR scale ``SC`` of the RE, the permutation, ``L``, the modulation and ``K``;
* the erasure mark, set for an RE that the store job output as an erasure. Such an entry carries no list;
* the error mark, set for an RE whose LLRs left with ``tuser[8]`` because its context was marked in error (see Lattice reduction, Status).

Each entry also has a valid bit. ``rst_n`` and a soft reset clear every valid bit, and a store write sets it.

The store job's own LLRs are computed as for a detect job.

Rescoring
---------

A rescore job reads the entries ``(window base + n) mod 2048`` for its REs ``n`` in order, and for each the a priori LLRs ``A`` (8-bit, signed, quarters of a nat, positive favouring 0) from s_apr in NR layer order. ``A`` of sorted layer ``k`` is taken from NR layer ``perm[k]`` of the entry. It computes the extrinsic list LLR of the reference on the fixed-point design of iterative LR-aided K-best detection (section 2.3), with our sign convention:

1. For each valid candidate ``c`` and bit ``i``, ``s_ci = +1`` when the bit is 0 and ``-1`` when it is 1, and ``P_c = min(D_c * SC, 2^40)``.
2. ``Y_c = sum over every bit j of the RE of s_cj A_j``, exact.
3. The score of candidate ``c`` for bit ``i`` is ``G_ci = 2^21 (Y_c - s_ci A_i) - P_c``, the candidate's metric and the a priori term of every other bit.
4. ``max0_i`` and ``max1_i`` are the largest ``G_ci`` over the valid candidates with bit ``i`` 0 or 1.
5. With both present, ``LLR = sat(rnd(max0_i - max1_i, 22), 8)`` limited to ``[-127, 127]``. When no candidate has bit value 1, LLR is ``+127``, and when none has value 0, ``-127``.

With every ``A`` zero, steps 1 to 5 give exactly the LLRs of the store job, clamps included, because ``max0 - max1`` is then ``(min1 - min0) SC``. The cut at ``2^40`` does not change a result, because a candidate cut there scores below the best candidate by more than ``2^38``, far beyond the clamp. An entry that is not valid, carries the erasure mark, or was written with another layer count or modulation than the rescore job's descriptor gives LLR 0 for every bit and sets ``tuser[8]`` on the RE's beats. An entry with the error mark is rescored and also sets ``tuser[8]``. The rescored LLRs leave in NR layer order with the entry's permutation, packed as for a detect job of the descriptor's ``L`` and modulation. ``K`` comes from the entry.
