Gram numerics
=============

``cm_gram`` forms the loaded, equilibrated Gram matrix ``A = H~^H H~ + diag(load)`` of
one H~ set on a triangular array of ``NL (NL+1) / 2`` cells (136 at 16 layers). Cell
``(k, j)`` with ``j <= k`` owns entry ``A[k][j]``. One antenna row of H~ is read per cycle
and broadcast to the cells, so a set takes ``NA`` cycles. The sum is exact, and a single
rounding step brings it to the ``A`` format. The loading is added into the accumulator's
start value, so it costs no extra adder after the sum. We follow the integer discipline
of *Resource-Constrained FPGA Implementations of Surface-Code Neural Decoders* (sections
4.3 and 4.4).

Inputs
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Integer
     - Value
   * - H~ entry of antenna ``a``, layer ``k``
     - ``qI_ak``, ``qQ_ak`` int16, in ``[-32767, 32767]``
     - ``(qI + j qQ) 2^(dexp_k - 15)`` noise units
   * - Column exponent
     - ``dexp_k`` int8, in ``[-4, 31]`` from ``cm_cond``
     -
   * - Set record
     - ``info`` (``CM_INFO_*``): ``idx``, tag with the erase bit, ``layer_mask``, ``owner``,
       and the IRC fields ``cmap``, ``kv``, ``kp`` and ``fb``
     -

Arithmetic
----------

The array works on positions. With ``kv = 0`` position ``k`` is layer ``k`` and the
position mask is ``layer_mask``. With ``kv > 0`` the set carries ``L_p`` layer columns
(the popcount of ``layer_mask``) in positions 0 to ``L_p - 1`` and its virtual columns in
positions ``L_p`` to ``L_p + kv - 1``, and the position mask has exactly those
``L_p + kv`` low bits set. Only ``kv`` and ``layer_mask`` are read here, and ``cmap``
travels on with the rest of ``info``.

1. Input mask. Row data of position ``k`` is taken as zero when the set's tag has the
   erase bit set or bit ``k`` of the position mask is clear. An erased set is not read
   from the buffer at all.
2. Exact sum over the antennas, in units of 2^-30, for ``j <= k``:

   .. code-block:: text

      GI_kj = sum over a of (qI_ak qI_aj + qQ_ak qQ_aj)
      GQ_kj = sum over a of (qI_ak qQ_aj - qQ_ak qI_aj)

   so ``G[k][j] = sum_a conj(H~[a][k]) H~[a][j]``. ``GQ_kk`` is zero.
3. Loading, in units of 2^-22:

   .. code-block:: text

      load_k = 2^(22 - 2 clamp(dexp_k, -4, 7))    layer position in the mask, set not erased
             = 2^(22 - 2 clamp(dexp_k, -4, 10))   virtual position (L_p <= k < L_p + kv)
             = 2^22                                 otherwise

4. Rounding and loading. With ``>>`` a floor shift:

   .. code-block:: text

      AI_kj = (GI_kj + 128) >> 8                  j < k
      AQ_kj = (GQ_kj + 128) >> 8                  j < k
      AI_kk = ((GI_kk + 128) >> 8) + load_k
      AQ_kk = 0

   The value of an entry is ``int 2^-22``. The hardware starts each accumulator at
   ``128 + 256 load_k`` on the diagonal and at 128 elsewhere and takes bits ``[39:8]`` of
   the 40-bit sum, which gives exactly these results.

``load_k`` is the loading ``2^(-2 dexp_k)`` of noise variance one on the equilibrated
diagonal. The upper clamp at ``dexp_k = 7`` is the regularization floor: the loading never
drops below 2^-14 (256 units of the ``A`` format). ``G`` is positive semidefinite, so every
eigenvalue of ``A`` is at least 2^-14, and with the largest below ``NL x 128 + 256`` the
condition number of ``A`` stays below 2^26 at 16 layers. For ``dexp_k > 7`` (whitened
entries above 128, more than about 42 dB per antenna) the applied loading exceeds the
noise variance by ``2^(2 dexp_k - 14)``. ``cm_solve`` takes the loading actually applied
from ``load``. The lower clamp at -4 never acts on sets from ``cm_cond``, which already
floors ``dexp_k`` there, and keeps ``load_k`` at or below 2^30 (value 256).

A virtual position keeps the loading of one noise variance up to ``dexp_k = 10`` (whitened
entries up to 1,024), and its loading can fall to 2^-20, which is the pivot clamp of
``cm_chol`` (MMSE-IRC numerics, Range and word widths).

A position outside the mask and every position of an erased set get a zero row and column
with a one on the diagonal, so ``A`` is the identity there and the factorization is always
defined.

Output
------

Each set leaves on ``gram_a`` as ``NL + 1`` items in order. ``info``, ``dexp`` and
``load`` (``load_k`` at ``[32k+31:32k]``) are valid and unchanged on every item of the
set.

.. list-table::
   :header-rows: 1

   * - Item
     - ``gram_a_kind``
     - ``gram_a_data``
   * - head
     - ``CM_KIND_HEAD``
     - zero
   * - row ``k``, ``k`` = 0 to ``NL - 1``
     - ``CM_KIND_DATA``
     - ``A[k][j]`` at ``[64j+63:64j]`` for ``j <= k``, ``AI`` in the low 32 bits; zero
       above ``k``

Widths
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Width
   * - One product ``qI qI``
     - ``<= 32767^2 < 2^30``
     - 31 signed
   * - ``qI_ak qI_aj + qQ_ak qQ_aj`` and the imaginary pair
     - ``<= 2 x 32767^2 < 2^31``
     - 32 signed
   * - ``GI_kj``, ``GQ_kj``
     - ``< NA 2^31`` (2^37 at 64 antennas)
     - 38 signed
   * - Accumulator with the start value
     - ``< 2^37 + 2^38 + 2^7 < 2^39``
     - 40 signed
   * - ``AI_kj``, ``AQ_kj`` off the diagonal
     - ``< 2^29`` (128)
     - 32 signed
   * - ``AI_kk``
     - ``< 2^29 + 2^30``
     - 32 signed, no saturation needed

Schedule
--------

* A set is taken on ``cond_hset`` when the row reader is free. Rows ``a`` = 0 to
  ``NA - 1`` are read on ``gram_hrd`` in consecutive advancing cycles, so a new set can
  start every ``NA`` cycles. The result of one set moves to an output register bank while
  the next set accumulates, so the initiation interval is ``max(NA, NL + 2)`` cycles plus
  stalls (64 cycles at the production size).
* ``sol_adv`` low freezes every register of the unit. No row is read, no set is taken on
  ``cond_hset``, and no ``gram_a`` item is transferred: an item moves only in a cycle
  where ``gram_a_valid``, ``gram_a_ready`` and ``sol_adv`` are all high. The outputs hold
  their values while frozen.
* Sets leave in the order they were taken.
