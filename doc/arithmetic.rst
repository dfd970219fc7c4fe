Arithmetic
==========

Dunite-MMSE computes unbiased MMSE weights per granule and applies them per
resource element (RE). Every operation below is exact integer arithmetic
followed by one stated rounding and one stated saturation, so you can write a
model that matches the RTL bit for bit. Where a value is given as
"mantissa times a power of two", the mantissa is a two's complement integer.

Notation
--------

The following helpers are used throughout.

``bitlen(v)``
   For an integer ``v >= 0``, the number of bits needed to write it. ``bitlen(0) = 0``
   and ``bitlen(1) = 1``.

``rhaz(x, k)``
   ``x`` times ``2^-k``, rounded to the nearest integer with ties away from zero.
   For ``k <= 0`` this is the exact product ``x * 2^-k``. For ``k > 0`` it is
   ``sign(x) * floor((|x| + 2^(k-1)) / 2^k)``. Every rounding in the block is
   this one. Because it is symmetric, ``rhaz(-x, k) = -rhaz(x, k)``, which keeps
   conjugate pairs exact.

``trunc(x, k)``
   For ``x >= 0`` and ``k > 0``, ``floor(x / 2^k)``. For ``k <= 0``, ``x * 2^-k``.

``sat(x, W)``
   Symmetric saturation to ``W`` bits, which clamps ``x`` to
   ``[-(2^(W-1) - 1), 2^(W-1) - 1]``. The most negative code is not produced.

``blocknorm(set, W)``
   For a set of integers, ``mx`` is the largest ``|re|`` or ``|im|`` over the set
   and ``sh = bitlen(mx) - (W - 1)``. Each member becomes ``sat(rhaz(x, sh), W)``
   and the set's exponent grows by ``sh``. ``sh`` may be negative, which is an
   exact left shift. A set with ``mx = 0`` is left at zero and its shift is 0
   unless a section says otherwise.

Complex values are packed with the real (I) part in the low half of a word and
the imaginary (Q) part in the high half, everywhere in the block.

Inputs
------

.. list-table::
   :header-rows: 1

   * - Value
     - Format
     - Unit
   * - Sample ``y[k]`` of antenna ``k``
     - 16-bit two's complement I and Q
     - One sample LSB
   * - Estimate ``H[k][l]`` of antenna ``k`` and layer ``l`` of one granule
     - 16-bit two's complement I and Q
     - That of the samples for a layer symbol of unit power, so that
       ``y = H s + n``
   * - Noise variance ``noise_var`` of an allocation
     - 32-bit unsigned integer
     - One sample LSB squared

Estimate ingress (dn_hin)
-------------------------

Entries of antennas whose bit in the allocation's antenna mask is 0 are set to
zero. Entries of layers at or above the allocation's layer count ``L`` are
ignored and set to zero.

The block exponent ``s`` is the left shift that brings the largest component
to full scale without overflow. For a 16-bit value ``x``, ``rsb(x)`` is the
number of bits below the sign bit that equal the sign bit (0 to 15, and 15 for
0 and -1). ``s`` is the minimum of ``rsb`` over every I and Q component of the
masked granule, so ``s = 15`` for an all-zero granule. The normalized estimate
is ``Hn[k][l] = H[k][l] * 2^s``, which is exact and fits 16 bits.

Gram matrix (dn_gram)
---------------------

For ``0 <= i <= j < L``

.. code-block:: text

   Aw[i][j] = sum over k of conj(Hn[k][i]) * Hn[k][j]
   Aw[i][i] = Aw[i][i] + sigma_n,   sigma_n = noise_var * 2^(2 s)

The sums are exact. ``Aw`` fits a 64-bit signed integer per component, because
``sigma_n < 2^62`` and the Gram part stays below ``2^37``. Only ``i <= j`` is
computed. The lower triangle is the conjugate of the upper one by definition,
so A is exactly Hermitian.

``Aw`` is scaled to 24 bits by ``blocknorm`` over the computed entries,
except that the shift is ``t = bitlen(mx) - 23``, and ``t = 0`` when ``mx = 0``.
Because A is positive semidefinite, ``mx`` is the largest diagonal entry, which
therefore lands in ``[2^22, 2^23 - 1]``. The result is ``A24[i][j]``, and the
granule's A exponent is ``aexp = t``, so that ``A_n = A24 * 2^aexp`` in the
normalized domain.

The matrix is padded to the padded size P (2 for 1 and 2 layers, 4 for 3 and 4,
8 for 5 to 8). A padded diagonal entry is ``2^22``, and a padded off-diagonal
entry is 0. The noise term in the same scale is
``sigma_m = min(rhaz(sigma_n, t), 2^23 - 1)``, an unsigned 23-bit value.

Inside the inverter every exponent is relative to ``A24``, which has exponent 0.

Newton-Raphson reciprocal
-------------------------

``recip(x)`` takes a 24-bit unsigned ``x`` with ``x[23] = 1``, read as
``X = x / 2^23`` in ``[1, 2)``, and returns a 25-bit unsigned ``y`` read as
``y / 2^24``, close to ``1 / X``. The seed is taken from a 64-entry table
indexed by ``x[22:17]``.

.. code-block:: text

   SEED[i] = floor(2^24 / (1 + (i + 0.5) / 64) + 0.5),   i = 0 .. 63
   y = SEED[x[22:17]]
   repeat 2 times:
       p = trunc(x * y, 23)          25 bits
       e = 2^25 - p                  26 bits, positive
       y = trunc(y * e, 24)          25 bits, never above 2^24

The INV2 unit and the filter use this function. Two iterations are fixed.

Determinant floor
-----------------

The register ``DET_FLOOR`` holds ``F``, an unsigned value in the range that a
commit accepts (Interface chapter, section Configuration and commit). It sets
the floor ``f = F / 2^23`` as a fraction of full scale in the granule's
normalized domain. In a 2x2 block with exponent ``E``, INV2 floors a pivot at
``Fm`` and the determinant at ``Fm * 2^23`` (section INV2), which in the scale
of ``A24`` are ``Fm * 2^E`` and ``Fm * 2^(23 + 2 E)``. At ``E = 0`` these are
``f`` times full scale and ``f`` times full scale squared.

INV2
----

INV2 inverts a Hermitian 2x2 block ``[[a, b], [conj(b), d]]`` with mantissas
``a``, ``d`` (real) and ``b`` (complex), all 24 bits, and block exponent ``E``.

.. code-block:: text

   Fm  = max(1, min(rhaz(F, E), 2^23 - 1))  floor mantissa at this exponent
   a'  = max(a, Fm),  d' = max(d, Fm)
   det = a' * d' - (re(b)^2 + im(b)^2)      exact
   if det < Fm * 2^23:  det = Fm * 2^23
   k   = bitlen(det) - 24
   dn  = trunc(det, k)                       in [2^23, 2^24)
   r   = recip(dn)
   pa  =  d' * r,  pd = a' * r,  pb = -b * r  exact
   (oa, ob, od), Eo = blocknorm({pa, pb, pd}, 24),  Eo = -47 - k - E + sh

The output block is ``[[oa, ob], [conj(ob), od]]`` with exponent ``Eo``. The
granule is flagged near-singular if ``a < Fm``, ``d < Fm``, or the determinant
was replaced. The value is ``inverse = o * 2^Eo``. ``Fm`` is never below 1, so
``det`` is at least ``2^23`` and ``k`` is never negative. ``Eo`` is clamped like
the exponents of MUL2 and ADD2 below.

MUL2 and ADD2
-------------

Blocks that leave MUL2 and ADD2 have 24-bit complex mantissas and a 10-bit
signed exponent. A block whose mantissas are all zero has exponent ``-512``, so
it does not set the alignment of ADD2. Exponents are clamped to
``[-511, 511]``. A block below the range is flushed to zero with exponent
``-512``. A block above it gets exponent 511, and each of its nonzero
components becomes ``2^23 - 1`` with its own sign, while zero components stay
zero.

MUL2 forms ``Z = op(X) op(Y)``, where ``op`` is the identity, the conjugate
transpose, or either with a negation, as the step program selects. Each entry
is the exact sum of two complex products. ``Z`` is ``blocknorm`` of the four
entries to 24 bits, with exponent ``Ex + Ey + sh``.

ADD2 forms ``Z = sx X + sy Y + sz W`` with signs from ``{+1, -1, 0}``. Let
``Em`` be the largest exponent among the used operands that are not all zero.
Each used operand is aligned as ``rhaz(X * 2^24, Em - Ex)``. The aligned
values are summed exactly, and the sum is ``blocknorm`` to 24 bits with
exponent ``Em - 24 + sh``.

INV2 reads only the real parts of entries (0,0) and (1,1) and the complex
entry (0,1) of its input block. Its output block is exactly Hermitian, with
entry (1,0) equal to ``conj(ob)`` and zero imaginary parts on the diagonal.
MUL2 and ADD2 read and write all four entries.

Inverter programs
-----------------

The padded matrix is held as 2x2 blocks ``A[r][c]`` (block row ``r``, block
column ``c``, each covering matrix rows ``2r, 2r+1`` and columns ``2c, 2c+1``),
with 24-bit mantissas and exponent 0. Only blocks with ``r <= c`` are read. The
inverse follows the 2x2-block partitioned inversion of "VLSI Implementation of
a Scalable Pipeline MMSE MIMO Detector for a 4 x 4 MIMO-OFDM Receiver"
(section 4.3, equations 22 to 29), applied once for P = 4 and recursively for
P = 8. Every line below is one unit operation with the rounding, normalization
and exponent clamp of its own unit, and its result is kept exactly as that
unit produced it. Nothing is renormalized between operations. ``X^H`` is the
MUL2 conjugate-transpose operand and ``-X`` the MUL2 negated operand.

P = 2 is ``INV2(A[0][0])`` with ``E = 0``.

The 4x4 chain inverts a Hermitian 4x4 matrix given as three blocks
``w11``, ``w12``, ``w22``. The INV2 of the first line has the exponent of
``w11``, and the INV2 of the fifth line the exponent of ``c4``.

.. code-block:: text

   c1  = INV2(w11)
   c2  = MUL2(w12^H, c1)                     c2 = w12^H c1
   c3  = MUL2(c2, w12)
   c4  = ADD2(+w22, -c3)
   c5  = INV2(c4)
   m6  = MUL2(c2^H, -c5)                     m6 = -c6 = -(c2^H c5)
   c7  = MUL2(m6, c2)                        c7 = -c6 c2
   c8  = ADD2(+c1, -c7)                      c8 = c1 + c6 c2
   result: [[c8, m6], [m6^H, c5]]

P = 4 runs the chain once on ``w11 = A[0][0]``, ``w12 = A[0][1]`` and
``w22 = A[1][1]``, and the inverse blocks are ``I[0][0] = c8``,
``I[0][1] = m6`` and ``I[1][1] = c5``.

P = 8 splits the 8x8 matrix into 4x4 quarters ``W11`` (blocks 00, 01, 11),
``W12`` (blocks 02, 03, 12, 13) and ``W22`` (blocks 22, 23, 33), and runs ten
steps in this order. ``C1``, ``C2``, ``C4``, ``C5`` and ``N6`` are 4x4 matrices
of 2x2 blocks, written ``C[i][j]``, with ``C[1][0] = C[0][1]^H`` for the
Hermitian ``C1``, ``C4`` and ``C5``.

.. code-block:: text

   1   C1 = 4x4 chain on A[0][0], A[0][1], A[1][1]        C1 = W11^-1 (blocks 00, 01, 11)
   2   C2[0][0] = ADD2(+MUL2(A[0][2]^H, C1[0][0]), +MUL2(A[1][2]^H, C1[0][1]^H))
       C2[0][1] = ADD2(+MUL2(A[0][2]^H, C1[0][1]), +MUL2(A[1][2]^H, C1[1][1]))
   3   C2[1][0] = ADD2(+MUL2(A[0][3]^H, C1[0][0]), +MUL2(A[1][3]^H, C1[0][1]^H))
       C2[1][1] = ADD2(+MUL2(A[0][3]^H, C1[0][1]), +MUL2(A[1][3]^H, C1[1][1]))
   4   C4[0][0] = ADD2(-MUL2(C2[0][0], A[0][2]), -MUL2(C2[0][1], A[1][2]), +A[2][2])
       C4[0][1] = ADD2(-MUL2(C2[0][0], A[0][3]), -MUL2(C2[0][1], A[1][3]), +A[2][3])
   5   C4[1][1] = ADD2(-MUL2(C2[1][0], A[0][3]), -MUL2(C2[1][1], A[1][3]), +A[3][3])
   6   C5 = 4x4 chain on C4[0][0], C4[0][1], C4[1][1]      C5 = C4^-1 (blocks 00, 01, 11)
   7   N6[0][0] = ADD2(-MUL2(C2[0][0]^H, C5[0][0]), -MUL2(C2[1][0]^H, C5[0][1]^H))
       N6[0][1] = ADD2(-MUL2(C2[0][0]^H, C5[0][1]), -MUL2(C2[1][0]^H, C5[1][1]))
   8   N6[1][0] = ADD2(-MUL2(C2[0][1]^H, C5[0][0]), -MUL2(C2[1][1]^H, C5[0][1]^H))
       N6[1][1] = ADD2(-MUL2(C2[0][1]^H, C5[0][1]), -MUL2(C2[1][1]^H, C5[1][1]))
   9   C8[0][0] = ADD2(-MUL2(N6[0][0], C2[0][0]), -MUL2(N6[0][1], C2[1][0]), +C1[0][0])
       C8[0][1] = ADD2(-MUL2(N6[0][0], C2[0][1]), -MUL2(N6[0][1], C2[1][1]), +C1[0][1])
   10  C8[1][1] = ADD2(-MUL2(N6[1][0], C2[0][1]), -MUL2(N6[1][1], C2[1][1]), +C1[1][1])

``C2 = W12^H C1`` (equation 23), ``C4 = W22 - C2 W12`` (equations 24 and 25),
``N6 = -C2^H C5 = -C6`` (equation 27) and ``C8 = C1 + C6 C2`` (equations 28
and 29). The inverse blocks are ``C8`` in blocks 00, 01 and 11, ``N6`` in
blocks 02, 03, 12 and 13 (``N6[i][j]`` is block ``(i, 2 + j)``), and ``C5`` in
blocks 22, 23 and 33 (``C5[i][j]`` is block ``(2 + i, 2 + j)``). Only these
upper blocks are formed, because of the omega12 = omega21^H symmetry of the
paper.

The granule is flagged near-singular if any INV2 of its program flags it.

The 2x2 blocks of ``C8`` on the diagonal come out of ADD2, so their diagonal
imaginary parts and their entry (1,0) are not forced. The inverter output
leaves these entries undefined, and the filter does not read them (see
below).

Inverse residual
~~~~~~~~~~~~~~~~

Let ``Minv`` be the inverse assembled as the filter reads it (below) in the
scale of ``A24``, and ``kappa`` the 2-norm condition number of the padded
``A24``, both in double precision. For a granule that is not flagged
near-singular and has ``kappa <= 1000`` (30 dB), every entry of
``A24 Minv - I`` is at most ``kappa * 2^-20`` in magnitude. The inverter
monitor of the top-level testbench (``dv/tb/tb_inv_mon.sv``) and
``tests/check_double`` check this bound on every such granule.

Filter, gain and SINR (dn_filt)
-------------------------------

The filter assembles the Hermitian P x P inverse from the upper blocks
``I[r][c]`` (``r <= c``) that the inverter produced, each with its own
exponent ``Eb[r][c]``. Entry ``(i, j)`` with ``i <= j`` is entry
``(i mod 2, j mod 2)`` of block ``(i / 2, j / 2)`` (integer division), the
diagonal entries take the real part only, and entry ``(j, i)`` is the
conjugate of entry ``(i, j)``. The lower blocks, entry (1,0) of the diagonal
blocks and the diagonal imaginary parts are never read. Block ``(c, r)`` with
``c > r`` has the exponent of block ``(r, c)``.

Each row ``l < L`` is aligned to one exponent. With ``r = l / 2``, the row
exponent ``Er[l]`` is the largest ``Eb`` over the blocks of block row ``r`` in
block columns ``c`` with ``2c < L`` whose mantissas are not all zero. For a
diagonal block only the entries that are read count in that test. Every
used entry of the row becomes

.. code-block:: text

   Mi[l][j] = rhaz(entry(l, j), Er[l] - Eb(l / 2, j / 2))      j < L

for I and Q separately, which is exact when the block already has exponent
``Er[l]``. If every such block is zero, the row is zero and ``Er[l] = -512``.
At P = 2 every row has the single block exponent ``Eo`` of the INV2 output.
Only ``i, j < L`` are used.

For each layer ``l < L`` and antenna ``k`` the filter rows are formed as follows.

.. code-block:: text

   Gw[l][k] = sum over j < L of Mi[l][j] * conj(Hn[k][j])      exact
   Gm[l][.], sg = blocknorm(Gw[l][.], 24)                         sg = 0 if all zero

The row ``l`` of ``G_n = A_n^-1 Hn^H`` is ``Gm[l][k] * 2^(sg + Er[l] - aexp)``.

For each layer ``l < L`` the gain and its complement are formed as follows.

.. code-block:: text

   Bw[l] = sum over k of (re(Gm) * re(Hn[k][l]) - im(Gm) * im(Hn[k][l]))
   Ow[l] = sigma_m * Mi[l][l]

``beta = Bw * 2^(sg + Er[l] - aexp)`` and ``1 - beta = Ow * 2^Er[l]``. The second is
the identity ``1 - beta = sigma^2 [A^-1]_ll``, which keeps its relative accuracy
when beta is close to 1.

Each positive value ``V * 2^e`` is put in normalized form
``(v, x) = (trunc(V, bitlen(V) - 24), e + bitlen(V) - 24 + 23)``, so that
``V * 2^e`` is close to ``(v / 2^23) * 2^x`` with ``v`` in ``[2^23, 2^24)``.
The clamps are applied in that form.

* If ``Bw <= 0`` or ``x < -16``, the gain becomes ``(2^23, -16)`` and the
  granule is flagged near-singular.
* If ``Ow <= 0`` or ``x < -24``, the complement becomes ``(2^23, -24)``. If
  ``x >= 0``, it becomes ``(2^23, 0)``, which is 1.

With ``(vb, xb)`` for the gain and ``(vo, xo)`` for the complement,
``rb = recip(vb)`` and ``ro = recip(vo)``.

SINR
----

``SINR = beta / (1 - beta)`` is formed as ``Ps = vb * ro`` with value
``Ps * 2^(xb - xo - 47)``. It is encoded in 16 bits (``SINR16``), which
covers about -45 dB to 48 dB with 11 fraction bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:11
     - ``e``
     - Exponent. The value is 0 when ``e = 0``.
   * - 10:0
     - ``m``
     - Fraction. The value is ``(2048 + m) * 2^(e - 27)`` when ``e > 0``.

The code is formed from ``Ps`` as follows.

.. code-block:: text

   q  = bitlen(Ps)
   mm = rhaz(Ps, q - 12)                 in [2^11, 2^12]
   if mm == 2^12:  mm = 2^11, q = q + 1
   e  = q - 1 + xb - xo - 47 + 16
   SINR16 = 0          if e <= 0
            0xFFFF     if e >= 32
            {e, mm - 2^11}   otherwise

Layers at or above ``L`` report SINR 0.

Unbiased weights
----------------

.. code-block:: text

   Wp[l][k]      = Gm[l][k] * rb                                 exact
   Wm[l][.], sw  = blocknorm(Wp[l][.], 18)
   wexp[l]       = sw + sg + Er[l] - aexp - 24 - xb + s

``W[l][k] = Wm[l][k] * 2^wexp[l]`` is the unbiased weight ``G_l / beta_l`` in
sample units, including the block exponent ``s`` of the estimate. ``wexp`` is
an 8-bit signed value clamped to ``[-128, 127]`` without changing the
mantissas. A layer whose ``Wp`` is all zero gets ``wexp = 0``. Layers at or
above ``L`` have zero weights and ``wexp = 0``.

Equalization (dn_eq)
--------------------

For each RE with samples ``y[k]`` and each layer ``l < L``

.. code-block:: text

   acc[l] = sum over k of Wm[l][k] * y[k]                          exact
   out[l] = sat(rhaz(acc[l], -(wexp[l] + OUT_SHIFT)), 16)

for I and Q separately. ``OUT_SHIFT`` is the slot's output scale register, so
an unbiased symbol of value 1.0 leaves as ``2^OUT_SHIFT``. Layers at or above
``L`` are 0. A zeroed RE has every layer and every SINR at 0.

Accuracy targets
----------------

Against a double-precision unbiased MMSE detector on the same estimates,
samples and noise variance, the equalized error is at least 40 dB below layer
power at 30 dB input SNR for Gram condition numbers up to 30 dB, and the
reported SINR is within 0.3 dB of ``beta / (1 - beta)`` up to 30 dB.

Interference-rejection combining
--------------------------------

An allocation with ``IRC`` set (Interface chapter, section Registers) is
detected against an estimated interference-plus-noise covariance ``R`` instead
of ``noise_var * I``. The block loads ``R`` with ``noise_var``, inverts it once
per covariance group, whitens each channel granule of the group with the
inverse, and runs the Gram matrix, inverter and filter of the sections above on
the whitened granule.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Unit
   * - Loaded covariance
     - ``Rl = R + noise_var I``, with masked antennas replaced by the identity
     - ``dn_cinv``
   * - Covariance inverse
     - ``Q = Rl^-1``, once per covariance group
     - ``dn_cinv``
   * - Whitened channel
     - ``B = Q H``
     - ``dn_wht``
   * - Gram matrix
     - ``A = H^H B + I``, upper triangle only
     - ``dn_gram``
   * - Filter
     - ``G = A^-1 B^H``
     - ``dn_filt``
   * - Gain and its complement
     - ``1 - beta_l = [A^-1]_ll``
     - ``dn_filt``

This is the MMSE-IRC filter ``(H^H Rl^-1 H + I)^-1 H^H Rl^-1``. Because
``H^H B = A - I`` is Hermitian, ``G H = I - A^-1``, so the gain needs only the
diagonal of the inverse. The stored weights are the unbiased rows
``G_l / beta_l`` as in MMSE mode.

Covariance input
~~~~~~~~~~~~~~~~

A covariance entry carries ``R = D M D`` in sample LSB squared. ``M`` is the
upper triangle of a Hermitian ``NANT x NANT`` matrix with 16-bit I and Q
mantissas, and ``D = diag(2^d[k])`` with a signed 5-bit exponent ``d[k]`` in
[-16, 15] per antenna, so ``R[i][j] = M[i][j] * 2^(d[i] + d[j])``. Only the real
part of a diagonal entry of ``M`` is used. The Interface chapter (section
Estimates) gives the beat layout.

Working matrix
~~~~~~~~~~~~~~

``dn_cinv`` brings ``Rl`` into a 24-bit working matrix ``X`` with one shift
``c`` per group. Antenna ``i`` is unmasked when its bit of the allocation's
``ANT_MASK`` is 1. The intake tracks

.. code-block:: text

   um = max over unmasked i of (2 d[i] + bitlen(max(re(M[i][i]), 0)))
   u  = max(um, bitlen(noise_var)) + 1           um is left out with no antenna unmasked
   c  = u - 22

so that every loaded diagonal is at most ``2^22``. For ``i <= j``

.. code-block:: text

   both unmasked, i < j:  X[i][j] = sat(rhaz(M[i][j], c - d[i] - d[j]), 24)        I and Q each
   unmasked, i = j:       X[i][i] = sat(rhaz(re(M[i][i]), c - 2 d[i]) + rhaz(noise_var, c), 24)
   masked, i = j:         X[i][i] = 2^22
   otherwise:             X[i][j] = 0

Diagonal entries have a zero imaginary part, and ``X[j][i] = conj(X[i][j])``.
A masked antenna's row and column are those of the identity at full scale,
so they pass through the factorization unchanged and its rows of ``B`` are
zero because its rows of ``H`` are. ``rhaz`` with a negative shift is an exact
left shift, which ``sat`` then clamps.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``rsqrt(P)`` takes an integer ``P >= 2^21`` and returns a 25-bit ``y`` and a
signed ``e`` with ``P * (y * 2^(-35 - e))^2`` close to 1. With
``b = bitlen(P) - 1``

.. code-block:: text

   e  = floor((b - 22) / 2)                         -1 to 11
   pm = trunc(P, 2 e)                                in [2^22, 2^24)
   y  = RSEED[pm[23:17]]
   repeat 2 times:
       t = trunc(y * y, 24)
       v = trunc(pm * t, 22)
       y = trunc(y * (3 * 2^24 - v), 25)

   RSEED[i] = floor(2^35 / sqrt((i + 0.5) * 2^17) + 0.5),   i = 32 .. 127

``y`` is at most ``2^24 - 1`` over all ``2^23`` values of ``pm``. The iteration
does not stay below ``2^35 / sqrt(pm)``, because the truncation of ``t`` can
leave ``y`` up to 2 LSBs above it, so this bound rests on the values of
``pm`` and not on the direction of approach. The seed table is a generated
constant table like that of the reciprocal.

Cholesky factorization
~~~~~~~~~~~~~~~~~~~~~~

``L`` is lower triangular with 24-bit complex entries and
``L L^H = X * 2^22``. The register ``DET_FLOOR`` sets the pivot floor
``Pf = F * 2^21``, which is ``F / 2^23`` of full scale as in MMSE mode. For each
column ``j = 0 .. NANT - 1``

.. code-block:: text

   a[i][j] = X[i][j] * 2^22 - sum over k < j of L[i][k] * conj(L[j][k])     i >= j, exact
   P[j]    = re(a[j][j]),  or Pf if that is below Pf
   y[j], e[j] = rsqrt(P[j])
   pm      = trunc(P[j], 2 e[j])
   L[j][j] = rhaz(pm * y[j], 35 - e[j])                                       real
   am      = sat(rhaz(a[i][j], e[j] + 10), 26)                                i > j
   L[i][j] = sat(rhaz(am * y[j], 25), 24)

Every product is exact, and ``sat`` and ``rhaz`` act on I and Q separately.
``r[j] = y[j] * 2^(-35 - e[j])`` stands for ``1 / L[j][j]``.

Triangular inverse
~~~~~~~~~~~~~~~~~~

``V = L^-1`` is lower triangular with 24-bit mantissas and one exponent ``gv``
for the group, ``V = Vm * 2^gv``. The exponent puts the largest diagonal entry
in ``[2^18, 2^19]``, which leaves four bits for the off-diagonal entries.

.. code-block:: text

   gv       = max over i of (bitlen(y[i]) - 35 - e[i]) - 19
   Vm[i][i] = rhaz(y[i], 35 + e[i] + gv)                                      real
   for each row i = 1 .. NANT - 1, and j < i:
       S[i][j]  = sum over k = j .. i - 1 of L[i][k] * Vm[k][j]               exact
       Sr       = sat(rhaz(S[i][j], e[i] + 9), 28)
       Vm[i][j] = sat(rhaz(-Sr * y[i], 26), 24)

Row ``i`` needs every earlier row, which sets the dependency chain of this
stage. The shift of ``Vm[i][i]`` is always 5 to 18 bits to the right.

Inverse
~~~~~~~

``Q = V^H V``, with the upper triangle formed for ``i <= j``.

.. code-block:: text

   Qw[i][j] = sum over k = j .. NANT - 1 of conj(Vm[k][i]) * Vm[k][j]         exact
   Qm, sq   = blocknorm(Qw over i <= j, 24)
   qexp     = 2 gv + sq + 22 - c

Because ``Qw`` is the exact Gram matrix of the columns of ``Vm``, its largest
component is on the diagonal, so the shift ``sq`` follows from the diagonal
alone. ``blocknorm`` saturates only a largest diagonal whose rounding reaches
``2^23``, which becomes ``2^23 - 1``. ``Qm[i][i]`` has a zero imaginary
part. The inverse of the loaded covariance is ``Rl^-1 = Qm * 2^qexp`` in units
of one over sample LSB squared, with ``Qm[j][i] = conj(Qm[i][j])``.

The group is flagged near-singular if a pivot was raised to ``Pf``, or if a
``sat`` clamped any value of ``Sr`` or ``Vm``. Every IRC granule of the group
then carries ``NEAR_SINGULAR``, and the granule is counted as near-singular
like one flagged by its own inversion.

Covariance residual
~~~~~~~~~~~~~~~~~~~

Let ``Xd`` be ``X`` as a double-precision matrix, ``Qd = Qm * 2^(2 gv + sq + 22)``
and ``kappa`` the 2-norm condition number of ``Xd``. For a group that is not
flagged near-singular and has ``kappa <= 10^4``, every entry of
``Xd Qd - I`` is at most ``kappa * 2^-14`` in magnitude. The bound monitor of
``dn_cinv`` checks this on every such group in the unit testbench.

Whitening (dn_wht)
~~~~~~~~~~~~~~~~~~

For an IRC granule with normalized estimate ``Hn`` and block exponent ``s``
(section Estimate ingress), with ``Qf[k][m] = Qm[k][m]`` for ``k <= m`` and
``conj(Qm[m][k])`` otherwise

.. code-block:: text

   Bw[k][l] = sum over m of Qf[k][m] * Hn[m][l]                               exact
   Bm, sb   = blocknorm(Bw over k < NANT and l < NLAYER, 16)                   sb = 0 if all zero
   w        = 2 s - sb - qexp

``Bm`` has 16-bit I and Q like ``Hn``. It goes to the Gram unit with ``Hn``
and takes the place of the estimate in the H store, so the filter reads it
with no shift.

Gram matrix, filter and gain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For an IRC granule the Gram matrix of section Gram matrix becomes

.. code-block:: text

   Aw[i][j] = sum over k of conj(Hn[k][i]) * Bm[k][j]            i < j
   Aw[i][i] = re(sum over k of conj(Hn[k][i]) * Bm[k][i]) + one_n
   one_n    = 2^min(max(w, 0), 61)

The imaginary part of a diagonal entry is dropped, so A is exactly Hermitian
even though ``Bm`` is rounded. Everything after it, from the 24-bit scaling to
``sigma_m``, is unchanged with ``one_n`` in place of ``sigma_n``. The shift
``t`` is taken from the largest ``|re(Aw[i][i])|``, as in MMSE mode, and
``sat`` clamps an off-diagonal entry that the rounding of ``Bm`` has pushed
above it. ``one_n`` is the identity of
``A = H^H B + I`` in the scale of ``Aw``. The clamp at 0 adds at most one LSB
where the identity is smaller, and the clamp at 61 keeps it inside the range of
``sigma_n``.

The filter of section Filter, gain and SINR forms ``G`` with ``Bm`` in place of
``Hn``, and the complement ``(vo, xo)`` from ``Ow = sigma_m * Mi[l][l]`` with
its clamps as before. The gain comes from the complement instead of from
``Bw``.

.. code-block:: text

   Bi = 2^47 - vo * 2^(xo + 24)                   beta = Bi * 2^-47

``(vb, xb)`` is the normalized form of ``Bi * 2^-47``, and the gain clamp of
section Filter, gain and SINR applies to it, so ``Bi = 0`` (a complement of 1)
gives the floored gain and the near-singular flag. The reciprocals, the SINR,
the weights and ``wexp`` are then formed exactly as in MMSE mode, including the
estimate's exponent ``s``.

A granule whose covariance group is missing is whitened with ``Bm = 0`` and
``w = 0``. Its bank entry carries ``COV_MISSING`` alone and SINR 0 on every
layer, and its REs are zeroed.

IRC accuracy targets
~~~~~~~~~~~~~~~~~~~~

Against a double-precision MMSE-IRC detector on the same estimates, samples
and loaded covariance ``Rl``, the equalized error is at least 40 dB below layer
power at 30 dB input SNR with 1 to 4 interferers of up to 20 dB INR. The
reported SINR is within 0.3 dB of ``beta / (1 - beta)`` up to 30 dB. Both hold
with ``NOISE_VAR`` at 1, 2 and 4 times the noise variance, for every granule
whose IRC Gram matrix ``A = H^H Rl^-1 H + I`` has a 2-norm condition number up
to 30 dB. Whitening raises the condition number above that of ``H^H H`` when
the interferers and layers together nearly fill the antenna space.

With 32 antennas, 4 layers, 30 dB SNR and one interferer at 20 dB INR, and
``R`` formed as the mean of ``r r^H`` over 12 DMRS residuals ``r`` per PRB of
8-PRB covariance groups, the output SINR measured against the transmitted
symbols is at least 10 dB above that of MMSE mode on the same channel.

When one receive chain has a noise floor 30 dB above the others, the measured
output SINR is within 0.5 dB of that of the double-precision MMSE-IRC detector
on the unquantized ``R``, both with the chain enabled and with it masked.

Cycle estimate
--------------

At commit validation the block computes a cycle estimate ``E`` of the weight
path for the shadow table, which the budget check of the Interface chapter
(section Configuration and commit) compares with ``BUDGET``. ``E`` is meant as
an upper bound on the cycles from the cycle in which the slot's first estimate
beat is accepted to the cycle in which its weight bank becomes ready, with the
estimates streaming at one beat per cycle. The Test plan chapter (section
Cycle estimate) gives how the tests measure it and how close they require it
to be. ``E`` is exact integer arithmetic on the table and the build
parameters, so you can compute the same number.

The weight path is modeled as three stages in a pipeline: the front (estimate
ingress and the Gram unit), the inverter and the filter. The inverter works on
blocks of granules, and the recurrence below steps over the blocks of the slot
in list order.

Blocks
~~~~~~

The granule list of the slot is defined in the Interface chapter (section
Configuration and commit). Each granule has the layer count ``L`` of its
allocation and the padded size ``P`` of ``L`` (see Gram matrix). A run is a
longest sequence of consecutive list granules with the same ``P``, which may
span several allocations. Each run is cut into blocks of 32 granules from its
start, and its last block holds the rest. Block ``b`` holds ``n[b]`` granules
(1 to 32) of one ``P``, from list position ``s[b]`` up to but not including
``e[b] = s[b] + n[b]``. The inverter groups its granules in exactly these
blocks.

Costs
~~~~~

Divisions in the table below are integer divisions of build constants.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Meaning
   * - ``Bt``
     - ``NANT * NLAYER / 16``
     - Estimate beats of one granule
   * - ``Ch``
     - ``NANT / GRAM_MACS``
     - Gram cycles per matrix entry
   * - ``Lg``
     - ``log2(GRAM_MACS)``, rounded up
     - Gram adder tree levels
   * - ``q(L)``
     - ``max(Bt, Ch * L (L + 1) / 2, P (P + 1) / 2)``
     - Front cycles of one granule
   * - ``H(L)``
     - ``2 + min(Bt, Ch * L (L + 1) / 2)``
     - Cycles by which the last Gram read of a granule can trail the front cycles counted up to it
   * - ``Kg(P)``
     - ``14 + Lg + P (P + 1) / 2``
     - Gram latency, from the last read of a granule to its commit into the inverter input ring
   * - ``KG(L)``
     - ``H(L) + Kg(P) + 3``
     - Front latency up to the first step of the inverter
   * - ``Y(L)``
     - ``H(L) + Kg(P) - P (P + 1) / 2 - 7``
     - Cycles by which a granule that waits for an input ring slot commits sooner after
       its release than after its front count
   * - ``Ga``
     - ``min(FILT_MACS / NLAYER^2, 16 / NLAYER, EQ_ANT_PER_CYCLE)``, at least 1
     - Antennas the filter takes per cycle
   * - ``Ng``
     - ``NANT / Ga``
     - Filter antenna groups
   * - ``Nr``
     - ``NLAYER`` if ``FILT_MACS >= NLAYER^2``, else the largest divisor of
       ``NLAYER`` up to ``max(1, FILT_MACS / NLAYER)``
     - Rows of ``G`` per filter cycle
   * - ``Nt``
     - ``NLAYER`` if ``FILT_MACS >= NLAYER``, else the largest divisor of
       ``NLAYER`` up to ``FILT_MACS``
     - Terms of each row per filter cycle
   * - ``Np``
     - ``Ng * (NLAYER / Nr) * (NLAYER / Nt)``
     - Filter pass one cycles of one granule
   * - ``Ld(L)``
     - 6 for ``L <= 2``, else ``m (m + 1) + 5`` with ``m = ceil(L / 2)``
     - Filter front-end cycles of one granule
   * - ``Lf(L)``
     - ``3 Ng + NLAYER + 38 + Ld(L)`` if ``FILT_MACS >= NLAYER^2``, else
       ``Np + 2 NANT NLAYER / Nr + 22 NLAYER + 34 + Ld(L)``
     - Filter latency of one granule, from its start to its last bank write
   * - ``Ne``
     - 16 if ``FILT_MACS >= NLAYER^2`` and ``Np < 8``, 8 if
       ``FILT_MACS >= NLAYER^2`` and ``Np >= 8``, else 2
     - Granules in flight in the filter
   * - ``f(L, Lm)``
     - ``max(Np + 1, Ld(L), ceil((Lf(Lm) + 1) / Ne), II)`` if
       ``FILT_MACS >= NLAYER^2``, else the larger of that and ``22 NLAYER + 1``
     - Filter cycles of a granule of ``L`` layers behind granules of at most
       ``Lm >= L`` layers, and at least the inverter issue interval
   * - ``f(L)``
     - ``f(L, L)``
     - Filter cycles of a granule behind granules of no more layers
   * - ``KF(Lm, L)``
     - ``Lf(Lm) + 2 - f(L, Lm)``
     - Filter tail up to the bank becoming ready
   * - ``alpha``
     - 94, 104, 122 and 146 for ``INV_II`` = 1, 2, 4 and 8, and 492 for
       ``INV_II`` = 64
     - Inverter step latency, from the issue of a granule to its result
   * - ``M(P)``
     - 1, 1 and 10 for ``P`` = 2, 4 and 8
     - Inverter steps of the program
   * - ``II``
     - ``INV_II``
     - Cycles between granule issues within a step

``Ld``, ``Lf`` and ``Ne`` are the functions ``filt_load_cycles``,
``filt_latency`` and ``filt_entries`` of the package ``dn_pkg``, ``f(L)``
without its ``II`` term is ``filt_cycles``, ``ceil((Lf(Lm) + 1) / Ne)`` is
``filt_follow_cycles``, and ``alpha`` is the function ``alpha_of`` of
``dn_inv_pkg``. The fixed latencies are the unit timing constants of
``dn_pkg``, and this table follows them. Each is the latency of its unit with
nothing ahead of it, and the unit's bound checker times it in every test that
contains the unit, so a unit whose pipeline changes fails its own tests until
the constant follows.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Unit and meaning
     - Checker
   * - ``HIN_OPEN_CYCLES``
     - 1
     - ``dn_hin`` takes the first beat of a slot 1 cycle after its intake starts
       to open, and holds the next beat for that cycle
     - ``dn_hin_chk``
   * - ``HIN_READ_DELAY``
     - 3
     - ``dn_hin`` offers a granule that enters an empty granule store to the
       Gram unit 3 cycles after its last beat
     - ``dn_hin_chk``
   * - ``gram_latency``
     - ``Kg(P)``
     - ``dn_gram`` commits a granule this long after its last column read when
       no other granule waits for the drain
     - ``dn_gram_chk``
   * - ``GRAM_REFILL_CYCLES``
     - 7
     - A granule that waits for an input ring slot starts its drain in the
       cycle after the slot is released, and ``dn_gram`` commits it
       ``P (P + 1) / 2 + 7`` cycles after the release
     - ``dn_gram_chk``
   * - ``INV_OPEN_CYCLES``
     - 3
     - ``dn_inv`` starts the first step of a block 3 cycles after the commit
       that closes it, when no block is queued or running and the output ring
       has room
     - ``dn_inv_chk``
   * - ``INV_FREE_CYCLES``
     - 1
     - ``dn_inv`` releases the input ring slot of a granule 1 cycle after the
       result of its last step
     - ``dn_inv_chk``
   * - ``INV_ROOM_CYCLES``
     - 2
     - ``dn_inv`` starts the first step of a block that waits for output ring
       room 2 cycles after the release that makes the room
     - ``dn_inv_chk``
   * - ``IRING_HANDOFF``
     - 3
     - A result that enters an empty output ring heads it 2 cycles later, and
       an idle ``dn_filt`` granted its bank in that cycle starts the granule
       one cycle after that. A filter that already holds the bank starts it a
       cycle sooner.
     - ``dn_inv_chk`` and ``dn_filt_chk``
   * - ``FILT_FREE_LEAD``
     - 4
     - ``dn_filt`` releases the output ring slot of a granule ``Ld(L) - 4``
       cycles after its start, once its front end has read the inverse
     - ``dn_filt_chk``
   * - ``WBANK_READY_CYCLES``
     - 2
     - ``dn_filt`` releases the bank of a closed slot 1 cycle after its last
       write when nothing else is loading, and ``dn_wbank`` shows it ready in
       the next cycle
     - ``dn_filt_chk`` and ``dn_wbank_chk``

The 2 in ``H`` is ``HIN_OPEN_CYCLES + HIN_READ_DELAY - 2``, the 3 in ``KG`` is
``INV_OPEN_CYCLES``, the 7 in ``Y`` is ``GRAM_REFILL_CYCLES`` and the 2 in
``KF`` is ``WBANK_READY_CYCLES``. In ``R`` below, the 4 is ``FILT_FREE_LEAD``
and the 2 is ``INV_ROOM_CYCLES``.

For block ``b`` with ``n`` granules, program steps ``M`` and last granule
layer count ``Ll``

.. code-block:: text

   Q[b]  = sum of q(L) over the granules of the block, plus 1 for each
           allocation in the block with q(L) = Bt
   S[b]  = sum of f(L, Lm) over the granules of the block, where Lm is the
           largest layer count of the list granules up to and including
           the granule
   W[b]  = (n * II + alpha) * (M - 1) + alpha
   U[b]  = M * (n * II + alpha) - alpha + 1

``W`` is the inverter time of the block up to the first result of its last
step, equation 15 of the paper cited under Inverter programs (section 4.2),
with ``N = n * II``.
``U`` is the time from the block's first step until the inverter can start the
next block. The 1 per allocation in ``Q`` covers a cycle that the ingress can
lose when a granule that streams no faster than the Gram unit reads it follows
a slower one, because the two-granule store of ``dn_hin`` is then full.

Recurrence
~~~~~~~~~~

For the blocks ``b = 0, 1, ...`` in list order, with ``A``, ``G``, ``V`` and
``F`` equal to 0 before block 0, and with ``j = e[b] - 65``

.. code-block:: text

   A[b] = max(A[b-1] + Q[b],
              Z[k] + i[k] * II + (c[k] - 1) * max(q(Ll[b]), II) - Y(Ll[b])
              over the blocks k up to d with e[k] + 64 > s[b])   if j >= 0
          A[b-1] + Q[b]                                          otherwise
   R[b] = D[d] + (j - s[d]) * f(Ll[d]) + Ld(P[d]) - 4 + 2        if j >= 0
          0                                                      otherwise
   G[b] = max(A[b] + KG(Ll[b]), G[b-1] + n * P (P + 1) / 2)
   T[b] = max(V[b-1], G[b], R[b])
   V[b] = T[b] + U[b]
   Z[b] = T[b] + W[b] + II - 1 + 1
   D[b] = max(F[b-1], T[b] + W[b] + II - 1 + 3)
   F[b] = D[b] + S[b]
   E[b] = F[b] + KF(Lm[b], Ll[b])

``A`` is the front finish, ``G`` the earliest first inverter step that the
front allows, ``T`` the first inverter step, ``V`` the earliest start of the
next block in the inverter, ``D`` the filter start and ``F`` the filter finish
of a block. ``Z`` is the cycle in which the inverter releases the input ring
slot of the first granule of the block, and the slot of its ``i``-th granule
follows ``i * II`` cycles later. ``Lm[b]`` is the largest layer count of the
granules of blocks 0 to ``b``, because a granule that follows one with a
longer filter front end keeps that granule's latency while the filter runs at
its full rate. The filter
frees the entry of a granule only at its last bank write, so where the granules
in flight set the rate, a granule behind a longer one starts no sooner than the
longer latency allows, which ``f(L, Lm)`` in ``S`` covers. The second term
of ``G`` holds the inverter back while the Gram unit writes the padded
triangles of the block, which it starts only after those of the block before.
In ``D`` and ``Z`` the first issue of a step comes ``II - 1`` cycles after its
start, the 3 in ``D`` is ``IRING_HANDOFF`` and the 1 in ``Z`` is
``INV_FREE_CYCLES``. The block ``d`` is the earlier block that holds
list position ``j`` (``s[d] <= j < e[d]``), ``Ll[d]`` is the layer count of its
last granule, ``c[k] = e[b] - max(s[b], s[k] + 64)`` and
``i[k] = max(s[b], s[k] + 64) - 64 - s[k]``. The inverter input and output
rings hold 64 granules each. The last ``c[k]`` granules of block ``b`` reuse
input ring slots of block ``k``, starting with the slot of its granule
``i[k]``. The first of them drains into the ring only after that slot is
released, in cycle ``Z[k] + i[k] * II``, and commits ``Y`` cycles sooner after
it than ``A`` counts. The later slots are released every ``II`` cycles, so the
rest follow at the larger of ``q`` and ``II`` each. ``R`` holds the inverter
back until the filter has released granule ``j`` from the output ring, which
it does once its front end has read the granule. ``Ld(P[d])`` covers every
layer count of the padded size ``P[d]`` of block ``d``. The recurrence has no
margin. It does not model the back-pressure of the H store (96 granules),
which can hold the front back only while the filter is more than 96 granules
behind it.

Every value is saturated at ``2^20 - 1``. ``E`` is ``E[b]`` of the last block,
and 0 for a table with no enabled allocation. The allocation index of a
code 5 rejection is the allocation of the last granule of the first block
whose ``E[b]`` is above ``BUDGET``. ``E[b]`` does not decrease with ``b``. The
``ESTIMATE`` register reads ``E``.

Example
~~~~~~~

At full size one allocation of 8 layers over 273 PRBs at 2-PRB granularity has
137 granules in five blocks (four of 32 and one of 9), with ``q = 36``,
``KG = 76``, ``Y = 30``, ``f = 33`` and ``KF = 136``. Its estimate is
``E = 7506``. The same allocation at 1 layer (``q = 16``, ``KG = 28``,
``KF = 117``) has ``E = 5276``.

IRC allocations
~~~~~~~~~~~~~~~

In a slot with IRC allocations the list begins with ``Nc`` covariance entries
(Interface chapter, section Configuration and commit). Each entry is inverted
by ``dn_cinv``, whose inverse waits in a ring of ``QRING_DEPTH`` (4) groups,
and each IRC granule is whitened by ``dn_wht`` with the inverse of its group
before it reaches the Gram unit. The estimate adds these terms to the front of
the recurrence above. MMSE granules keep their costs, and a table with no IRC
allocation has ``Nc = 0`` and the estimate of the sections above.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Meaning
   * - ``Bc``
     - ``cov_beats(NANT)``, that is ``1 + ceil(NANT (NANT + 1) / 32)``
     - Beats of one covariance entry
   * - ``Tc``
     - The largest power of two that divides ``NANT`` and is at most
       ``CINV_MACS / NANT`` and ``NANT / 2``, and 1 if there is none
     - Terms that each lane of ``dn_cinv_core`` takes per cycle
   * - ``n(j)``
     - ``max(1, ceil(j / Tc))``
     - Issues of the sweep of Cholesky column ``j`` or triangular inverse row ``j``
   * - ``Wc``
     - ``NANT / Tc`` plus the sum over ``j = 0 .. NANT - 1`` of
       ``2 n(j) + NANT / Tc - floor(j / Tc)``
     - Issue cycles of one group
   * - ``Lc``
     - ``Wc + 33 NANT + 23 + ceil(NANT / 16)``
     - Cycles from the start of a group in ``dn_cinv_core`` to its inverse
   * - ``Lq``
     - ``Lc + (3 NANT + 1) NANT / Tc``
     - The same for a group that shares the core with other groups
   * - ``K``
     - 4 if ``Tc >= 2``, else 2
     - Groups that the core holds at once
   * - ``Ic``
     - ``max(ceil(Lq / K), Wc)``
     - Cycles between the starts of back-to-back groups
   * - ``Tw``
     - ``gcd(NANT, WHT_MACS)``
     - Antennas of a row of ``Q`` that ``dn_wht`` takes per cycle
   * - ``Iw``
     - ``NANT^2 NLAYER / WHT_MACS + 1``
     - Cycles between the whitening passes of back-to-back granules
   * - ``Lw``
     - ``Iw + ceil(NLAYER / 2) + floor(NANT NLAYER Tw / (2 WHT_MACS))
       + ceil(log4(Tw)) + 10``
     - Whitening latency of one granule
   * - ``q'(L)``
     - ``max(q(L), Iw)``
     - Front cycles of an IRC granule

``Lc``, ``Lq``, ``Ic``, ``K``, ``Lw`` and ``Iw`` are the functions
``cinv_latency``, ``cinv_follow_latency``, ``cinv_interval``,
``cinv_contexts``, ``wht_latency`` and ``wht_interval`` of ``dn_pkg``. At full
size they are 1507, 2283, 571, 4, 66 and 33. Three fixed delays are
measured at the top level and are not timed by a unit checker: 7 cycles from
the last beat of an entry to the start of its group in an idle core, 3 cycles
from the inverse of a group to the first whitening pass that uses it, and 2
cycles from the release of a ring entry to a core start that waits for it.

The groups ``g = 0, 1, ..., Nc - 1`` are taken in list order, and a term of a
group index below 0 is left out of the maximum.

.. code-block:: text

   Ce[g] = HIN_OPEN_CYCLES + (g + 1) * Bc - 1
   Cs[g] = max(Ce[g] + 7, Cs[g-1] + Ic, Cq[g-K], X[g-4] + Lw + 2)
   Cq[g] = Cs[g] + Lc           g = Nc - 1, and g = 0 or Cs[g] >= Cq[g-1]
           Cs[g] + Lq           otherwise

``Ce`` is the cycle of the last beat of entry ``g``, counted from the slot's
first beat, ``Cs`` the start of the group in the core and ``Cq`` the cycle of
its inverse. A group waits for the context of the group ``K`` places before
it, and only a last group that finds the core empty takes the idle latency.
The 4 in ``X[g-4]`` is ``QRING_DEPTH``. ``X[g]`` is the front
count of the last granule of group ``g`` (below), after which ``dn_wht``
releases the group's ring entry within ``Lw`` cycles.

The front starts from the covariance intake, ``A[-1] = Nc * Bc``, and within
block ``b`` it is counted granule by granule from ``x = A[b-1]`` in list
order. For each granule

.. code-block:: text

   x = max(x, Cq[g] + 3)      the first granule of group g
   x = x + Lw                 an MMSE granule behind an IRC granule
   x = x + q'(L)              an IRC granule, or x + q(L) for an MMSE granule
   x = x + 1                  the first granule of its allocation in the block,
                              if its front cycles are Bt
   X[g] = x                   the last granule of group g

and ``A[b]`` is the larger of ``x`` after the last granule of the block and
the ring terms of ``A[b]`` in the recurrence. The first line holds a group's
granules until its inverse is in the ring, and the second lets the Gram unit,
which takes granules in list order, finish an IRC granule before the MMSE
granule behind it. Consecutive granules of one allocation and one group add
the same amount each, so ``x`` can be stepped by such runs. Where the last
granule of a block is an IRC granule, its ``KG`` and ``H`` gain ``Lw``
(so ``Y`` does as well), and ``q'`` takes the place of ``q`` in the refill
step ``max(q, II)`` of the ring terms. Everything after ``A`` is as above.

``X`` leaves out the inverter input ring terms of the block that holds the
last granule of a group, so where that ring holds the front back, ``X`` and
with it ``Cs`` of the group four places on can come early. This matters only
when the inverse ring, not ``Ic``, sets the rate of ``dn_cinv``. ``Ic`` and
``Lq`` are the estimates of the package, not worst-case bounds, so that ``E``
bounds an IRC table rests on the measured tables of the Test plan chapter
(section Cycle estimate).
