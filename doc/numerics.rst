Numerics
========

Velletri-MUD computes in integers from the memory formats to the LLR
bytes, and the reference model in ``dv/model`` reproduces every bit of
it. This chapter gives each format, rounding and saturation that you need
to build a unit or predict its output. The channel block is first scaled
to a common exponent, the array works on 16-bit operands with exact
sums, the solver works on 29-bit words with one exponent per item, and
each array result is brought back to 16 bits by one rounding shift.

Notation
--------

All quantities are integers. Real values are given as the integer times a
power of two.

================== ==============================================================
Notation           Meaning
================== ==============================================================
``rnd(v, k)``      ``floor(v / 2^k + 1/2)`` for ``k > 0`` (add ``2^(k-1)``, then
                   shift right arithmetically), ``v * 2^-k`` for ``k <= 0``
``rnda(v, k)``     Round half away from zero: ``sign(v) * rnd(|v|, k)``
``sat_n(v)``       Clamp to the signed range of ``n`` bits
``usat_n(v)``      Clamp to ``0`` ... ``2^n - 1``
``bitlen(v)``      Bits of a nonnegative integer, ``bitlen(0) = 0``
``Qm.f``           Signed, ``f`` fraction bits; ``UQm.f`` unsigned
================== ==============================================================

A complex operation applies to the real and imaginary parts separately.
A complex product is formed exactly before it is rounded, so a split into
partial products must keep every bit up to the rounding point. Sums of
rounded terms are exact and are saturated only when stored.

Formats
-------

================================= ============ ==================================
Quantity                          Format       Notes
================================= ============ ==================================
Antenna sample ``y``              Q15.0 I/Q    Memory format
Channel entry ``H``               Q15.0 I/Q    Memory format, same scale as ``y``
Noise variance ``N_a``            UQ24.8       Sample LSB squared
Whitening weight ``w_a``          UQ1.16       At most 1.0 (65536)
Normalized channel ``Hn``         Q15.0 I/Q    Block peak in ``[2^14, 2^15)``
Block exponent ``e``              0 to 15      ``Hn = 2^e * w * H``
Gram entry ``G``                  Q39.0 I/Q    Exact
Normalized noise ``sigma2``       UQ38.0       Gram units, at most ``2^38 - 1``
Solver words                      29 bits      Normalized matrix Q1.27
``A^-1`` mantissa ``M``           Q15.0 I/Q    ``A^-1 = M * 2^-t``
``A^-1`` exponent ``t``           0 to 63      One per item
Filter ``W``                      Q15.0 I/Q    After the FILTER shift
Estimate ``x``                    Q3.12 I/Q    Symbol units, 4096 is 1.0
Unbiasing gain ``u_l``            UQ6.12       ``(1/mu_l) / d_l``, 18 bits
Unbiased estimate ``r``           Q5.12 I/Q    Units of ``d_l``, 18 bits
LLR weight ``s_l``                5 + 13 bits  Exponent and mantissa, 18 bits
LLR                               8 bits       LSB 1/4, -127 to 127
Linear SINR                       UQ20.12      32 bits inside the block
SINR report                       Q8.8 dB      16 bits, -32768 for zero
================================= ============ ==================================

The values that cross unit boundaries carry these formats:

======================== ===================== =================================
Signal                   Value                 Format
======================== ===================== =================================
``hload_done_exp``       ``e``                 4 bits
``hload_done_sigma2``    ``sigma2``            40 bits, at most ``2^38 - 1``
``gram_data``            ``G``                 Exact, 40 bits per component
``solve_sigma2``         ``sigma2``            40 bits
``solve_done_shift``     ``t``                 6 bits
``ainv_rd_data``         ``M``                 16-bit I/Q per entry
``pass_shift``           ``f`` or ``x_sh``     6 bits
``est_data``             ``x``                 Q3.12 I/Q
``item_unbias``          ``u_l``               18 bits per layer
``item_llr_scale``       ``s_l``               18 bits per layer
``item_sinr``            Linear SINR           UQ20.12, 32 bits per layer
======================== ===================== =================================

``d_l`` is half the distance between neighbouring constellation points of
layer ``l``, ``d^2 = 1/2, 1/10, 1/42, 1/170`` for QPSK, 16QAM, 64QAM and
256QAM (TS 38.211 section 5.1, unit mean power).

Reciprocal and reciprocal square root
-------------------------------------

Every reciprocal in the block uses two Newton-Raphson steps from a seed
table, and every reciprocal square root one step. Nothing divides.

``recip_w(v)`` for an integer ``v > 0`` and a mantissa of ``w`` bits
returns ``(y, n)`` with ``1/v ~= y * 2^-(n+w-2)``:

#. ``n = bitlen(v)``, ``m = v * 2^(w-n)`` (truncated if ``n > w``), so
   ``m`` is in ``[2^(w-1), 2^w)``.
#. ``i = (m >> (w-9)) & 255``, the 8 bits below the leading one, and
   ``y0 = RECIP[i] * 2^(w-17)`` with ``RECIP[i] = round(2^16 / (1 + (i + 0.5)/256))``.
#. Twice, starting from ``y = y0``: ``p = (m * y) >> (w-1)``, then
   ``y = (y * (2^w - p)) >> (w-1)`` (truncating).

``y`` lies in ``[2^(w-2), 2^(w-1)]``. ``recip(v)`` is ``recip_32(v)``,
whose relative error is below ``1e-9``. The solver's pivots use
``recip_29``, whose relative error is below ``7.3e-9``. The solver needs
the second step. With one step the error
(up to ``4e-6``, always low) acts like a perturbation of ``A`` of that
relative size. In the model this cost ``5e-4`` of the peak of ``A^-1`` at
a condition number of 2,500, and 10 percent of exactly singular 16 x 16
matrices passed the pivot test.

``rsqrt(v)`` for ``0 < v < 2^32`` returns ``(y, n)`` with ``n`` even and
``1/sqrt(v) ~= y * 2^-(30 + n/2)``:

#. ``n = bitlen(v)`` rounded up to even, ``m = v * 2^(32-n)`` in
   ``[2^30, 2^32)``.
#. ``i = 128 + ((m >> 24) & 127)`` if ``m >= 2^31``, else
   ``i = (m >> 23) & 127``. ``y0 = RSQRT[i] * 2^15`` with
   ``RSQRT[i] = round(2^15 / sqrt(0.25 + (i + 0.5)/512))`` for ``i < 128``
   and ``round(2^15 / sqrt(0.5 + (i - 128 + 0.5)/256))`` above.
#. ``a = (y0 * y0) >> 30``, ``b = (m * a) >> 32``,
   ``y = (y0 * (3 * 2^30 - b)) >> 31`` (truncating).

``y`` lies in ``(2^30, 2^31]`` and its relative error is below ``6e-6``.
Both tables have 256 entries of 16 bits.

Channel conditioning
--------------------

Noise and whitening
~~~~~~~~~~~~~~~~~~~

The job's noise variance ``N_job`` (UQ24.8) and the weights ``w_a`` come
from the variances of antennas 0 to ANTENNAS - 1 only. The first row
that matches applies.

======================================= ============================= =====================
Case                                    ``w_a``                       ``N_job``
======================================= ============================= =====================
Every variance zero                     65536                         0
WHITEN 0                                65536                         ``usat_32(rnd(sum_a N_a * K_A, 24))``
WHITEN 1, some variance nonzero         see below                     ``N_min``
======================================= ============================= =====================

``K_A = round(2^24 / ANTENNAS)`` (2097152, 1048576, 699051, 524288,
419430, 349525, 299593, 262144 for 8 to 64 antennas). ``N_min`` is the
smallest nonzero variance. An antenna whose variance is zero or equal
to ``N_min`` gets ``w_a = 65536`` exactly. For any other antenna, with
``(y_m, n_m) = rsqrt(N_min)``, ``(y_a, n_a) = rsqrt(N_a)`` and
``root = (N_min * 2^(32 - n_m) * y_m) >> 32``:

``w_a = min(65536, rnd(root * y_a, 44 + (n_a - n_m)/2))``

``sigma^2`` is therefore zero only when every variance of the job is
zero. A zero-variance antenna keeps its full weight, because its samples
carry no noise.

The same weight scales the channel and the samples of antenna ``a``.
Samples are whitened to 16 bits, ``yw = sat_16(rnd(y * w_a, 16))``, and
fed to the array as ``yw``. Without whitening ``yw = y``. Rounding the
whitened samples adds ``1/12`` LSB squared per component, so whitening
should be used with variances of a few LSB squared or more.

Block exponent and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every estimate of a block, every antenna of the job and every layer
below LAYERS, form the 33-bit product ``P = H * w_a``. The peak is the
largest ``|Re P|`` or ``|Im P|`` over all estimates of the block.

=============================== ==========================================
Peak                            Exponent
=============================== ==========================================
0 (zero block)                  ``e = 0``, ``sigma2 = 0``, so that
                                every item of the block is pivot-flagged
``>= 2^30``                     ``e = 0``
otherwise                       ``e = min(15, 31 - bitlen(peak))``
=============================== ==========================================

The normalized entry is ``Hn = sat_16(rnd(P, 16 - e))``, so the block peak
of ``Hn`` is in ``[2^14, 2^15)`` unless ``e`` is 15 or the peak is at
full scale. Entries of layers at and above LAYERS are zero. The noise in
Gram units is

``sigma2 = min(2^38 - 1, rnd(N_job * 2^(2e), 8))``

A zero block reports ``sigma2 = 0``. Its Gram matrix is then zero, so the
solver's ``dmax`` rule flags every item of the block.

Interpolation
~~~~~~~~~~~~~

In hold mode an item uses ``Hn`` of its estimate. In interpolation mode,
with ``v = SYMBOL_CFG[s]`` (UQ1.15, 0 to 32768) and the block's
normalized estimates ``Hn0`` and ``Hn1``:

``Hi = Hn0 + rnd(v * (Hn1 - Hn0), 15)``

The result always fits 16 bits. One multiply of the 17-bit difference by
the weight is enough.

Array passes
------------

========= ============================================================ ==========
Pass      Result                                                       Width
========= ============================================================ ==========
Gram      ``G_ij = sum_a conj(Hn_ai) * Hn_aj``, exact                  40 bits
FILTER    ``W_la = sat_16(rnd(sum_k M_lk * conj(Hn_ak), f))``          16 bits
RE        ``x_l = sat_16(rnd(sum_a W_la * yw_a, x_sh))``               16 bits
========= ============================================================ ==========

The Gram pass forms the entries of the job's layers only (``i`` and
``j`` below LAYERS). ``M`` is the full Hermitian ``A^-1`` mantissa matrix (``M_lk`` for
``k > l`` is rounded from ``conj(X_kl)``, see Output). The FILTER sum has at most 16 terms and the
RE sum at most 64, so both fit 38 bits. The two shifts are the
``pass_shift`` fields of the contracts:

#. ``f = max(0, floor((t - 14) / 2))``
#. ``x_sh = t - e - 12 - f``
#. If ``x_sh < 0``, set ``f = max(0, f + x_sh)`` and
   ``x_sh = max(0, t - e - 12 - f)``.

``f`` follows from a bound. Because ``H^H H <= A``, each row of
``W = A^-1 H^H`` has ``sum_a |W_la|^2 <= (A^-1)_ll <= M_max * 2^-t`` with
``M_max < 2^15``, so ``|W_la| * 2^(t - f) < 2^15``. ``x_sh`` then undoes
the block exponent and places the estimate in Q3.12, because
``x = 2^e * A_n^-1 * Hn^H * y``. A well-conditioned 64 x 16 item has
``t`` near 46. Step 3 acts only when ``t < 2e + 10``, which needs a
large block exponent and a badly conditioned ``A`` (at ``e = 15``, an
``A^-1`` about 18 dB above that of the well-conditioned item), and ``W``
can saturate there. If even ``f = 0`` leaves ``t < e + 12``, which needs
a pivot near the threshold as well, the item is pivot-flagged.

Direct solver
-------------

The solver factors ``A = G + sigma2 * I`` as ``L D L^H``, inverts it and
derives the per-layer values. ``U`` is LAYERS, and indices run from 0 to
``U - 1``. Its words are ``W = 29`` bits wide (``VMD_SOLVER_W``), and
``sat_W`` saturates every stored word. The reasons for this width are
given below under Word width.

Normalization
~~~~~~~~~~~~~

#. ``dmax = max_i A_ii``. If ``dmax`` is 0 the item is pivot-flagged.
#. ``s = bitlen(dmax) - (W - 2)`` (it can be negative).
#. ``An_ij = rnd(A_ij, s)``. ``An`` is Q1.27, its largest diagonal entry
   is in ``[2^26, 2^27)`` and every component has a magnitude below
   ``2^27``.
#. ``sn = rnd(sigma2, bitlen(dmax) - 30)``, which is ``sigma2`` in Q1.30
   of the same scale. It is used only for the MSE.

Factorization
~~~~~~~~~~~~~

For ``j = 0`` to ``U - 1``, with ``(y_k, n_k) = recip_W(D_k)`` of earlier
pivots:

#. ``D_j = sat_W(An_jj - sum_{k<j} rnd(Re(C_jk * conj(L_jk)), n_k - 1))``
#. If ``D_j < 2^(W-22)`` (128) the item is pivot-flagged.
#. ``(y_j, n_j) = recip_W(D_j)``
#. For ``i > j``: ``C_ij = sat_W(An_ij - sum_{k<j} rnd(C_ik * conj(L_jk), n_k - 1))``
   and ``L_ij = rnd(C_ij * y_j, W - 1)``.

``C`` holds the Schur complement entries (Q1.27) and ``L_ij`` is the
mantissa of the factor ``l_ij = L_ij * 2^(1 - n_j)``. Both stay below
``2^(W-2)`` in magnitude, so every product is at most ``W + 1`` by
``W + 1`` bits signed and every stored word is ``W`` bits.

The pivot threshold ``2^(W-22)`` is ``2^-20`` of the normalized scale, at
least ``2^-20`` and less than ``2^-19`` of the largest diagonal entry. A
rank-deficient ``A`` with zero noise has an exact zero pivot, which the
rounding of ``An`` and of the factorization moves by a few LSB (the
model's self-test measures at most 8 LSB against the threshold of 128).
The error grows with the squared norm of the combination that makes the
layer dependent, so a layer that is a combination of others with large
coefficients can pass the threshold (see Word width).

Inverse
~~~~~~~

``q = bitlen(min_j D_j) - 7``. The inverse ``X`` of ``An`` (read as
Q1.27) is held with ``q`` fraction bits, so that ``1/D_min`` sits near
``2^(W-8)`` with 7 bits of headroom. Because ``D_min >= 2^(W-22)``, ``q`` is at
least 1. For ``j = U - 1`` down to 0:

#. For ``i = U - 1`` down to ``j + 1``:
   ``X_ij = sat_W(-sum_{k>j} rnd(X_ik * L_kj, n_j - 1))``, where
   ``X_ik = conj(X_ki)`` for ``k > i``.
#. ``X_jj = sat_W(rnd(y_j, n_j - q) - sum_{k>j} rnd(Re(X_kj * conj(L_kj)), n_j - 1))``

The columns depend on each other only from the last towards the first,
and ``rnd(y_j, n_j - q)`` is ``1/D_j`` in the scale of ``X``.

Output
~~~~~~

#. ``p = max(1, max_l X_ll)`` and ``v = bitlen(p) - 15``.
#. ``M_ij = sat_16(rnd(X_ij, v))`` for every ``i`` and ``j`` (both
   triangles), zero for layers at and above LAYERS.
#. ``t = q + s + W - 2 - v``, so ``A^-1 = M * 2^-t`` in Gram units.

The largest diagonal mantissa is in ``[2^14, 2^15)``. Off-diagonal
entries cannot exceed it, because ``|X_ij| <= sqrt(X_ii X_jj)``.

Per-layer values
~~~~~~~~~~~~~~~~

The MSE of layer ``l`` is ``g = sigma2 * (A^-1)_ll``, which is also
``1 - mu_l``. It is taken from the inverse and ``sn``:

``g = min(2^30, max(0, rnd(sn * X_ll, q)))`` (Q1.30)

Because ``sn`` is in Q1.30 and ``X`` has ``q`` fraction bits, this shift
gives ``g`` in Q1.30 at any word width, and the values below keep 32-bit
reciprocals.

===================== ==================================== =========================================
Value                 Real meaning                         Integer rule
===================== ==================================== =========================================
SINR (UQ20.12)        ``(1 - g) / g``                      ``g = 0``: ``2^32 - 1``; otherwise
                                                           ``(y, n) = recip(g)``,
                                                           ``usat_32(rnd((2^30 - g) * y, n + 18))``
``u_l`` (UQ6.12)      ``(1 / mu_l) / d_l``, with           ``g = 2^30``: ``2^18 - 1``; otherwise
                      ``mu_l = 1 - g``                     ``(y, n) = recip(2^30 - g)``,
                                                           ``usat_18(rnd(y * KD, n + 4))``
``s_l``               ``16 d_l^2 * SINR``                  ``P = SINR * KS``, coded below
===================== ==================================== =========================================

============ ======== ======== ========
Modulation   ``KD``   ``KS``   ``1/d^2``
============ ======== ======== ========
QPSK         92682    524288   2
16QAM        207243   104858   10
64QAM        424722   24966    42
256QAM       854485   6168     170
============ ======== ======== ========

``KD = round(2^16 / d)`` and ``KS = round(2^16 * 16 d^2)``. ``P`` is the
weight times ``2^28``. With ``b = bitlen(P)``, the 18-bit code
``{exponent[4:0], mantissa[12:0]}`` is:

============== ================== ======================
``b``          Exponent           Mantissa
============== ================== ======================
17 or less     0                  ``P >> 4``
18 to 48       ``b - 17``         ``P >> (b - 13)``
above 48       31                 8191
============== ================== ======================

The code stands for ``mantissa * 2^(exponent - 24)``.

Pivot-flagged items
~~~~~~~~~~~~~~~~~~~

A pivot-flagged item (pivot below threshold or ``dmax`` zero, which
covers a zero block) has ``M = 0``, ``t = 63``, SINR, ``u_l`` and ``s_l``
zero. An item whose pass shifts are out of range (``t < e + 12``) is
pivot-flagged as well, although the solver returns its values. Either
way its FILTER shift is 63, so its W and estimates are zero, the demapper
writes zero LLRs for it and its SINR counts as zero in the report.

Word width
~~~~~~~~~~

The solver's word width was chosen from a sweep of the model
(``dv/model/solver_width.py``, test model-solver-width in ``make long``),
which solves the same items at each width. The accuracy rows are the
nine points of the accuracy target (2,004 REs each) and three more
Rayleigh points at 30 dB: 16 x 16, and 64 x 16 with the channel at full
scale and 40 dB below it. The SINR error is the largest error in dB of a
layer's SINR against exact MMSE over those twelve points. The pivot rows
cover 2,076 items: every item of the cases ``tb_pivot``,
``tb_pivot_packed``, ``corners``, ``tb_exponent``, ``tb_exponent_packed``
and ``tb_shift_range``, and the 2,000 Gram matrices that the solver unit
tests draw from their seeds. A decision is the solver's flag together
with the final flag after the pass-shift rule, compared with 32 bits.
Pivots are given as multiples of the threshold. The rank probe draws 240
channels outside the test set with zero noise, in which one layer is an
integer combination (coefficients -3 to 3) of three others, and counts
those not flagged at that layer. Its largest pivot is the largest
magnitude of the flagged residual pivot.

=========================== ======= ======= ======= ======= ======= ======= =======
Figure                      24      26      27      28      29      30      32
=========================== ======= ======= ======= ======= ======= ======= =======
Margin dB, Rayleigh 10 dB   56.83   59.46   59.71   59.72   59.76   59.76   59.76
Rayleigh 20 dB              47.02   49.74   49.95   50.01   49.98   50.01   49.98
Rayleigh 30 dB              36.89   39.69   39.92   39.95   39.96   39.99   39.99
Corr. 0.3, 10 dB            56.44   58.91   59.12   59.20   59.20   59.19   59.17
Corr. 0.3, 20 dB            46.50   49.19   49.41   49.46   49.47   49.48   49.46
Corr. 0.3, 30 dB            36.59   39.23   39.44   39.50   39.51   39.50   39.51
Corr. 0.5, 10 dB            54.86   57.46   57.70   57.76   57.77   57.78   57.77
Corr. 0.5, 20 dB            45.32   47.80   48.05   48.06   48.06   48.07   48.09
Corr. 0.5, 30 dB            34.92   37.77   38.00   38.08   38.10   38.09   38.12
16 x 16                     22.97   25.04   25.04   25.08   25.08   25.09   25.13
Channel at full scale       59.59   62.46   62.64   62.70   62.71   62.70   62.71
Channel 40 dB below         37.44   39.79   39.97   40.00   40.01   40.03   40.02
SINR error dB               0.0066  0.0033  0.0013  0.0003  0.0003  0.0002  0.0001
Items flagged               364     367     367     367     367     367     367
Decisions changed           13      12      0       10      0       0       0
Smallest accepted pivot     1.00    1.00    1.03    1.03    1.02    1.01    1.01
Largest rejected pivot      0.75    0.938   0.938   0.953   0.930   0.945   0.944
Rank probe, missed          83      15      2       0       0       0       0
Rank probe, largest pivot   7.50    1.81    0.906   0.484   0.305   0.168   0.034
=========================== ======= ======= ======= ======= ======= ======= =======

The solver uses the narrowest width that keeps every margin at 25 dB or
more (the 15 dB target plus 10 dB for channels outside the test set),
leaves every decision as it was at 32 bits, and flags every channel of
the rank probe:

- At 24 bits the 16 x 16 margin falls to 22.97 dB, three near-singular
  unit-test items change, and so do the ``tb_shift_range`` items.
- At 26 bits two near-singular unit-test items change, and so do the
  ``tb_shift_range`` items.
- At 27 bits no decision changes, but the rank probe misses 2 channels.
- At 28 bits the solver flags the ``tb_shift_range`` items that the
  pass-shift rule flagged at 32 bits. Their last pivot, 1.41 times the
  threshold at 32 bits, is computed at -0.23 times at 28 bits.

Note that the 16 x 16 margin is set by the 16-bit formats of the array,
not by the solver (25.13 dB at 32 bits). The near-singular unit-test
items sit within a few percent of the threshold, and the shift-range
channel was searched to sit near it, so any narrower word can move them.
At 29 bits none of them crosses. The width changes no cycle count of the
solve.

The rank-deficient flag at 29 bits holds for dependencies with small
coefficients, such as two layers on one channel. A wider probe, with
coefficients up to 7 over four layers (``solver_width.py --coefficients 7
--columns 4``), misses 5 of 240 channels at 29 bits and none at 30, 31
and 32 bits, where the largest residual pivot is 0.64, 0.44 and 0.27
times the threshold.

Demapper
--------

Unbiasing multiplies by ``u_l``, which also divides by ``d_l``:

``r = sat_18(rnd(x * u_l, 12))``

so the constellation points of ``r`` are at the odd integers (times
4096) in each dimension. With ``m = Qm/2`` bits per dimension, the
metrics of one dimension are, in Q.12 units:

=========== ===============================================
Metric      Rule
=========== ===============================================
``lam_0``   ``r``
``lam_1``   ``2^(m-1) * 4096 - |r|``
``lam_k``   ``2^(m-k) * 4096 - |lam_(k-1)|`` for ``k >= 2``
=========== ===============================================

These are the usual piecewise-linear max-log metrics for the Gray
constellations of TS 38.211 section 5.1. They equal the exact max-log
distance difference next to each decision boundary. Bit ``b_2k`` of a
symbol comes from ``lam_k`` of the I part and ``b_(2k+1)`` from ``lam_k``
of the Q part. The LLR of each bit is

``LLR = max(-127, min(127, rnda(mantissa * lam, 36 - exponent)))``

with the layer's ``s_l`` code. A positive LLR means that bit 0 is the
more likely value. The LSB is 1/4 of a natural-log unit, so 127 stands for
31.75. LLRs keep the order of TS 38.211: ``b_0`` first.

SINR report
-----------

The linear SINR of a block and layer is the mean over the block's data
symbols, each symbol counting with the SINR of its item (zero for a
pivot-flagged item). With ``D`` data symbols and
``KM_D = round(2^16 / D)``:

``mean = rnd(sum SINR * KM_D, 16)``

The report is ``10 log10(mean / 4096)`` in signed Q8.8 dB:

#. ``mean = 0`` reports -32768.
#. ``n = bitlen(mean)``, ``i`` = the 8 bits below the leading one,
   ``lg = (n - 13) * 2^16 + LOG2[i]`` with
   ``LOG2[i] = round(2^16 * log2(1 + (i + 0.5)/256))``.
#. ``report = sat_16(rnd(lg * 197283, 24))``

The range is -36 dB to +60 dB and the error is below 0.02 dB.

Iterative mode
--------------

Iterative mode replaces the solver with second-order Richardson
iterations on ``A x = y_MF``, ``y_MF = H^H y``, following the thesis on
massive MIMO detection (section 3.5, table 3-2, with equation 3-20 for
the update, since its equation 3-16 prints alpha where gamma belongs).
Its parameters are division-free and come from the antenna count ``B``,
the layer count ``U`` and the item's diagonal. Conditioning, the Gram
pass, the demapper and the SINR report are those of direct mode.

Rule
~~~~

In real values, with ``beta = U / B`` and ``alpha = diag(alpha_l)``:

``alpha_l = 1 / (A_ll (1 + beta) - sigma2 * beta)``

``kappa = sigma2 / max_l A_ll``,
``rho = 2 sqrt(beta) (1 - kappa) / (1 + beta - kappa beta)``,
``gamma = 2 / (1 + sqrt(1 - rho^2))``

#. ``x_0 = alpha y_MF`` (the low-complexity initial solution of section
   3.2.2 of the thesis)
#. ``x_1 = x_0 + alpha (y_MF - A x_0)``
#. For ``k = 1`` to ITERS:
   ``x_(k+1) = x_(k-1) + gamma (alpha (y_MF - A x_k) + x_k - x_(k-1))``

Each layer takes its step from its own diagonal entry, from the
eigenvalue bounds of section 3.2.1 of the thesis applied to the
Jacobi-scaled matrix. ``rho`` stays below 1 whenever ``sigma2`` is
nonzero, also at ``U = B``. ITERS counts the second-order passes, so a
group takes ITERS + 1 products ``A x``, and the result is
``x_(ITERS+1)``. Note that the fast-fading rate budget must count the
extra product.

``SINR_l = (A_ll - sigma2)(B - U + 1) / (B sigma2)`` and
``1/mu_l = 1 + 1/SINR_l``.

Item parameters
~~~~~~~~~~~~~~~

The constants of ``(B, U)`` come from a table, each ``round(2^16 * v)``:
``KB`` for ``beta``, ``K1B`` for ``1 + beta``, ``KR`` for
``2 sqrt(beta)`` and ``KC`` for ``(B - U + 1) / B``. From the exact
``A = G + sigma2 * I``:

#. ``dmax = max_l A_ll``. If it is 0 the item is pivot-flagged.
#. ``sA = bitlen(dmax) - 15`` and ``Aq_ij = sat_16(rnd(A_ij, sA))`` (both
   triangles). This is the 16-bit matrix of the ITER pass.
#. ``Ad_l = rnd(A_ll, sA - 16)`` and ``sf = rnd(sigma2, sA - 16)``. If
   ``sf`` is 0 or some ``Ad_l`` is below ``2^11`` the item is
   pivot-flagged.
#. Step of layer ``l``: ``(y, n_l) = recip(max(1, rnd(Ad_l * K1B - sf * KB, 16)))``
   and ``a_l = rnd(y, 15)`` (17 bits).
#. ``(y, n) = recip(max_l Ad_l)``, ``kappa = min(2^16, rnd(sf * y, n + 14))``.
#. ``(y, n) = recip(max(1, K1B - rnd(kappa * KB, 16)))`` and
   ``rho = min(2^16 - 1, rnd(KR * (2^16 - kappa) * y, n + 30))`` (UQ0.16).
#. ``w = min(2^32 - 1, 2^32 - rho^2)`` (``1 - rho^2``, UQ0.32, never zero),
   ``(y, n) = rsqrt(w)``, ``root = rnd(w * y, 30 + n/2)`` (UQ0.16).
#. ``(y, n) = recip(2^16 + root)`` and
   ``gamma = min(2^16 - 1, rnd(y, n - 2))`` (UQ1.15).

A pivot-flagged item has zero estimates, SINR, ``u_l`` and ``s_l``, and
its LLRs are zero, as in direct mode. ``Ad_l`` holds ``dmax`` in
``[2^30, 2^31]``, so the threshold is the direct solver's ``PIVOT_MIN``
at the same scale, applied to the diagonal. The iteration factors
nothing, so it cannot tell a rank-deficient channel from a full-rank
one. Zero noise (``sf = 0``) therefore flags the item, which covers a
rank-deficient channel with zero noise variance, and also a full-rank
one, whose SINR would otherwise sit at the top of its range.

``gamma`` is computed rather than read from a table indexed by ``rho``,
because near ``U = B`` ``rho`` is close to 1, where a 256-entry table
misses ``gamma`` by up to 0.07.

Per layer, with ``sig = rnd(max(0, Ad_l - sf) * KC, 16)``:

=============== ============================================================
Value           Integer rule
=============== ============================================================
SINR (UQ20.12)  ``sf = 0``: ``2^32 - 1`` if ``sig > 0``, else 0; otherwise
                ``(y, n) = recip(sf)``, ``usat_32(rnd(sig * y, n + 18))``
``u_l``         SINR 0: ``2^18 - 1``; otherwise ``(y, n) = recip(SINR)``,
                ``I = min(2^36, 2^30 + rnd(y, n - 12))`` (``1/mu`` in
                Q.30) and ``u_l = usat_18(rnd(I * KD, 34))``
``s_l``         From SINR as in direct mode
=============== ============================================================

Group iteration
~~~~~~~~~~~~~~~

``X`` holds the estimates in Q3.12, so it is the operand of the ITER
pass and, after the last pass, the estimate ``x``. The MF pass gives
``Ymf = Hn^H yw`` exactly. With ``Y = rnd(Ymf, sA - 12 - e)`` and, for
a vector ``R``, ``step(R)_l = rnd(R_l * a_l, n_l - 1)``:

#. ``X_0 = sat_16(step(Y))``
#. ``X_1 = sat_16(X_0 + step(Y - Aq X_0))``
#. For ``k = 1`` to ITERS:
   ``X_(k+1) = sat_16(X_(k-1) + rnd(gamma * (step(Y - Aq X_k) + X_k - X_(k-1)), 15))``

``Aq X`` is the exact sum of the ITER pass (at most 37 bits). ``Y - Aq X``
is in units of ``2^(sA - 12 - e)`` Gram units, and ``step`` multiplies it
by ``alpha_l 2^sA``, which brings it to Q3.12.

The RTL saturates ``Y`` to 39 bits and every ``step`` result to 22 bits,
and neither changes a result. Because ``a_l >= 2^15`` and ``n_l <= 33``,
``|step(R)| >= |R| / 2^17``. A ``Y`` beyond 39 bits leaves
``|Y - Aq X| > 2^37``, and a step beyond 22 bits exceeds
``2^17 + 2^15``. Either drives ``X`` to the same saturated value with and
without the bound, since ``gamma >= 1`` and ``|X_k - X_(k-1)| < 2^16``.

Why this rule
~~~~~~~~~~~~~

``make convergence`` measures each figure below from the model. The
strong-layer case has one layer received 10 dB above the other seven on
nearly orthogonal 64 x 8 channels, and its figure is the error of ``x``
against exact MMSE, relative to the power of the exact solution. The
spectrum case is the mean square of the residual polynomial over the
Marchenko-Pastur spectrum at ``U/B = 1/8`` and 20 dB. The target case is
the SINR loss against exact MMSE at 64 x 8 Rayleigh and 20 dB. All three
use ITERS 3.

==================== ======================== ============
Case                 One alpha, ``x_0 = 0``   This rule
==================== ======================== ============
Strong layer         +34.0 dB (diverges)      -60.1 dB
Spectrum             2.15e-4                  4.2e-5
Target               0.63 dB                  0.097 dB
==================== ======================== ============

The bit-accurate model of the rule loses 0.091 dB on the same target
case (6,000 REs per layer, 16QAM). At an equal count of three products
``A x`` (ITERS 2 here against ITERS 3 with one alpha) the rules lose
0.66 dB and 0.63 dB. No choice of the two
bound constants brings a three-product iteration below 2.1e-4 on the
Marchenko-Pastur spectrum, so the 0.3 dB target needs four products.

With whitening, ``N_min`` is taken over the nonzero variances (see
Channel conditioning). For one antenna at zero variance and 63 at
10,000 (64 x 8, 10 dB), the measured and reported SINRs are:

================================= ============ ============
Rule                              Measured     Reported
================================= ============ ============
``N_min = 0``, weights 0          0.58 dB      60.2 dB
Whitening bypassed, sigma2 0      18.53 dB     60.2 dB
``N_min`` over nonzero variances  18.54 dB     18.53 dB
True noise covariance             19.05 dB     19.21 dB
================================= ============ ============

Bypassing whitening with zero ``sigma2`` detects almost as well, but it
reports the SINR at the top of its range, so every LLR of the job
saturates.

Limits
~~~~~~

The bounds of section 3.2.1 of the thesis assume ``B`` much larger than
``U`` and uncorrelated antennas. Where that fails, the iteration is far
from MMSE after a few passes. ``make convergence`` measures the MSE loss
of the rule against exact MMSE in floating point:

=========== ====== =========== ======= =========
Size        SNR    Correlation ITERS   Loss
=========== ====== =========== ======= =========
64 x 16     20 dB  0           3       0.96 dB
64 x 16     30 dB  0           3       5.5 dB
64 x 16     30 dB  0.5         3       21.6 dB
64 x 8      20 dB  0.5         3       1.6 dB
16 x 16     20 dB  0           4       4.1 dB
=========== ====== =========== ======= =========

Use direct mode where layers are many, the SNR is high or the antennas
are correlated.

Accuracy
--------

``make accuracy`` runs the direct-mode model on 64 x 16 channels with
2,004 REs per point and compares its unbiased estimates ``r * d`` with
unbiased double-precision MMSE on the same 16-bit inputs. The target is
a model error at least 15 dB below the MMSE error.

=========== ====== =============== ================= ===========
Channel     SNR    MMSE error dB   Model error dB    Margin dB
=========== ====== =============== ================= ===========
Rayleigh    10     -14.87          -74.63            59.76
Rayleigh    20     -24.71          -74.70            49.98
Rayleigh    30     -34.74          -74.70            39.96
Corr. 0.3   10     -14.65          -73.85            59.20
Corr. 0.3   20     -24.54          -74.01            49.47
Corr. 0.3   30     -34.62          -74.13            39.51
Corr. 0.5   10     -14.20          -71.97            57.77
Corr. 0.5   20     -24.14          -72.20            48.06
Corr. 0.5   30     -34.12          -72.21            38.10
=========== ====== =============== ================= ===========

SNR is the per-receive-antenna SNR, total received signal power over
noise power. Samples sit at -12 dBFS RMS.
