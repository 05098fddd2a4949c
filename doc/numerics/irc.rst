MMSE-IRC numerics
=================

MMSE-IRC replaces the white noise of the MMSE filter by a noise-plus-interference
covariance estimated from the DMRS residuals of each PRB and update. We build it from
virtual columns: the estimated interference is appended to H~ as extra columns, and the
Gram, Cholesky and solve units then compute the IRC filter of the PRB's layers without
any change to their arithmetic. The RTL of this release does not implement MMSE-IRC yet
and ignores descriptor words 12 to 14. The steps below are the specification that the
RTL and the bit-exact model will follow.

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
filter against the covariance ``R``. With ``K = 0`` or zero residuals ``A`` is the base
matrix.

Slot constants
--------------

``cm_ctl`` turns the descriptor's ``gamma`` code ``G`` (UQ4.12, 1 to 65,535) into the
virtual-column scale ``sqrt(gamma/12) ~ gm 2^gexp`` when it validates the slot.

#. ``x = 3 G`` (18 bits, 3 to 196,605) and ``(s, f) = rsqrt(x)`` with ``IN_W = 18``, so
   ``1/sqrt(3G) ~ s 2^-(17 + floor(f/2))``.
#. ``t = G s`` (below 2^34), which approximates ``sqrt(G/3) 2^(17 + floor(f/2))``.
#. ``b = msb(t)`` (16 to 33), ``gm = min(rhu(t, b - 15), 65535)`` and
   ``gexp = b - 39 - floor(f/2)``.

Because ``sqrt(gamma/12) = sqrt(G/3) 2^-7``, this gives ``gm`` in ``[2^15, 2^16)`` and
``gexp`` from -23 (``G = 1``) to -15 (``G = 65,535``). Over every ``G`` the relative
error of ``gm 2^gexp`` is below ``2.5e-5``. ``gm`` (16 bits) and ``gexp`` (signed 6 bits) are kept in the slot
record. With MMSE-IRC off both are zero and unused.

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
   46,325) and ``xv_a = e_a + c_a + gexp + 16`` (-58 to 1), with ``e_a`` the residual
   exponent of antenna ``a``. ``rv_a 2^xv_a`` approximates ``2^e_a sqrt(gamma/12) /
   sigma_a``.
#. Products ``pv_ga = U_ga rv_a``, below ``2^35`` in magnitude (36 bits signed). The value
   of the virtual entry is ``pv_ga 2^xv_a`` noise standard deviations.
#. Magnitude exponent ``Lv_ga = bitlen(max(|pvI_ga|, |pvQ_ga|)) + xv_a`` where
   ``pv_ga`` is not zero.
#. Column exponent ``dexp_v,g = max(Dv_g, -4)``, with ``Dv_g`` the largest ``Lv_ga``
   over live antennas with ``pv_ga`` not zero, and ``dexp_v,g = -4`` when there is none.
   It lies in [-4, 36].
#. Mantissas ``qv_ga = sat(rnd(pv_ga, dexp_v,g - xv_a - 15))`` for live ``a`` and zero
   otherwise, Q1.15 with value ``qv 2^(dexp_v,g - 15)``. A right shift of 36 or more
   gives zero.

The virtual columns follow the rules of the layer columns (conditioning note, Column
exponent and H~) with two differences. ``Dv_g`` is taken over the live antennas only,
because the dead mask of the update is known before the residual record is processed.
Virtual columns add nothing to the antenna energies ``En_a``, so they never change the
dead mask, and nothing to the column norms ``N_k`` or ``nq_k``.

Residual power
--------------

For every used update with a residual record, ``cm_cond`` also forms the whitened
residual power without the ``gamma`` scale, with the Q.8 rule of the layer columns:

.. code-block:: text

   vr_sa = sat(rnd(m_sa r_a, -(e_a + c_a + 8)))             Q.8, each part
   Sres  = sum over s = 0..11 and live a of (vrI_sa^2 + vrQ_sa^2)     Q.16, < 2^41
   P_res = min(rhu(Sres x 2731, 23), 2^32 - 1)             UQ24.8

``2731 2^-23`` is ``1/3072 = (1/12) 2^-8`` within a relative ``1.2e-4``. ``P_res`` is zero
for an update without a residual record (``K = 0``, fallback or erased PRB). A part that
saturates at 32,767 (128 noise standard deviations, 42 dB) makes ``P_res`` low, which only
lowers the expected power towards the base rule.

The expected power of data symbol ``l`` becomes

.. code-block:: text

   epow_l = min(2^32 - 1, sum over k in S_l of nq_k(u(l)) + max(256 x N_live(u(l)), P_res(u(l))))

with ``N_live`` the popcount of ``live``. With ``P_res = 0`` this is the base rule bit for
bit.

For the report, the residual power per live antenna of the set is
``pa = min(floor(256 x P_res / N_live), 2^32 - 1)`` (UQ16.16), and zero when ``N_live``
is zero or no residual was read. The quotient is exact; the RTL can form it with a
64-entry table of ``ceil(2^46 / N)``, which gives the exact floor for every dividend below
``2^40``.

Column order and set record
---------------------------

A set with ``K > 0`` has its columns (positions) in this order:

* positions ``0`` to ``L_p - 1``: the layers of the layer mask in ascending index, each
  with its base H~ column and ``dexp_k``;
* positions ``L_p`` to ``L_p + K - 1``: virtual columns ``g = 0`` to ``K - 1``, with
  ``qv`` and ``dexp_v,g``;
* positions ``L_p + K`` to ``NL - 1``: unused, zero column and ``dexp = 0``.

A set with ``K = 0`` keeps the base order, where position ``k`` is layer ``k``. The set
record adds these fields, which travel with ``info`` from ``cm_cond`` to ``cm_solve``:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - ``cmap``
     - ``NL`` x 4
     - layer at position ``k`` for ``k < L_p``, zero above; the identity with ``K = 0``
   * - ``kv``
     - 4
     - ``K`` used by the set: ``K_p``, or 0 on fallback and for an erased set
   * - ``kp``
     - 4
     - ``K_p`` from the PRB command
   * - ``fb``
     - 1
     - the PRB fell back after a residual read error

The position mask is ``layer_mask`` when ``kv = 0`` and the low ``L_p + kv`` bits
otherwise. ``cm_gram`` uses it where the Gram numerics use ``layer_mask``: positions in
the mask get ``load_k = 2^(22 - 2 clamp(dexp_k, -4, 7))``, virtual ones included, and the
others a one on the diagonal. ``cm_chol`` is unchanged and works on positions.
The Cholesky factors positions in order, so when a residual collapses onto a layer's
column it is the virtual column's pivot that fails, never the layer's.

Solve and scalars
-----------------

``cm_solve`` runs the substitutions and the per-layer scalars of the solve numerics over
positions, with ``j`` in every sum running over all ``NL`` positions. The loading
``lam_j`` of a virtual position is its applied loading in noise units like a layer's, and
a virtual column whose ``dexp`` is above 7 therefore has ``omg_j > 0`` and enters the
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

With ``kv = 0`` every write is that of the base block. ``sol_rpt`` adds ``kp``, ``fb`` and
the dropped virtual count of each set, and ``cond_rpt`` adds ``pa`` of each used update.
