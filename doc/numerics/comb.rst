Combiner numerics
=================

``cm_comb`` forms ``z_k = sum_a W[k][a] s_a`` for every layer ``k`` and RE, applies
the sample exponent, the W row exponent and, on CP-OFDM layers, the unbias factor in one
rounding step, and sums the received power of each PRB-symbol for the burst check. All
arithmetic is on integers. We follow the integer discipline of *Resource-Constrained
FPGA Implementations of Surface-Code Neural Decoders* (sections 4.3 and 4.4): every width
comes from a worst-case bound over all legal inputs, and every requantization is a
product, a shift with round-half-up, and a saturation, in that order.

Notation: ``NA`` is the antenna count, ``NL`` the layer count, ``>>`` an arithmetic
(floor) right shift of a signed integer, and ``clip(v, lo, hi)`` saturation.

Inputs
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Integer
     - Value
   * - Whitened sample of antenna ``a``
     - ``sI_a``, ``sQ_a`` int16
     - ``(sI_a + j sQ_a) 2^sexp`` noise standard deviations
   * - Block exponent of the PRB-symbol
     - ``sexp`` int8
     -
   * - Expected power per RE
     - ``em`` uint32 and ``ee`` uint6 (``cond_smp_epow`` bits [31:0] and [37:32])
     - ``em 2^(ee - 8)``
   * - W coefficient
     - ``wI_ka``, ``wQ_ka`` int16
     - ``(wI_ka + j wQ_ka) 2^(wexp_k - 15)``
   * - W row exponent
     - ``wexp_k`` int8 (``CM_SC_WEXP``)
     -
   * - Unbias factor
     - ``unb_k`` uint16 (``CM_SC_UNB``), ``uexp_k`` uint6 (``CM_SC_UEXP``)
     - ``unb_k 2^(uexp_k - 15)`` with ``unb_k`` taken as an integer, about ``1/mu_k``
   * - Burst threshold
     - ``bt`` uint16 (``BURST_THRESH``)
     - ``bt 2^-12``

A sample beat ``b`` (0 to 3) of an RE holds antennas ``a = b NA/4 + i`` for ``i`` = 0 to
``NA/4 - 1`` at bits ``[32i+31:32i]``, I in the low half. A W column written on
``sol_w_data`` holds layer ``k`` at ``[32k+31:32k]``, I in the low half. Masked antennas
arrive as zero samples and zero W columns, so they need no special case.

Accumulation
------------

For each layer the four real products of one antenna are formed, then combined into the
complex product, then summed over the ``NA/4`` antennas of the beat by a binary tree,
then summed over the four beats of the RE:

.. code-block:: text

   pI_ka = wI_ka sI_a - wQ_ka sQ_a
   pQ_ka = wI_ka sQ_a + wQ_ka sI_a
   accI_k = sum over the NA antennas of pI_ka
   accQ_k = sum over the NA antennas of pQ_ka

Every sum is exact. The grouping (tree order, then beat order) does not change the
result, so the model may sum in any order.

.. list-table:: Widths from worst-case bounds
   :header-rows: 1

   * - Value
     - Bound
     - Width (signed)
   * - real product ``wI sI``
     - ``[-2^30 + 2^15, 2^30]``
     - 32
   * - ``pI``, ``pQ``
     - ``|p| <= 2^31 - 2^15``
     - 32
   * - tree level ``j`` (``2^j`` antennas)
     - ``2^j (2^31 - 2^15)``
     - ``32 + j``
   * - beat sum (``NA/4`` antennas)
     - ``NA/4 (2^31 - 2^15)``
     - ``32 + log2(NA/4)``, 36 at ``NA`` = 64
   * - ``acc`` (``NA`` antennas)
     - ``NA (2^31 - 2^15) < 2^37``
     - ``32 + log2(NA)``, 38 at ``NA`` = 64

Exponent application and unbiasing
-----------------------------------

The real value of the estimate is ``z_k = acc_k 2^(wexp_k + sexp - 15)``. The output is
Q4.11 on the constellation's absolute scale. On CP-OFDM layers it is also multiplied by
the unbias factor. Both are applied in one step so there is a single rounding:

.. code-block:: text

   if layer k is transform precoded:   g_k = 32768,  f_k = 0
   else:                               g_k = unb_k,  f_k = uexp_k
   e_k = wexp_k + sexp + f_k - 19
   P   = acc * g_k                                  (per component, 54 bits signed)
   y   = P * 2^e_k                 if e_k >= 0
   y   = (P + 2^(-e_k - 1)) >> (-e_k)   if e_k < 0   (round half up)
   x   = clip(y, -32767, 32767)

``|P| < 2^37 2^16 = 2^53``, so ``P`` is 54 bits. ``e_k`` lies in ``[-275, 298]``. The
saturation is symmetric, so ``x`` never takes -32768 and a negation of ``x`` fits in
int16. With ``g_k = 32768, f_k = 0`` the unbias factor is exactly one, which is how
transform-precoded layers keep their biased estimate (cm_tpd divides by the averaged
gain later).

The RTL computes the same value as ``Q = clip((P 2^17) >> r, -65535, 65534)`` with
``r = clip(16 - e_k, 0, 72)`` and ``x = (Q + 1) >> 1``. The clamps of ``r`` change no
result: for ``e_k >= 17`` any nonzero ``P`` saturates, and for ``r = 72`` every ``P``
rounds to zero. This form is given only to explain the RTL; the model should use the
form above.

Erased symbols
--------------

A symbol is erased when the header has ``CM_HDR_ERASE``, when the tag of the W set it
uses has ``CM_TAG_ERASE``, or when ``ctl_abort`` of the header's bank is high in the cycle
the symbol's exponent item is accepted. Every equalized value of an erased symbol is
zero, on both outputs, and its side item has ``CM_FL_ERASED``. ``CM_FL_ABORTED`` is set
as well when the cause was the header's ``CM_HDR_ABORT`` or ``ctl_abort``. An erased
symbol is never flagged as a power burst.

Lanes outside ``comb_x_lvalid`` (or ``comb_t_lvalid``) are zero.

Power check
-----------

The received power of a PRB-symbol is summed over its 48 beats, over every antenna of each
beat:

.. code-block:: text

   R = sum over 12 REs and NA antennas of (sI_a^2 + sQ_a^2)
   T = 12 * em * bt
   power burst  <=>  R * 2^(2 sexp + 20) > T * 2^ee

``sI^2 + sQ^2 <= 2^31``, so ``R <= 12 NA 2^31 < 2^41`` (41 bits unsigned at ``NA`` =
64) and ``T < 12 2^48 < 2^52``. The comparison is exact for every ``sexp`` and ``ee``, so
the flag is decided on the expected power as ``cm_cond`` gives it, which never
saturates. The RTL evaluates it as ``R > Tq`` with
``Tq = floor(T 2^-(2 sexp + 20 - ee))`` saturated to ``2^42 - 1``, which is the same test
because ``R`` is an integer. The shift ``2 sexp + 20 - ee`` lies in [-100, 52].

The flag is ``CM_FL_POWER_BURST`` in the symbol's side item on both outputs. It is
computed for every symbol that is not erased, whether or not any layer of the symbol is
live on a given output.

Side-item scalars
-----------------

``comb_x_scal`` is the packed scalar vector of the W set that the symbol used, exactly as
``cm_solve`` wrote it. ``comb_t_mu`` and ``comb_t_var`` are its ``CM_SC_MU`` and
``CM_SC_VAR`` fields for every layer, and both are zero on an erased symbol, so an erased
PRB enters the transform-precoded gain average as ``mu = 0``.

What the verifier compares
--------------------------

Every data lane inside ``lvalid``, every side-item flag and every scalar field is
bit-exact against the steps above. Lanes outside ``lvalid`` must be zero.
