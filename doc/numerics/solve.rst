Substitution and per-layer scalars
==================================

``cm_solve`` turns the factor ``L`` of the equilibrated matrix ``A_e`` into the
equilibrated inverse ``A_e^-1`` and the combiner ``W = D^-1 A_e^-1 Hm^H``, with
``D = diag(2^dexp_k)`` and ``Hm`` the H~ mantissas. We run two substitutions over the
same 80 columns: forward with ``L``, then back with ``L^H``. The first ``NL`` columns are
scaled unit vectors and give ``A_e^-1``, the next ``NA`` columns are the antenna
columns of ``Hm^H`` and give ``W``. The inverse comes out first, so the row exponents
of ``W`` and all per-layer scalars are known before the first ``W`` column is written.

Notation (``rhu``, ``sat``, ``msb``, F-formats) is that of the Cholesky numerics. ``n``
is ``NL`` and ``NA`` the antenna count.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Bound
   * - ``l_ij``, ``l_kk``
     - int32, F22
     - from ``cm_chol``
   * - ``r_k = 1/l_kk``
     - uint32, F20
     - at most ``2^10``
   * - forward vector ``v`` (partial sums and ``y``)
     - int32 I and Q, F20
     - ``|y| <= 2`` on every column, partial sums below ``2^9``
   * - back vector ``w`` (partial sums and ``x``)
     - int32 I and Q, F16
     - ``|x_k| <= sqrt(2 [A_e^-1]_kk) <= 2^11``
   * - ``M_kj``, output of unit column ``j``
     - int32 I and Q, F16
     - ``[A_e^-1]_kj = M_kj 2^c_j``
   * - ``N_kj``
     - int27 I and Q, F24
     - ``|N_kj| <= 2`` (``Lam_e``-weighted inverse)
   * - W mantissa
     - int16 I and Q, Q1.15
     - per layer row exponent ``wexp_k``
   * - ``mu_k``
     - uint16, UQ0.16
     - at most ``65535``
   * - ``SINR_k``
     - uint32, UQ20.12 linear
     - saturates at ``2^20 - 2^-12`` (60.2 dB)
   * - ``v_k``
     - uint24, UQ0.24
     - saturates at ``1 - 2^-24``

Columns
-------

The columns enter in this order, one per cycle.

#. Unit column ``j`` for ``j = 0 .. n-1``: entry ``j`` is ``2^(20 - c_j)`` (real), every
   other entry zero. The scale is ``c_j = min(max(floor((22 - msb(load_j)) / 2), 0), 10)``
   and ``c_j = 10`` when ``load_j = 0``. It makes ``2^-2c_j`` lie within a factor of two
   of ``load_j 2^-22``, which bounds ``||y||^2 = [A_e^-1]_jj 2^-2c_j`` by 2.
#. Antenna column ``a`` for ``a = 0 .. NA-1``: entry ``k`` is ``conj(m_ak) 2^5``, with
   ``m_ak`` the Q1.15 H~ mantissa of antenna ``a`` and layer ``k``
   (``I = m_I 2^5``, ``Q = -m_Q 2^5``). A masked antenna has a zero row.

Idle cycles separate the two groups (four at 64 antennas). They carry no column and change
no value.

Forward substitution
--------------------

For each column, with ``v`` loaded as above and ``k = 0 .. n-1`` in order:

* ``y_k = sat32(rhu(v_k r_k, 20))`` per component, and ``v_k`` is replaced by ``y_k``.
* For ``i > k``: ``v_i = sat32(v_i - rhu(l_ik y_k, 22))`` per component, where the
  complex product is exact (``I = l_I y_I - l_Q y_Q``, ``Q = l_I y_Q + l_Q y_I``).

Then ``w_i = rhu(y_i, 4)`` moves the vector to F16.

Back substitution
-----------------

For ``k = n-1`` down to ``0``:

* ``x_k = sat32(rhu(w_k r_k, 20))`` per component, and ``w_k`` is replaced by ``x_k``.
* For ``i < k``: ``w_i = sat32(w_i - rhu(conj(l_ki) x_k, 22))`` per component
  (``I = l_I x_I + l_Q x_Q``, ``Q = l_I x_Q - l_Q x_I``).

The result of unit column ``j`` is ``M_kj = x_k``. The result of antenna column ``a`` is
``x_k(a)``, with ``W[k][a] = x_k(a) 2^(-16 - dexp_k)``.

W rows
------

The row exponent comes from the bound ``|x_k(a)|^2 <= [A_e^-1 G_e A_e^-1]_kk <=
[A_e^-1]_kk``, which holds because ``G_e <= A_e``.

#. ``p_k = max(Re M_kk, 1)`` and ``q_k = msb(p_k)``.
#. ``s_k = ceil((q_k + 1 + c_k) / 2) - 7``, in ``[-6, 14]``.
#. ``wexp_k = sat8(s_k - 1 - dexp_k)``.
#. For every antenna, ``m = sat16(rhu(x_k(a), s_k))`` per component when ``s_k >= 0``,
   and ``m = sat16(x_k(a) 2^-s_k)`` otherwise.

Then ``W[k][a] = m 2^-15 2^wexp_k``, and the mantissa stays below one except for the
rounding at the bound, which the saturation covers.

Per-layer scalars
-----------------

With ``Lam_e = diag(load 2^-22)`` the loading applied in equilibrated units and
``Lam = Lam_e D^2`` the same loading in noise units (``s2 = 1``), the gain and SINR of
layer ``k`` are

* ``mu_k = 1 - Lam_e,k [A_e^-1]_kk``,
* ``SINR_k = Lam_k mu_k^2 / (mu_k (1 - mu_k) + sum over j != k of (Lam_j - 1) t_kj)``,
* ``t_kj = Lam_e,k Lam_e,j |[A_e^-1]_kj|^2``,

which is the architecture's formula with ``[A^-1]_kj = [A_e^-1]_kj / (d_k d_j)``
substituted and multiplied through by ``Lam_e,k``. When no loading was raised, every
``Lam_j`` is one and ``SINR_k = mu_k / (1 - mu_k)``. The error variance is
``v_k = mu_k^2 / SINR_k``, which is the denominator divided by ``Lam_k``.

The integer steps, for each layer ``k`` (``j`` runs over all layers unless stated):

#. ``N_kj = sat27(M_kj 2^(8 - c_k))`` per component, a left shift when ``c_k <= 8`` and
   ``rhu(M_kj, c_k - 8)`` otherwise. ``N_kj`` is ``2^-c_k 2^-c_j [A_e^-1]_kj`` in F24.
#. ``kap_j = load_j 2^(2 c_j - 6)`` (left shift, or ``rhu`` for a negative exponent),
   F16, at most 27 bits. It is ``Lam_e,j 2^(2 c_j)`` and lies in ``[0.5, 2)`` unless
   ``c_j`` is clamped.
#. ``alpha_k = min(max(rhu(kap_k Re N_kk, 16), 0), 2^24)``, F24, which is
   ``1 - mu_k``.
#. ``m24_k = 2^24 - alpha_k`` and ``mu_k = min(rhu(m24_k, 8), 65535)``, UQ0.16.
#. ``lam_k = usat32(load_k 2^(2 dexp_k - 6))``, F16: a left shift for a non-negative
   exponent (``2^32 - 1`` from an exponent of 32 up when ``load_k > 0``), ``rhu`` for a
   negative one, and zero when the right shift is above 32 or ``load_k = 0``. Then
   ``omg_k = max(lam_k - 2^16, 0)``.
#. ``tp_kj = usat32(rhu((N_kj,I^2 + N_kj,Q^2) kap_j, 40))`` for ``j != k``, F24.
#. ``I_k = usat48(rhu(usat52(sum over j != k of rhu(omg_j tp_kj, 16)) kap_k, 16))``, F24.
#. ``den_k = usat48(rhu(m24_k alpha_k, 24) + I_k)``, F24.
#. ``num_k = rhu(rhu(m24_k^2, 24) lam_k, 16)``, F24, at most 41 bits.
#. SINR, UQ20.12: zero when ``num_k = 0``; ``2^32 - 1`` when ``den_k = 0`` and
   ``num_k > 0``; otherwise ``(y, e) = recip(den_k)`` with ``IN_W = 48`` and
   ``SINR_k = usat32(rhu(num_k y, 5 + e))``.
#. Error variance, UQ0.24: ``2^24 - 1`` when ``lam_k = 0``; otherwise
   ``(y, e) = recip(lam_k)`` with ``IN_W = 32`` and
   ``v_k = min(rhu(den_k y, 1 + e), 2^24 - 1)``.
#. Unbias: when ``mu_k = 0`` both fields are zero. Otherwise
   ``(y, e) = recip(mu_k)`` with ``IN_W = 16``, ``u = rhu(y, 2)``, and
   ``unb_k = u, uexp_k = 16 - e`` when ``u < 2^15``, or ``unb_k = 2^14,
   uexp_k = 17 - e`` when ``u = 2^15``. The value ``unb 2^(uexp - 15)`` approximates
   ``1/mu``.
#. LLR multiplier and shift from ``SINR_k`` and the layer's modulation (next section).
#. ``drop_k`` as defined under "Dropped layers" below.

An erased set writes every scalar as zero and no W column. The report of a set on
``sol_rpt`` carries the ``SINR``, ``mu`` and ``drop`` fields exactly as written with the
scalars, so an erased set reports zeros.

LLR multiplier
--------------

The target is ``llr_mult 2^-llr_shift ~ 4 SINR / norm 2^-11 = SINR / (512 norm)``,
with ``SINR = S 2^-12`` the linear value of the UQ20.12 field ``S``.
The modulation of layer ``k`` is ``CM_AR_MOD`` of allocation ``owner_k`` in the set's
table bank (bank from the tag, owner from ``info``). The constant ``1/norm`` is
``cn 2^-(16 + sn)``:

.. list-table::
   :header-rows: 1

   * - Modulation
     - norm
     - ``cn``
     - ``sn``
   * - pi/2-BPSK, QPSK (and any other code)
     - 2
     - 32768
     - 0
   * - 16QAM
     - 10
     - 52429
     - 3
   * - 64QAM
     - 42
     - 49932
     - 5
   * - 256QAM
     - 170
     - 49345
     - 7

With ``S = SINR_k``:

#. ``S = 0`` gives ``llr_mult = 0`` and ``llr_shift = 31``.
#. ``e = msb(S)``, ``sh = floor(S 2^(15 - e))`` (in ``[2^15, 2^16)``), ``P = sh cn``.
#. When ``P >= 2^31``: ``m = rhu(P, 16)`` and ``z = 36 + sn - e``. Otherwise
   ``m = rhu(P, 15)`` and ``z = 37 + sn - e``.
#. When ``m = 2^16``: ``m = 2^15`` and ``z = z - 1``.
#. When ``z > 31``: ``m = rhu(m, z - 31)`` and ``z = 31``.
#. ``llr_mult = m``, ``llr_shift = z``.

``z`` is at least 6. With ``sn = 0`` the product stays below ``2^31`` and ``m`` below
``2^16``, so ``z = 37 - e >= 6``, and with ``sn >= 3`` it is at least ``36 + 3 - 31 - 1
= 7``. The demapper takes any shift from 0 to 31, so the full SINR range keeps its
meaning there.

Transform-precoded layers get the same fields.

Dropped layers
--------------

``drop_k`` is set when ``cm_chol`` drops layer ``k`` at the pivot guard, or when the
layer's LLR scale turns every input of the demapper into a zero LLR:

.. code-block:: text

   llr_mult_k * Dmax  <  2^(llr_shift_k - 1)

``Dmax`` is the largest ``|D|`` of the demapper numerics for the layer's modulation
(``CM_AR_MOD`` as above), taken over symbol components from -32768 to 32768. The
demapper rounds ``D llr_mult`` by ``llr_shift`` bits, or by three more on a de-weighted
symbol, so every product then rounds to zero. Components limited to 32767 give the same
test, so a layer that misses it has an input with a nonzero LLR.

.. list-table::
   :header-rows: 1

   * - Modulation
     - ``Dmax``
     - Equivalent SINR test
   * - pi/2-BPSK
     - 370720
     - ``SINR_k < 6``
   * - QPSK (and any other code)
     - 185360
     - ``SINR_k < 12``
   * - 16QAM
     - 812592
     - ``SINR_k < 13``
   * - 64QAM
     - 3299456
     - ``SINR_k < 14``
   * - 256QAM
     - 13212992
     - ``SINR_k < 14``

Only ``llr_shift = 31`` can meet the test, because below it ``llr_mult`` is at least
``2^15``. The SINR column lists the codes of the UQ20.12 field for which the steps of the
LLR multiplier meet the test. The codes come from running those steps over every code
below ``2^16``, and the RTL uses this form. A layer with ``mu_k = 0`` always meets the
test, because ``m24_k < 2^7`` gives ``num_k = 0``, so ``SINR_k = 0`` and ``llr_mult = 0``.
Every layer outside the set's layer mask has a zero H~ column and gain 0, so it is flagged
as well. No allocation reads the flags of those layers.

The drop changes no other scalar. ``mu_k``, ``SINR_k`` and the rest of the layer's fields
and W row are written as computed, the ``SINR`` and ``mu`` fields of ``sol_rpt`` carry
them unchanged, and its ``drop`` field is the OR of the two causes. A layer dropped for
its LLR scale therefore enters the report means exactly like a layer dropped by the
guard.

Sets with virtual columns
-------------------------

With ``kv > 0`` the substitutions and the scalars run over positions exactly as above,
with ``j`` in every sum running over all ``NL`` positions and the virtual positions
included. The position of layer ``l`` in the mask is the number of mask bits below ``l``,
because ``cm_cond`` places the layers in ascending order, and position ``k < L_p`` holds
layer ``cmap[k]``. The modulation of position ``k < L_p`` is that of ``owner`` of layer
``cmap[k]``.

* The W row, ``wexp`` and every scalar of position ``k < L_p`` are written for layer
  ``cmap[k]``, and its guard drop flag (``drop`` of the Cholesky head, by position) is
  ORed into that layer's ``drop``.
* A layer outside the mask gets zero W mantissas and zero scalars with ``drop`` set. Its
  LLR multiplier is zero, so the LLR-scale rule above drops it, as in a set without
  virtual columns where its gain is zero.
* Virtual and unused positions are computed and never written.
* ``sol_rpt_vdrop`` is the number of guard drop flags on positions ``L_p`` to
  ``L_p + kv - 1``. Such a flag marks no layer.

With ``kv = 0`` every write is that of the base order, and ``sol_rpt_vdrop`` is zero.
``sol_rpt`` carries the whole set record, so the writer finds ``kp`` and ``fb`` there.

Error bound
-----------

The substitutions keep 20 fraction bits forward and 16 back. For the antenna columns
``G_e >= h^H h`` gives ``||y|| <= 1``, and for the unit columns the scale ``c_j`` gives
``||y|| <= sqrt(2)``, so the forward values use at most 12 of the 31 magnitude bits.
Back values are bounded by ``sqrt(2 [A_e^-1]_kk)``, at most ``2^11`` for a pivot of at
least ``2^-20``. Partial sums can exceed the final values only through cancellation and
saturate, never wrap.

The accuracy of ``mu_k`` is set by ``M_kk``. ``Re M_kk`` is ``alpha_k 2^(16 + c_k)`` in
LSBs up to a factor of two, so at 40 dB post-equalization SINR and ``c_k = 5`` it still
holds about 200 LSBs, and ``alpha_k`` is within 0.5 % (0.02 dB). At 48 dB, which one
layer reaches at 30 dB input SNR over 64 antennas, it holds about 32 LSBs, and the half-LSB
rounding is 1.6 % (0.07 dB). Above that the resolution of ``M_kk``, not the SINR field,
limits the reported SINR, which keeps rising up to its saturation at 60.2 dB. The
reciprocal cells add ``2^-16`` relative.

The double-precision model computes MMSE for the same whitened channel and compares
``SINR_k`` in dB. We require a difference below 0.3 dB for input SNR from -5 to 30 dB
and Gram condition numbers up to 30 dB, for every layer that is not dropped. The
integer model and the RTL agree bit for bit on ``W``, the scalars and the tags.

.. list-table:: Measured with the bring-up models (Gram, Cholesky and solve in integers,
   H~ quantized to Q1.15 with one exponent per column)
   :header-rows: 1

   * - Build
     - Trials
     - Largest SINR difference to double MMSE
   * - 4 layers, 8 antennas
     - 100, SNR -5 to 30 dB, Gram condition 0 to 30 dB
     - 0.007 dB reported, below 0.001 dB for the SINR that the integer W achieves
   * - 16 layers, 64 antennas
     - 20, same ranges
     - 0.025 dB reported, 0.006 dB achieved
