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
lattice integers z, bounds             S7.0        8 bits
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
* displacement: ``sat(rnd(v, 6), 16)`` of every ``D_i`` part, S7.8, as the real vector ``d`` of 16;
* reciprocals: ``recip_i = recip(R_ii out, 10, 14, 24)``. A zero diagonal saturates.

Context store
-------------

The store derives the tree fields from the array outputs when it writes a context:

* ``nr[i][l] = sat(rnd(Rreal[i][l] * recip_(i/2), 13), 16)`` for ``i < l`` (S4.11), where ``Rreal`` is the real ``R`` of S5.10 codes and ``i/2`` is integer division;
* ``r2[l] = usat(rnd(Rd_(l/2)^2, 12), 16)`` (U8.8), where ``Rd`` is the diagonal code;
* the bounds are ``Omega'`` of the job's modulation for every level.

Rotation
--------

For an RE with ports ``P`` and modulation ``g = G_MOD``:

1. ``acc_r = sum over k < P of Q1H[r][k] * y_k`` for each complex row ``r``, exact (fraction 25).
2. ``t = rnd(acc * g, 30)`` on each part, giving fraction 8.
3. ``yhat[i] = sat(t_i + (d[i] >> 1), 16)`` for the real dimension ``i``.
4. ``c[i] = sat(rnd(yhat[i] * recip_(i/2), 14), 16)``, the initial centers (S7.8).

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

1. ``v_i = 2 z_i - 1`` for ``i < 2L``, clamped to ``[-(sqrt(M)-1), sqrt(M)-1]``.
2. The corrected metric is ``m' = metric - ((sigma2 * S) >> 10)`` with ``S`` the sum of ``(2 z_i - 1)^2`` over ``i < 2L`` before clamping. It removes the regularization term ``sigma^2 |s|^2`` that the extended channel adds to every metric.
3. Bits come from the per-dimension Gray labels below. Real dimension ``2k`` carries bits ``b0, b2, ..`` and ``2k+1`` carries ``b1, b3, ..`` of sorted layer ``k``.
4. For each bit, ``min0`` and ``min1`` are the smallest ``m'`` over the candidates with that bit 0 or 1.
5. The scale is ``SC = usat((inv_s2 * FOUR_A2) >> 14, 32)``, U16.16 and four times ``4a^2/sigma^2``.
6. With both minima present, ``LLR = sat(rnd((min1 - min0) * SC, 22), 8)`` further limited to ``[-127, 127]``. When no candidate has bit value 1, LLR is ``+127``, and when none has value 0, ``-127``.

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
