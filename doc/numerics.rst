Numerics
========

The W path works in block floating point. Samples carry one exponent per PRB-symbol,
H~ columns and W rows one exponent per layer, and ``cm_comb`` applies the whole exponent
once, so everything after the combiner is on the constellation's absolute scale. Every
width below is derived from a worst-case bound before the RTL that uses it. Every
requantization is a multiplier and a shift with round-half-up and saturation, in that
order, unless its section says otherwise. The bit-exact integer model in
``dv/model`` follows this document step by step, and the double-precision model checks
the error bounds stated here.

Whitening makes the noise variance one on every antenna, so the noise loading after
whitening is ``s2 = 1`` and the loading on the equilibrated diagonal of layer ``k`` is
``2^(-2 dexp_k)``.

Formats at unit boundaries
--------------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Producer
     - Format
   * - Sample in memory
     - front end
     - int16 I and Q mantissa ``m``, unsigned 4-bit exponent ``e``, value ``m 2^e``
   * - H in memory
     - estimator
     - as samples, exponent per antenna and layer
   * - Noise variance in memory
     - estimator
     - ``M 4^E``, 11-bit ``M``, 5-bit ``E``
   * - Whitened aligned sample
     - ``cm_cond``
     - int16 I and Q per antenna, signed 8-bit exponent ``sexp`` per PRB-symbol, value
       ``m 2^sexp`` in units of the antenna's noise standard deviation
   * - Expected power per PRB-symbol
     - ``cm_cond``
     - 32-bit mantissa ``em`` and 6-bit exponent ``ee``, value ``em 2^(ee - 8)`` in noise
       units per RE
   * - H~
     - ``cm_cond``
     - int16 I and Q, Q1.15, per antenna and layer; signed 8-bit column exponent
       ``dexp_k``; value ``m 2^dexp_k`` in noise units; masked rows and unused columns
       zero
   * - Loaded Gram matrix A
     - ``cm_gram``
     - int32 I and Q per entry, value ``int 2^-22`` (range +-512), lower triangle; the
       loading ``2^(-2 dexp_k)`` is already on the diagonal and is also passed as
       ``load``, uint32 with the same scale
   * - W
     - ``cm_solve``
     - int16 I and Q, Q1.15, per layer and antenna; signed 8-bit row exponent
       ``wexp_k``; ``W[k][a] = m 2^wexp_k`` applied to whitened samples
   * - mu
     - ``cm_solve``
     - UQ0.16
   * - Error variance v
     - ``cm_solve``
     - UQ0.24, v = mu^2 / SINR, saturated
   * - SINR
     - ``cm_solve``
     - UQ20.12 linear, saturated at 60.2 dB
   * - Unbias factor
     - ``cm_solve``
     - integer ``unb`` below 2^15 and shift ``uexp``, with ``unb 2^(uexp - 15)``
       approximating ``1/mu`` (steps in :doc:`numerics/solve`)
   * - LLR multiplier and shift
     - ``cm_solve``
     - uint16 multiplier and 5-bit right shift per layer, defined in the demapper
       section
   * - Equalized symbol
     - ``cm_comb``, ``cm_tpd``
     - int16 I and Q, Q4.11, on the constellation's absolute scale
   * - LLR
     - ``cm_demap``
     - int8, saturated to +-127, 1/4 natural-log unit per LSB, positive favours bit 0

Each unit's numerics note gives its steps in order, and its RTL follows that note.

MMSE-IRC adds virtual columns to the W path, and its numerics are in :doc:`numerics/irc`.
