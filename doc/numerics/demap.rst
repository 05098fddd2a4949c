Demapper numerics
=================

``cm_demap`` and ``cm_demap_tp`` turn an equalized symbol into up to eight max-log LLR
bytes. Both use the same per-symbol arithmetic: the symbol is scaled onto an odd-integer
grid, each bit's max-log distance difference ``D`` is computed exactly as an integer, and
``D`` is requantized with the layer's multiplier and shift. As in the combiner we follow
*Resource-Constrained FPGA Implementations of Surface-Code Neural Decoders* (sections
4.3 and 4.4): exact integers up to one requantization, with its order of product,
rounding and saturation fixed.

Notation: ``>>`` is an arithmetic (floor) right shift, ``clip(v, lo, hi)`` saturation,
``U = 2^11``.

Scale of the LLR
----------------

The equalized symbol ``x`` (int16 I and Q, Q4.11) is unbiased and on the absolute scale
of the constellation of unit average energy in *NR; Physical channels and modulation*
(section 5.1), with noise variance ``1/SINR`` per complex symbol. The real max-log LLR of
bit ``i`` is

.. code-block:: text

   LLR_i = SINR * (min over s with b_i = 1 of |x - s|^2 - min over s with b_i = 0 of |x - s|^2)

so a positive LLR favours bit 0. The output byte approximates ``round(4 LLR_i)``
saturated to ``[-127, 127]``. ``norm`` is 2 for pi/2-BPSK and QPSK, 10 for 16QAM, 42
for 64QAM and 170 for 256QAM. ``cm_solve`` chooses ``llr_mult 2^-llr_shift`` close to
``4 SINR / norm 2^-11``, and the requantization below multiplies ``D`` by exactly that.

Steps
-----

1. Derotation (pi/2-BPSK only). With rotation index ``i``, an odd ``i`` maps
   ``(xI, xQ)`` to ``(xQ, -xI)``, which removes the factor ``j`` of the pi/2-BPSK
   mapping. Even ``i`` leaves the symbol unchanged. The values are 17 bits signed after
   this step.
2. Grid scaling. ``uI = (xI K + 2^13) >> 14`` and likewise ``uQ``, where ``K`` is the
   constant of the modulation below. ``u`` is the grid coordinate in units of ``2^-11``,
   so the constellation points sit at ``U (2n + 1)``.
3. Nearest level per dimension. For QAM and QPSK with ``m`` bits per dimension,
   ``n = clip(u >> 12, -2^(m-1), 2^(m-1) - 1)``. For pi/2-BPSK both dimensions take
   ``n = 0`` when ``uI + uQ >= 0`` and ``n = -1`` otherwise.
4. Distance difference of every bit, exactly (below).
5. Requantization, saturation and counting (below).
6. Forced zeros (below).

.. list-table:: Constants per modulation
   :header-rows: 1

   * - Modulation
     - ``Qm``
     - ``m``
     - ``norm``
     - ``K = round(sqrt(norm) 2^14)``
   * - pi/2-BPSK
     - 1
     - 1
     - 2
     - 23170
   * - QPSK
     - 2
     - 1
     - 2
     - 23170
   * - 16QAM
     - 4
     - 2
     - 10
     - 51811
   * - 64QAM
     - 6
     - 3
     - 42
     - 106180
   * - 256QAM
     - 8
     - 4
     - 170
     - 213621

Distance difference
-------------------

Bit ``b`` of the RE (byte ``b`` of the layer's 64-bit lane) is bit ``c_j`` of the I
dimension when ``b = 2j`` and bit ``c_j`` of the Q dimension when ``b = 2j + 1``. The
modulation mapping of section 5.1 gives each dimension the labels below, listed from the
most negative level to the most positive, as ``c_0 c_1 ... c_(m-1)``.

.. list-table:: Labels of the levels -(2^m - 1) ... -1, 1 ... 2^m - 1
   :header-rows: 1

   * - ``m``
     - Labels
   * - 1
     - 1, 0
   * - 2
     - 11, 10, 00, 01
   * - 3
     - 111, 110, 100, 101, 001, 000, 010, 011
   * - 4
     - 1111, 1110, 1100, 1101, 1001, 1000, 1010, 1011, 0011, 0010, 0000, 0001, 0101,
       0100, 0110, 0111

For a dimension with coordinate ``u`` and bit ``c_j``, let ``G1`` and ``G0`` be the
levels whose label has ``c_j = 1`` and ``c_j = 0``. Then

.. code-block:: text

   D = ( min over g in G1 of (u - U g)^2  -  min over g in G0 of (u - U g)^2 ) / U

which is an exact integer, equal to ``2 u (g0 - g1) + (g1^2 - g0^2) U`` for the nearest
levels ``g1`` in ``G1`` and ``g0`` in ``G0``. For pi/2-BPSK the single bit is
``D = 4 (uI + uQ)``, the sum of the QPSK values of the two dimensions. A few closed forms,
with ``v = |u|`` and ``s = sign(u)``:

.. list-table::
   :header-rows: 1

   * - Bit
     - ``D``
   * - QPSK ``c_0``
     - ``4 u``
   * - 16QAM ``c_0``
     - ``4 u`` for ``v <= 2U``, else ``8 u - 8 U s``
   * - 16QAM ``c_1``
     - ``8 U - 4 v``

The RTL evaluates ``D = A u + B U`` with ``A = 2 (g0 - g1)`` and ``B = g1^2 - g0^2``
read from a generated table addressed by ``m``, ``j`` and the nearest level ``n`` of
step 3, which gives the same ``D`` because the nearest level of each label set is fixed
within the cell of one level.

Bounds: ``|x| <= 32768`` after derotation, so ``|u| <= 427,242`` (20 bits signed). ``|A|
<= 60``, ``|B| <= 224``, so ``|D| < 2^25`` (26 bits signed) and pi/2-BPSK's ``|D| <
2^19``.

Requantization
--------------

Per layer ``llr_mult`` (uint16) and ``llr_shift`` (uint5) come from the W set's scalars
(``CM_SC_LLRM``, ``CM_SC_LLRS``) for ``cm_demap`` and from the chunk head for
``cm_demap_tp``. A de-weighted symbol adds three to the shift.

.. code-block:: text

   s    = llr_shift + 3 * deweight                  (0 to 34)
   P    = D * llr_mult                              (42 bits signed)
   y    = (P + 2^(s-1)) >> s    if s > 0,   y = P   if s = 0
   llr  = clip(y, -127, 127)
   sat  = (y < -127) or (y > 127)

Bytes ``b >= Qm`` of a lane are zero, and so are the lanes of a chunk's last data item
that lie past its ``12 N`` REs. Saturation is counted per LLR (at most ``12 Qm``
per layer and symbol, so it fits the 8-bit ``dm_llr_sat`` field).

Forced zeros
------------

Every LLR of an erased symbol (``CM_FL_ERASED`` in the side item, or chunk flag [1]) and
every LLR of a dropped layer (``CM_SC_DROP``) is zero and is counted in the forced-zero
count instead of the saturation count. An LLR that rounds to zero is not counted. Lanes
outside ``lvalid`` are zero and are not counted.

De-weighting
------------

``cm_demap`` de-weights layer ``k`` of a PRB-symbol when the side item has
``CM_FL_POWER_BURST`` or when the distance check of layer ``k`` fires. ``cm_demap_tp``
de-weights a chunk when its head has flag [0] (a burst on any PRB of the data symbol).

Distance check
--------------

For each live RE the distance to the nearest constellation point of step 3 is measured
in grid units and clipped to two grid units per dimension:

.. code-block:: text

   eI = clip(uI - U (2 nI + 1), -4096, 4096)      (likewise eQ)
   d  = eI^2 + eQ^2                               (at most 2^25)
   E  = sum of d over the REs of the layer and PRB-symbol (12 REs, 29 bits)
   distance burst  <=>  E * llr_mult  >  Nre * evm * 2^(llr_shift + 1)

with ``Nre = 12`` and ``evm`` the ``EVM_THRESH`` register (UQ4.12). This is the test
``mean |x - s|^2 > (evm 2^-12) / SINR`` with ``SINR / norm`` taken from the LLR scale,
because ``llr_mult 2^-llr_shift`` is ``4 SINR / norm 2^-11``. The check runs on every
layer in ``lvalid`` that is not erased or dropped. A layer that fires is de-weighted
before any of its LLRs leave, and ``CM_FL_DIST_BURST`` is set in the side item.

``cm_demap_tp`` evaluates the same test over a whole chunk (``Nre = 12 N``, ``E`` below
``2^37``) and reports ``CM_FL_DIST_BURST`` in the chunk's side item. Its LLRs have left
by then, so it does not de-weight them.

Rotation index
--------------

The pi/2-BPSK rotation index is the symbol's position ``i`` in the allocation's
modulation sequence. ``cm_demap`` sees chunks of ``12`` REs per PRB and data symbol in
codeword order, so ``i mod 2`` is the subcarrier index mod 2. ``cm_demap_tp`` sees the
chunk of data symbol ``j`` in time order, so ``i mod 2`` is the time index ``t`` mod 2,
and RE ``r`` of a data item has ``t mod 2 = r mod 2``.

Side items
----------

.. list-table::
   :header-rows: 1

   * - Field
     - ``cm_demap``
     - ``cm_demap_tp``
   * - saturation count
     - ``dm_llr_sat``, 8 bits per layer
     - ``dt_llr_sat``, 16 bits per chunk
   * - forced-zero count
     - ``dm_llr_zero``, 8 bits per layer
     - ``dt_llr_zero``, 16 bits per chunk
   * - flags
     - the combiner's flags, plus ``CM_FL_DIST_BURST`` when any layer fired
     - chunk flags [0], [1], [2] as ``CM_FL_POWER_BURST``, ``CM_FL_ERASED``,
       ``CM_FL_ABORTED``, plus ``CM_FL_DIST_BURST``
