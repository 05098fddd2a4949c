Deprecoding numerics
====================

``cm_tpd`` inverts the transform precoding of a single-layer DFT-s-OFDM allocation. The
biased estimates of one data symbol form a vector ``X`` of length ``M = 12 N``, and the
unit computes

.. code-block:: text

   x[t] = (1 / mu_avg) (1 / sqrt(M)) sum over k of X[k] exp(+j 2 pi k t / M),   t = 0 .. M-1

in integers, with a fixed per-pass scaling schedule and its exponent carried to one final
multiply. Every step below is exact integer arithmetic, so a model that follows it agrees
with the RTL on every bit of every chunk. As in the other units we follow
*Resource-Constrained FPGA Implementations of Surface-Code Neural Decoders* (Sections 4.3
and 4.4): widths from worst-case bounds, a multiply followed by one rounding and then
saturation, in a fixed order.

Notation (``rhu``, ``sat_w``, ``usat_w``, ``msb``) and the reciprocal cell ``recip(x)``
with its ``IN_W`` are those of the Cholesky numerics. A complex value is a pair (I, Q),
and a complex operation applies ``rhu`` and ``sat`` to each component. ``a (x) b`` is the
exact complex product ``(aI bI - aQ bQ, aI bQ + aQ bI)``, and ``j v`` is
``(-vQ, vI)``.

Store
-----

Every RE of an allocation is kept as two signed 24-bit components (``Z_W = 24``), I in
the low half of a 48-bit word. A combiner estimate (int16, Q4.11) is written sign
extended, so the store starts on the Q4.11 scale. An erased PRB is written as zeros
(``cm_comb`` already sends zeros). The RE of PRB ``p`` and subcarrier ``s`` of data
symbol ``j`` of allocation ``a`` is at address ``store_off_a + 12 (p - p0_a) + s`` of
symbol memory ``j``, so the vector ``X[k]`` of the transform is the allocation's REs in
frequency order.

Pass plan
---------

``M = 12 N = 2^al 3^be 5^ga`` with ``al >= 2`` and ``be >= 1``. The transform is an
in-place decimation-in-frequency FFT over passes ``p = 1 .. P`` with radices, in this
order: ``floor(al / 2)`` passes of 4, one pass of 2 when ``al`` is odd, ``be`` passes of
3, ``ga`` passes of 5. ``P`` is at most 7 (3,240 = 4 2 3 3 3 3 5, seven passes).

With ``R_0 = 1`` and ``R_p = r_1 ... r_p``, the cumulative scaling exponent is
``C_p = max{c : 4^c <= 2 R_p}`` (``log2(sqrt(R_p))`` rounded to nearest), and pass ``p``
scales by ``2^-s_p`` with ``s_p = C_p - C_(p-1)``. ``s_p`` is 1 for radix 4, and 0, 1 or 2
otherwise. ``C = C_P`` is the exponent carried to the output.

Pass ``p`` works on sub-transforms of length ``L = M / R_(p-1)``, ``L' = L / r_p``, in
``B = R_(p-1)`` blocks. For block ``b`` and ``i0 = 0 .. L'-1`` one butterfly reads

.. code-block:: text

   a_m = z[b L + i0 + m L'],    m = 0 .. r-1

and writes its output ``q`` back to ``z[b L + i0 + q L']``, ``q = 0 .. r-1``.

Butterflies
-----------

The butterfly forms ``u_q``, which is ``4 sum over m of a_m exp(+j 2 pi m q / r)`` with two
guard bits. Radix 2 and 4 are exact:

.. code-block:: text

   radix 2:  u0 = 4 (a0 + a1)                    u1 = 4 (a0 - a1)
   radix 4:  e0 = a0 + a2   e1 = a0 - a2   e2 = a1 + a3   e3 = a1 - a3
             u0 = 4 (e0 + e2)   u1 = 4 (e1 + j e3)   u2 = 4 (e0 - e2)   u3 = 4 (e1 - j e3)

Radix 3 and 5 multiply by constants ``K = round(c 2^16)`` and round once per output
component:

.. code-block:: text

   radix 3:  S = a1 + a2   D = a1 - a2   T = 4 a0 - 2 S   V = rhu(K3 D, 14)
             u0 = 4 (a0 + S)   u1 = T + j V   u2 = T - j V
   radix 5:  S1 = a1 + a4   D1 = a1 - a4   S2 = a2 + a3   D2 = a2 - a3
             A1 = rhu(Kc1 S1 + Kc2 S2, 14)   A2 = rhu(Kc2 S1 + Kc1 S2, 14)
             B1 = rhu(Ks1 D1 + Ks2 D2, 14)   B2 = rhu(Ks2 D1 - Ks1 D2, 14)
             u0 = 4 (a0 + S1 + S2)
             u1 = 4 a0 + A1 + j B1   u4 = 4 a0 + A1 - j B1
             u2 = 4 a0 + A2 + j B2   u3 = 4 a0 + A2 - j B2

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Integer
   * - ``K3``
     - sin(2 pi / 3)
     - 56756
   * - ``Kc1``
     - cos(2 pi / 5)
     - 20252
   * - ``Kc2``
     - cos(4 pi / 5)
     - -53020
   * - ``Ks1``
     - sin(2 pi / 5)
     - 62328
   * - ``Ks2``
     - sin(4 pi / 5)
     - 38521

Every product of a constant and a sum is exact, and the sum of two products is formed
before the single ``rhu``.

Twiddles and pass output
------------------------

Output ``q`` of butterfly ``i0`` is multiplied by ``w = exp(+j 2 pi e / M)`` with
``e = i0 q B``, then scaled and rounded once:

.. code-block:: text

   z'[b L + i0 + q L'] = sat24(rhu(u_q (x) w, 18 + s_p))

``w`` is built from three constant tables through the Chinese-remainder split of ``e/M``.
With ``m2 = 2^al``, ``m3 = 3^be``, ``m5 = 5^ga`` and ``iota_i = (M / m_i)^-1 mod m_i``
(zero when ``m_i = 1``), the indices are

.. code-block:: text

   t2 = (e iota_2 mod m2) (1024 / m2)
   t3 = (e iota_3 mod m3) (729 / m3)
   t5 = (e iota_5 mod m5) (125 / m5)

so that ``e / M = t2 / 1024 + t3 / 729 + t5 / 125`` modulo one. The tables hold
``T_n[t] = (round(2^16 cos(2 pi t / n)), round(2^16 sin(2 pi t / n)))`` for ``n`` = 1024,
729 and 125 (int18 per component, round half away from zero), and

.. code-block:: text

   w = rhu(rhu(T_1024[t2] (x) T_729[t3], 16) (x) T_125[t5], 16)

``q = 0`` and ``i0 = 0`` give ``w = (65536, 0)`` exactly. The hardware steps the indices
instead of computing them: per pass the table holds ``d_n = (B iota_n mod m_n) (n / m_n)``,
the base index of butterfly ``i0`` is ``i0 d_n mod n`` (restarting at zero with every
block) and output ``q`` uses ``q`` times the base, modulo ``n``. The values are those
above.

Widths
------

Let ``X_max`` be the largest complex magnitude of the input, at most ``32767 sqrt(2)``.
A pass multiplies the largest magnitude by at most ``r_p 2^-s_p`` (plus rounding), so
after pass ``p`` every value is below ``X_max R_p 2^-C_p + 2 p``. Because
``4^(C_p + 1) > 2 R_p``, ``R_p 2^-C_p < sqrt(2 R_p) <= sqrt(6480) < 80.5``, and every
stored component is below ``2^22``. The store keeps 24 bits, so the ``sat24`` never
clips. ``u_q`` is below ``4 5 2^22 < 2^27`` per component and is carried in 30 bits, the
twiddle product in 49 bits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Bound per component
   * - store ``z``
     - int24
     - below ``2^22``
   * - butterfly sums ``e``, ``S``, ``D``, ``T``
     - int27
     - below ``2^25``
   * - constant products
     - int44
     - below ``2^42``
   * - ``u_q``
     - int30
     - below ``2^27``
   * - twiddle ``w``
     - int18
     - at most ``65536 + 2``
   * - ``u_q (x) w``
     - int49
     - below ``2^45``

Readout order
-------------

After pass ``P`` the output sample ``t`` sits at

.. code-block:: text

   addr(t) = q_1 L_2 + q_2 L_3 + ... + q_P L_(P+1)

where ``t = q_1 + r_1 (q_2 + r_2 (q_3 + ...))`` with ``0 <= q_p < r_p`` and
``L_p = M / R_(p-1)`` (``L_(P+1) = 1``). The unit reads samples in time order ``t = 0 ..
M-1``.

Gain and noise averages
-----------------------

A data symbol uses update 0 when the slot has one update or ``2 l <= s0 + s1`` for its
OFDM symbol ``l``, and update 1 otherwise. For every allocation and used update ``u`` the
unit sums over the allocation's ``N`` PRBs the side-item scalars of the allocation's
first data symbol that uses ``u``. The gain ``mu`` arrives as UQ0.16 and the error
variance ``v`` as UQ0.24, so ``v 2^8`` and ``mu^2`` are both on the UQ0.32 scale and the
sum is exact:

.. code-block:: text

   Sm = sum of mu                        (UQ0.16 sum, below 2^25)
   Sq = sum of (v 2^8 + mu^2)            (UQ0.32 sum, below 2^42)

An erased PRB arrives with ``mu = v = 0`` and counts as such. All symbols of a PRB that use
one update carry the same scalars, so any one of them gives the update's value.

The division by ``N`` uses a constant table of ``RN[N] = round(2^24 / N)``:

.. code-block:: text

   mu_avg = min(rhu(Sm RN[N], 24), 65535)                  (UQ0.16)

Output scaling
--------------

The output factor combines the carried exponent, the ``1/sqrt(M)`` normalization and the
unbiasing by ``1/mu_avg``. The plan table holds ``KN = round(2^(C + 15) / sqrt(M))``, in
``[23170, 46341]``.

#. When ``mu_avg = 0`` the factor is ``F = 0`` and ``f = 0``.
#. Otherwise ``(y, e) = recip(mu_avg)`` with ``IN_W = 16``, ``F = rhu(KN y, 16)`` (at most
   92,682, 17 bits) and ``f = e`` (0 to 15).
#. Every RE of the chunk is ``x = clip(rhu(z F, f), -32767, 32767)`` per component, int16
   Q4.11. ``z F`` is below ``2^40``.

This is ``z 2^C / sqrt(M) / mu_avg``, because ``1/mu_avg = 2^16 / mu_avg_int`` and
``recip`` returns ``2^-(17 + e) y`` for ``1 / mu_avg_int``.

SINR and LLR scale
------------------

The SINR of the IDFT output is ``mu_avg^2 / (avg(v + mu^2) - mu_avg^2)``. With both
averages over the same ``N`` PRBs the factors of ``N`` cancel, and the unit forms it
exactly from the sums:

.. code-block:: text

   num = Sm^2                      (below 2^50)
   den = N Sq - Sm^2               (>= 0 by Cauchy-Schwarz, below 2^50)

``den`` is below ``2^50`` because ``N <= 270`` and each of ``N sum (v 2^8)`` and
``N sum mu^2 - Sm^2`` is below ``N^2 2^32``. The SINR is UQ20.12, as in the substitution
numerics, and saturates at ``2^20 - 2^-12`` (60.2 dB):

#. ``num = 0`` gives ``SINR = 0``.
#. ``den = 0`` and ``num > 0`` give ``SINR = 2^32 - 1``.
#. Otherwise ``(y, e) = recip(den)`` with ``IN_W = 50`` and
   ``SINR = usat32(rhu(num y, 5 + e))``.

The shift is ``5 + e`` because ``recip`` returns ``2^-(17 + e) y`` for ``1 / den`` and the
field keeps 12 fraction bits. With equal loading on every PRB (``v = mu (1 - mu)``) this
is ``mu_avg / (1 - mu_avg)``. A raised loading on some PRB raises its ``v`` and lowers
the SINR.

``llr_mult`` and ``llr_shift`` (``CM_CHK_LLRM``, ``CM_CHK_LLRS``) follow from the UQ20.12
``SINR`` and the allocation's modulation by the steps of the LLR multiplier in the
substitution numerics, the same steps that ``cm_solve`` applies to the SINR of a CP-OFDM
layer. The scalars of data symbol ``j`` are those of its update.

Chunk flags
-----------

* Burst (flag [0], ``CM_FL_POWER_BURST``): ``CM_FL_POWER_BURST`` in the side item of
  symbol ``j`` on any PRB of the allocation.
* Erased (flag [1], ``CM_FL_ERASED``): ``CM_FL_ERASED`` in the side item of symbol ``j``
  on every PRB of the allocation. The REs of such a chunk are zero, because ``mu_avg``
  is zero.
* Aborted (flag [2]) is never set. A chunk of an aborted bank that has started is
  finished with its computed values and is dropped downstream.

Error bound
-----------

We bound the error against the double-precision IDFT ``x_ref = IDFT(X) / mu_avg_ref``,
where ``mu_avg_ref = Sm / (65536 N)`` exactly, before the final saturation (the test
compares only unsaturated outputs and checks that saturated ones have the right sign and
the reference is at least as large).

Errors made in pass ``p``, in units of that pass's output LSB, per value:

* the final ``rhu``: at most ``0.5 sqrt(2)``,
* the constant roundings of radix 3 and 5, after the shift: at most ``sqrt(2) 2^-3``,
* the twiddle, whose error is at most ``3.6 2^-16`` in magnitude (three table roundings
  and two product roundings), and the constants, at most ``2^-16`` relative:
  ``4.6 2^-16 X_max R_p 2^-C_p``.

The later passes multiply by twiddles of magnitude at most ``1 + 2^-14`` and add
``M / R_p`` values, scaled by ``2^-(C - C_p)``. So the error of ``z`` at the output is at
most

.. code-block:: text

   E_z = sum over p of (0.9 + 4.6 2^-16 X_max R_p 2^-C_p) (M / R_p) 2^-(C - C_p) 1.0005

and the error of ``x`` is at most

.. code-block:: text

   E_x = E_z 2^C / (sqrt(M) mu_avg) + (2^-14 + 0.5 / mu_avg_int) |x_ref| + 0.5

in Q4.11 LSBs per component, with ``mu_avg`` as a fraction and ``mu_avg_int`` as the
UQ0.16 integer. The relative term covers ``KN``, ``RN``, ``recip`` and the rounding of
``mu_avg``, and the last term the final ``rhu``. This is a worst case in which every
rounding adds coherently. For random data the roundings are close to independent, and the
RMS error per component is about

.. code-block:: text

   sigma_x^2 = (sum over p of (1/12 + 1/192) (M / R_p) 4^-(C - C_p)) 4^C / (M mu_avg^2) + 1/12

The unit testbench checks every output against ``E_x`` and the RMS error of each length
against ``2 sigma_x + 1``. Measured errors are printed by the testbench.
