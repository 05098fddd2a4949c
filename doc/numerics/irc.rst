MMSE-IRC numerics
=================

MMSE-IRC replaces the white noise of the MMSE filter by a noise-plus-interference
covariance estimated from the DMRS residuals of each PRB and update. We build it from
virtual columns: the estimated interference is appended to H~ as extra columns, and the
Gram, Cholesky and solve units then compute the IRC filter of the PRB's layers with their
usual steps, apart from a wider reciprocal in the Cholesky pivot stages of a set with
virtual columns. The steps below are the specification that the RTL and the bit-exact
model follow. In the RTL, ``cm_cond`` implements the conditioning steps (Virtual columns,
Residual power, Column order), and ``cm_gram``, ``cm_chol`` and ``cm_solve`` the steps
on positions (Solve and scalars, Range and word widths).

Notation is that of the conditioning and Cholesky notes (``rnd``, ``rhu``, ``sat``,
``bitlen``, ``msb``). ``NL`` is the layer count, ``NA`` the antenna count, ``L_p`` the
number of layers in the PRB's layer mask and ``K`` the PRB's ``K_p``.

Filter
------

After whitening (noise variance one on every live antenna) the received vector of an RE
is ``y = H x + i + n`` with an interference-plus-noise covariance ``R_in = I + R_I``. The
estimator writes the residuals ``e_s = y_s - H x_s`` of the 12 DMRS REs of the update, and
the block uses

.. code-block:: text

   u_g = sum of e_s over s = 0..11 with s mod K = g,      g = 0..K-1
   S_K = (1/12) sum over g of u_g u_g^H
   R   = I + gamma S_K

Group ``g`` holds ``n_g`` residuals, ``floor(12/K)`` or one more, and the ``n_g`` sum to
12. With residuals that are independent from RE to RE and share the covariance ``R_in``,
``E[u_g u_g^H] = n_g R_in``, so ``E[S_K] = R_in`` for every ``K``. ``S_12`` is the sample
covariance of the residuals. A smaller ``K`` gives ``S_K`` rank ``K`` and still spans an
interferer of rank up to ``K``, with fewer columns to carry. Note that ``R`` contains the
white noise once from ``I`` and about ``gamma`` times from ``S_K``, so the reported SINR
of a noise-limited layer is lower than the true one by up to ``10 log10(1 + gamma)`` dB.
This is a property of the estimator that software selects with ``gamma``, and the
double-precision model has the same property.

With ``V = sqrt(gamma/12) [u_0 ... u_(K-1)]`` we have ``gamma S_K = V V^H``, and with the
augmented channel ``H_a = [H, V]``

.. code-block:: text

   W_IRC = H^H (H H^H + R)^-1 = first L_p rows of (H_a^H H_a + I)^-1 H_a^H

by the matrix inversion lemma. So ``A = H_a^H H_a + I`` is the loaded Gram matrix of the
augmented channel with the usual loading of one, the layers' rows of ``A^-1 H_a^H`` are
the IRC filter, and the virtual columns act as unit-power interferers with channels
``V``. For a layer ``k`` the gain ``mu_k = 1 - [A^-1]_kk`` and the SINR formula of the
solve numerics keep their form and meaning, with ``j`` running over every column of the
set, virtual ones included. With ``R`` in place of ``I``, they give the SINR of the IRC
filter against the covariance ``R``. With ``K = 0`` or zero residuals it is the MMSE
filter.

Slot constants
--------------

``cm_ctl`` turns the descriptor's ``gamma`` code ``G`` (UQ4.12, 1 to 65,535) into the
virtual-column scale ``sqrt(gamma/12) ~ gm 2^gexp`` when it validates the slot.

#. ``x = 3 G`` (18 bits, 3 to 196,605) and ``(s, f) = rsqrt(x)`` with ``IN_W = 18``, so
   ``1/sqrt(3G) ~ s 2^-(17 + floor(f/2))``.
#. ``t = G s`` (below 2^33), which approximates ``sqrt(G/3) 2^(17 + floor(f/2))``.
#. ``b = msb(t)`` (16 to 32), ``gm = min(rhu(t, b - 15), 65535)`` and
   ``gexp = b - 39 - floor(f/2)``.

Because ``sqrt(gamma/12) = sqrt(G/3) 2^-7``, this gives ``gm`` in ``[2^15, 2^16)`` and
``gexp`` from -23 (``G = 1``) to -15 (``G = 65,535``). Over every ``G`` the relative error
of ``gm 2^gexp`` is below ``2.5e-5``. ``gm`` (16 bits) and ``gexp`` (signed 6 bits) are
kept in the slot record. With MMSE-IRC off both are zero and unused.

``cm_ctl`` puts ``K_p = min(K_max, NL - L_p, 12)`` in each PRB command, or zero when
``gamma`` or ``K_max`` is zero.

Virtual columns
---------------

``cm_cond`` forms the virtual columns of each used update of a PRB with ``K > 0`` that is
neither erased nor fallen back. It uses the residual record of the update, the whitening
factors ``r_a`` and shifts ``c_a`` of the same update's noise codes after the floor clamp
(conditioning note, steps 1 to 6), and the mask ``live_a(u)`` of the same update. All
steps are exact integer arithmetic, and a step written for a complex value applies to each
part alone.

#. Group sums of the mantissas, exact:
   ``U_ga = sum over s with s mod K = g of m_sa`` for ``g`` = 0 to ``K - 1``, where
   ``m_sa`` is the int16 mantissa of RE ``s`` and antenna ``a``. ``|U| <= 12 x 32,768``,
   20 bits signed.
#. Scaled whitening factor per antenna: ``rv_a = rhu(r_a gm, 16)`` (uint16, at most
   46,324) and ``xv_a = e_a + c_a + gexp + 16`` (-58 to 1), with ``e_a`` the residual
   exponent of antenna ``a``. ``rv_a 2^xv_a`` approximates ``2^e_a sqrt(gamma/12) /
   sigma_a``.
#. Products ``pv_ga = U_ga rv_a``, below ``2^35`` in magnitude (36 bits signed). The value
   of the virtual entry is ``pv_ga 2^xv_a`` noise standard deviations.
#. Magnitude exponent ``Lv_ga = bitlen(max(|pvI_ga|, |pvQ_ga|)) + xv_a`` where
   ``pv_ga`` is not zero.
#. Column exponent ``dexp_v,g = max(Dv_g, -4)``, with ``Dv_g`` the largest ``Lv_ga``
   over live antennas with ``pv_ga`` not zero, and ``dexp_v,g = 0`` when there is none.
   It lies in [-4, 36].
#. Mantissas ``qv_ga = sat(rnd(pv_ga, dexp_v,g - xv_a - 15))`` for live ``a`` and zero
   otherwise, Q1.15 with value ``qv 2^(dexp_v,g - 15)``. A right shift of 36 or more
   gives zero.

Steps 4 to 6 align the per-antenna exponents of the residual record to one exponent per
virtual column, as the conditioning note does for a layer column, and equilibrate the
column at the same time. The virtual columns follow the rules of the layer columns
(conditioning note, Column exponent and H~) with three differences. ``Dv_g`` is taken over
the live antennas only, because the dead mask of the update is known before the residual
record is processed. An all-zero virtual column gets ``dexp = 0`` (a layer column gets
-4), so that its loading and its share of the guard's trace equal those of an unused
position. Virtual columns add nothing to the antenna energies ``En_a``, so they never
change the dead mask, and nothing to the column norms ``N_k`` or ``nq_k``.

When every ``qv_ga`` of the set is zero after step 6, as with zero residuals or with
residuals too small to survive the scale, the set has no virtual column and ``cm_cond``
sends it as the set of MMSE-IRC off (``kv = 0``, Column order and set record). Its
``kp`` stays the PRB's ``K_p``, and ``P_res`` and ``pa`` are those of the residual record.
A zero column next to a nonzero one stays a virtual column with ``dexp = 0``.

Residual power
--------------

For every used update with a residual record, ``cm_cond`` also forms the whitened
residual power without the ``gamma`` scale, with the entry energy of the layer columns
(conditioning note, Whitened estimate):

.. code-block:: text

   wr_sa = w2 of the entry with p = m_sa r_a and x = e_a + c_a      Q.16, < 2^79
   Sres  = sum over s = 0..11 and live a of wr_sa                  Q.16, < 12 NA 2^79
   P_res = fl(rhu(Sres x 2731, 23), 30)                            UQ.8, < 2^78

``2731 2^-23`` is ``1/3072 = (1/12) 2^-8`` within a relative ``1.2e-4``. ``P_res`` is kept
as a 30-bit mantissa and a 6-bit exponent (0 to 48) and is zero for an update without a
residual record (``K = 0``, fallback or erased PRB). Nothing in it saturates, so
interference on the DMRS raises the expected power at any level. Where every residual
entry has ``L <= 7`` (parts below 128 noise standard deviations), ``Sres`` is below
``2^41`` and the exponent of ``P_res`` is zero.

With MMSE-IRC the expected power of data symbol ``l`` is

.. code-block:: text

   E_l          = sum over k in S_l of nq_k(u(l)) + max(256 x N_live(u(l)), P_res(u(l)))
   (em_l, ee_l) = fl(E_l, 32)

with ``N_live`` the popcount of ``live`` and every term taken by its value. With
``P_res = 0`` this is the base rule bit for bit.

For the report, the residual power per live antenna of the set is
``pa = min(floor(256 x P_res / N_live), 2^32 - 1)`` (UQ16.16) with the value of
``P_res``, and zero when ``N_live`` is zero or no residual was read. ``P_res`` has a
nonzero exponent exactly when it is ``2^30`` or more, and then ``pa`` saturates because
``N_live <= 64``. Otherwise the RTL forms the exact quotient of the mantissa with a
64-entry table of ``ceil(2^46 / N)``, which gives the exact floor for every dividend below
``2^40``. ``pa`` of an update that the PRB does not use is zero.

Widths of the virtual path
--------------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Width
   * - ``t = G s``
     - ``< 2^33``
     - 33 unsigned
   * - ``gm``, ``gexp``
     - ``[2^15, 65535]``, -23 to -15
     - 16 unsigned, 6 signed
   * - ``U_ga``
     - ``|U| <= 12 x 32,768``
     - 20 signed
   * - ``r_a gm``
     - ``< 46,325 x 2^16 < 2^32``
     - 32 unsigned
   * - ``rv_a``
     - at most 46,324
     - 16 unsigned
   * - ``pv_ga``
     - ``< 2^35``
     - 36 signed
   * - ``xv_a``, ``Lv_ga``, ``Dv_g``
     - -58 to 1, -57 to 36
     - 8 signed
   * - ``dexp_v,g``
     - -4 to 36
     - 8 signed
   * - ``qv_ga``
     - ``[-32767, 32767]``
     - 16 signed
   * - ``wr_sa``
     - ``< 2^79``
     - 79 unsigned
   * - ``Sres``
     - ``< 12 NA 2^79`` (``2^88.6`` at 64 antennas)
     - 89 unsigned
   * - ``Sres x 2731``
     - ``< 2^100.01``
     - 101 unsigned
   * - ``rhu(Sres x 2731, 23)``
     - ``< 2^78``
     - 78 unsigned
   * - ``P_res``
     - mantissa ``< 2^30``, exponent 0 to 48
     - 30 and 6 unsigned
   * - ``pa``
     - saturated at ``2^32 - 1``
     - 32 unsigned

Column order and set record
---------------------------

A set with ``kv > 0`` has its columns (positions) in this order:

* Positions ``0`` to ``L_p - 1`` hold the layers of the layer mask in ascending index,
  each with its base H~ column and ``dexp_k``.
* Positions ``L_p`` to ``L_p + K - 1`` hold virtual columns ``g = 0`` to ``K - 1``, with
  ``qv`` and ``dexp_v,g``.
* Positions ``L_p + K`` to ``NL - 1`` are unused, with a zero column and ``dexp = 0``.

A set with ``kv = 0`` keeps the base order, where position ``k`` is layer ``k``. This
includes the sets of a fallen-back PRB, erased sets and sets whose virtual columns are all
zero, whose ``cmap`` is therefore the identity. The set record adds these fields, which
travel with ``info`` from ``cm_cond`` to ``cm_solve``:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - ``cmap``
     - ``NL`` x 4
     - layer at position ``k`` for ``k < L_p`` and zero above, or the identity with
       ``kv = 0``
   * - ``kv``
     - 4
     - ``K`` used by the set: ``K_p``, or 0 on fallback, for an erased set and when every
       virtual column is zero
   * - ``kp``
     - 4
     - ``K_p`` from the PRB command
   * - ``fb``
     - 1
     - the PRB fell back after a residual read error

The position mask is ``layer_mask`` when ``kv = 0`` and the low ``L_p + kv`` bits
otherwise. ``cm_gram`` uses it where the Gram numerics use ``layer_mask``, and positions
outside it get a one on the diagonal. The loading of a position in the mask is

.. code-block:: text

   load_k = 2^(22 - 2 clamp(dexp_k, -4, 7))      layer positions (k < L_p, or kv = 0)
          = 2^(22 - 2 clamp(dexp_k, -4, 10))     virtual positions

so a virtual column keeps the loading of one noise variance up to whitened entries of
1,024 (Range, below). ``cm_chol`` works on positions, with the pivot reciprocal that
``kv`` selects (Range and word widths).
The Cholesky factors positions in order, so when a residual collapses onto a layer's
column it is the virtual column's pivot that fails, never the layer's.

Solve and scalars
-----------------

``cm_solve`` runs the substitutions and the per-layer scalars of the solve numerics over
positions, with ``j`` in every sum running over all ``NL`` positions. The loading
``lam_j`` of a virtual position is its applied loading in noise units like a layer's, and
a virtual column whose ``dexp`` is above 10 therefore has ``omg_j > 0`` and enters the
SINR formula through ``t_kj``. The modulation of position ``k < L_p`` is that of the owner
of layer ``cmap[k]``.

Writes with ``kv > 0``:

* The W row, ``wexp`` and scalars of position ``k < L_p`` are written to layer
  ``cmap[k]``.
* Every layer outside the layer mask gets zero W mantissas and every scalar field zero,
  as in an erased set.
* Virtual and unused positions are computed and not written.
* The drop flag of position ``k < L_p`` is the drop flag of layer ``cmap[k]``. The number
  of dropped virtual columns is the popcount of the drop flags of positions ``L_p`` to
  ``L_p + kv - 1``. It flags no layer, and its column stays in ``A``, so the layers still
  reject the part of the interference that it carries up to the raised loading.

With ``kv = 0`` every write is that of the base order and arithmetic. ``sol_rpt`` adds
``kp``, ``fb`` and the dropped virtual count of each set, and ``cond_rpt`` adds ``pa`` of
each used update.

A set whose virtual columns are all zero reaches the W path with ``kv = 0`` (Virtual
columns), and the W path computes every set with ``kv = 0`` in the base order with the
reciprocal of ``cm_recip``. Its W rows, row exponents and scalars, and so its LLRs, are
then those of MMSE-IRC off bit for bit, guard reruns included.

Range and word widths
---------------------

The augmented matrix is worse conditioned than the base's. With rank-4 interference 30 dB
over noise, ``K = 12`` and four correlated layers at 30 dB SNR, the condition number of
``A`` in noise units has a median of 48 dB, where the base derivation stops at a Gram
condition of 30 dB. We size the words for an augmented condition number ``kappa`` of 50
dB (``2^16.6``).

The Cholesky note bounds the computed factor as the exact factor of ``A + dA``, where
every update adds at most ``eps |l_ik| |l_jk|`` from the reciprocal cell and half an LSB
from rounding. For position ``k`` this moves the pivot ``d_k`` by about
``eps (A_kk - d_k)``, so the relative pivot error is about ``eps rho_k`` with
``rho_k = A_kk / d_k``, the position's diagonal over its exact pivot. ``rho_k`` is at
most ``kappa``. A spurious pass-1 failure needs ``eps rho_k`` near one half, and the
SINR of a layer inherits the pivot errors of the later positions that cancel against it.

* Layers come first, so their ``rho_k`` are those of plain MMSE on the layers' own
  channels, which the base numerics cover.
* A virtual column whose interference lies outside the span of the earlier positions
  has an exact pivot of at least about ``1 + gamma n_g (N_live - k) / 12`` in noise units
  (its loading plus the noise that the earlier columns cannot explain), against a
  diagonal of about ``1 + gamma n_g N_live (1 + I) / 12``, with ``I`` the interference
  power per antenna. So ``rho_k <= (1 + I) N_live / (N_live - k)``, 37 dB for rank 4 at
  30 dB (``I`` = 4,000), 64 live antennas and ``k = 15``. With the reciprocal of
  ``cm_recip`` (``eps = 2^-16.46``) the pivot error stays below 7%.
* A virtual column that collapses onto the span of earlier positions, as when a residual
  equals a layer's channel, has an exact pivot equal to its loading, and ``rho_k`` is the
  column's whole energy over the loading, 37 to 52 dB with a 30 dB layer. Its pivot stays
  above the guard floor, so it is not dropped, and the layer's SINR then rests on that
  pivot. This case sets the width of the reciprocal.

A 0.3 dB bound needs relative errors below 7% in ``[A^-1]_kk``, so ``eps kappa`` must stay
well below 0.07 at 50 dB, that is ``eps`` near ``2^-22`` or below. A second Newton step in
the reciprocal of the pivot stages gives ``2^-23`` over the mantissa, and the other words
keep their widths.

.. list-table::
   :header-rows: 1

   * - Word
     - Base
     - With MMSE-IRC
     - Reason
   * - Reciprocal of the pivot stages
     - UQ1.17, ``eps = 2^-16.46``
     - UQ1.23, ``eps = 2^-23`` over the mantissa, for ``kv > 0``
     - collapsed virtual columns
   * - Update product ``P y`` and its shift
     - int65 x 18 bits, shift ``17 + e``
     - int65 x 24 bits (below ``2^87``), shift ``23 + e`` (25 to 53), for every set
     - follows the reciprocal
   * - Loading clamp of virtual positions
     - ``dexp <= 7``, loading at least ``2^-14``
     - ``dexp <= 10``, loading at least ``2^-20`` (4 LSBs, the pivot clamp)
     - virtual entries up to 1,024 noise standard deviations keep a loading of one
   * - Gram accumulator, ``A``, Schur entries, ``L``
     - 40 bits, int32 F22
     - unchanged
     - virtual columns are Q1.15 columns, and every pivot stays at or above ``2^-20``
   * - Reciprocal square root, ``1/l_kk``
     - UQ1.17, uint32 F20 up to ``2^10``
     - unchanged
     - its error is a column gain, and widening it changes no result in the experiment
   * - Forward and back vectors, ``M``
     - int32 F20 and F16
     - unchanged
     - the solve bounds hold for any pivot of at least ``2^-20``

The pivot stages compute the wide reciprocal from ``y1``, the ``y`` of ``cm_recip``
(steps 1 to 3), with the same normalized mantissa ``fn``:

#. ``t2 = fn y1`` (below ``2^41``) and ``u2 = 2^41 - t2`` (positive, 41 bits).
#. ``y = min(rhu(y1 u2, 34), 2^23)``, so ``1/x ~ y 2^-(23 + e)``.

Over every 24-bit mantissa the relative error of ``y`` is at most ``1.2e-7`` (``2^-23``),
and the bits of ``x`` below its top 24 add up to ``2^-23`` more.

Only a set with virtual columns (``kv > 0`` in its set record) uses ``y``. Every other
set uses ``y1 2^6`` in its place, which gives the update
``T = sat32(rhu(P y1_k, 17 + e_k))`` bit for bit with the shift ``23 + e_k``, so base
sets and their tests follow the base numerics exactly. A set whose virtual columns all
vanish after the scale and alignment is sent with ``kv = 0`` (Virtual columns), so a set
with zero residuals equals MMSE-IRC off. ``cm_solve`` uses ``cm_recip`` for every set.

The virtual loading clamp is the largest that the F22 format allows without touching
the pivot clamp: ``dexp = 10`` gives ``load_k = 4``, which equals the clamp of 4 LSBs.
With the layers' clamp of 7, a virtual column with entries above 128 would carry up to 64
times the noise as loading, which costs up to 0.57 dB at ``gamma = 16`` and 0.15 dB in
the 4-layer build (table below). The largest eigenvalue of ``A_e`` stays below
``NL x 128 + 256`` and the smallest is at least ``2^-20``, so the condition number of an
IRC set in equilibrated units stays below ``2^32`` (``2^26`` in the base).

The guard keeps its floor ``max(load_k >> 1, 4)``, which for a virtual position at the
clamp equals its loading. Its pass-3 proof holds unchanged: it needs the diagonal below
511, which Q1.15 virtual columns with a loading of at most 256 keep, and a smaller
``eps`` only widens its margin. With the wide reciprocal a spurious pass-1 failure needs
``rho_k`` near ``2^21`` (63 dB).

Pipeline cost
~~~~~~~~~~~~~

Every stage stays within 2,500 ps if each product is registered before its sum, as in
``cm_recip`` and ``cm_rsqrt``. The pivot stages fold the subtraction of each Newton step
into the sum after the next product and take the pivot clamp into the normalization
cycle, so both reciprocals are ready 7 cycles after the pivot enters a stage (Cholesky
and solve, Cholesky pipeline). The ``P y`` product takes two chunks of partial products
with an 18-bit and with a 24-bit ``y`` alike. A set without virtual columns takes
``y1 2^6`` from the same stage register, so every set sees the same delays.

.. list-table::
   :header-rows: 1

   * - Figure
     - Without virtual columns
     - With virtual columns
     - Budget
   * - Cholesky pass latency
     - 224 cycles
     - 224 cycles
     - 224
   * - W latency, H~ set to commit
     - 592 cycles
     - 592 cycles
     - 640
   * - W interval
     - 85 cycles
     - 85 cycles
     - 128

Each figure is measured by ``wpath_unit_prod`` (``make test``), on isolated sets for the
latencies and on sets sent back to back for the interval.

Accuracy
~~~~~~~~

The figures below come from the experiment script that sizes the words. The bit-exact
model's figures against the double IRC model are those of ``make accuracy-irc`` in the
test plan (Results). The script runs the Gram, Cholesky and solve steps above in integers at 16 positions and 64
antennas (4 and 8 in the small build), with the layer and virtual columns quantized by
the column rule of ``cm_cond``. It takes the SINR in double precision from the integer
``M`` and the applied loading instead of running the scalar pipeline, and it compares
with double-precision IRC on the unquantized channel and virtual columns with a loading
of one. Residuals are ``e_s = G z_s + n_s`` with i.i.d. Rayleigh interferers ``G``,
unbiased by construction. The range draws SNR from -5 to 30 dB, rank 1 to 4 at 0 to 30
dB, ``K`` from 1 to 12 within the free room, 1 to 12 layers, i.i.d. or correlated layer
channels, and ``gamma`` of 1 or, in 40% of trials, from 1/16 to 16.

.. list-table::
   :header-rows: 1

   * - Case
     - Trials
     - Base words
     - IRC words
   * - IRC range, 16 layers, 64 antennas
     - 2,000 and 3,000
     - 0.045 dB, no rerun
     - 0.047 dB, no rerun, largest condition 57 dB
   * - IRC range, 4 layers, 8 antennas
     - 1,000
     - 0.154 dB, no rerun
     - 0.006 dB, no rerun
   * - Finding I3: 4 layers, ``K = 12``, rank 4 at 30 dB, 30 dB SNR, correlation 0.95
       at both ends (condition 48 dB median, 54 dB largest)
     - 300
     - 0.018 dB, no rerun
     - 0.017 dB, no rerun
   * - As I3 with ``gamma = 16`` and ``K`` from 1 to 12
     - 200 and 300
     - 0.57 dB (3 of 200 trials above 0.3 dB)
     - 0.054 dB
   * - As I3 with 12 or 16 live antennas
     - 200 each
     - 0.025 dB, no rerun
     - 0.020 dB, no rerun
   * - Residual equal to layer 0's channel (finding I2), ``K`` = 1, 4, 12
     - 200 each
     - up to 7.4 dB, 65% to 80% of trials above 0.3 dB, and one layer reported at SINR
       0 for ``K`` = 1 and for ``K`` = 4
     - 0.115 dB, no rerun, no virtual column dropped
   * - As I2 with noise in the residuals, ``K`` = 1, 12
     - 200 each
     - 0.78 dB
     - 0.012 dB
   * - As I2 with ``gamma`` = 2, 4 and 16, ``K`` = 1 (condition 52, 54 and 60 dB
       median)
     - 150 each
     - not run
     - 0.23, 0.48 and 2.4 dB

Each entry is the largest per-layer SINR difference over the layers of every trial.
Where two trial counts are given, the first is for the base words. Up to the last
row, a wider ``A`` (F26 or F28) changes no figure by more than 0.001 dB, and a wider
reciprocal square root changes none.

The last row lies beyond the 50 dB bound, and there the error grows as ``eps kappa``. A
collapsed virtual column stays within 0.3 dB up to a condition of about 52 dB, that is up
to ``gamma = 2`` for a residual equal to a 30 dB layer. At 60 dB (``gamma = 16``) the same
experiment reaches 0.14 dB only with both F28 words for ``A``, the Schur entries and ``L``
(38 bits) and a 30-bit reciprocal taken on the whole pivot. The 30-bit reciprocal with
F22 words leaves 2.3 dB, and F28 words with the 24-bit reciprocal 2.6 dB. We do not take
them, because they widen every product of the three arrays for a case outside the range of
the requirements, where a layer is nulled by its own residual anyway.
