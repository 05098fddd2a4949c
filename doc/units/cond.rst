Conditioning and Gram units
===========================

``cm_cond`` has two independent paths. The estimate path (``cm_cond_est``) turns each used
channel update of a PRB into an H~ set in an eight-entry buffer and hands it to
``cm_gram``. The sample path (``cm_cond_smp``) whitens and aligns the data symbols of the
same PRB with parameters that the estimate path leaves in a small FIFO. The top level
holds the H~ buffer and the output FIFOs. The arithmetic of both is in
:doc:`../numerics/cond`, and that of ``cm_gram`` in :doc:`../numerics/gram`.

Estimate path
-------------

The noise codes come last in an estimate record, so nothing can be whitened before the
whole record has arrived. We therefore store each record in one of three slots and work on
it in three stages that run at the same time on different slots:

* Receive. The H beats and exponent beats are written to the record store. Both noise
  beats are kept in registers and fed to four reciprocal-square-root lanes
  (``cm_cond_rsqrt``, eight stages), ``NA/8`` cycles per beat, while the beats behind
  them keep arriving at one per cycle. A noise beat is held off only while the register
  of its half still feeds the lanes, which no record layout reaches. The slot is complete
  when the last factor is written. With 8 antennas the lanes take one cycle per beat.
* First pass (``cm_cond_p1``). The ``4 NL`` H beats are read back one per cycle through
  ``NA/4`` lanes that form the energy mantissas (the whitened Q.8 value where it does not
  saturate) and the magnitude exponent of every entry. Antenna energies, column norms and
  column maxima are accumulated, and at the end the dead mask, the column exponents and
  the rounded norms, cut to a mantissa and an exponent by ``cm_cond_fl``, are stored with
  the slot.
* Second pass (``cm_cond_p2``). The H beats are read again and requantized to Q1.15 with
  the column exponents, one quarter per cycle straight into the H~ buffer. The set record
  goes to a two-entry FIFO towards ``cm_gram``. After the last used update of a PRB the
  PRB's parameter set and its flag report are pushed.

The record store is kept twice (one copy per pass), so both passes read in the same
cycle. Erased slots and PRBs without a used update skip both passes.

Residual records
----------------

A PRB with ``K_p > 0`` brings a residual record of 49 beats behind each estimate record.
The receiver keeps the residual exponent beat in flops with the slot and writes the 48 RE
beats to a residual store at word ``48 s + n``. With the record it keeps ``K_p``, the
fallback bit, ``kv`` (``K_p``, or zero on fallback and erasure) and ``gm``, ``gexp`` of the
slot's table bank. Beats of an erased or fallen-back PRB are counted and not stored.

When ``kv > 0`` the first pass reads the 48 residual beats after the H beats and feeds
them to the residual path (``cm_cond_res``):

* ``cm_cond_racc`` adds each beat into the group sums ``U`` of its group ``s mod K`` (a
  read-modify-write of one word per group and antenna quarter, which comes back at least
  four beats later), forms the whitened residual power ``Sres`` with the energy lanes of
  the first pass, and takes the column exponents ``Dv`` from the final sums of the last
  ``K`` REs. From the same sums it flags the slot when some virtual entry will be nonzero.
* ``cm_cond_rpow`` turns ``Sres`` into ``P_res`` and ``pa``. The quotient by ``N_live``
  uses a table of ``ceil(2^46/N)`` built at elaboration.
* ``cm_cond_vcol`` serves the second pass. It reads one group-sum word, scales it by
  ``rv`` and aligns it to ``dexp_v,g`` with the five-cycle latency of the scale lanes, so
  a virtual quarter drops into the same write slot as a layer quarter.

The residual lanes apply the live mask four cycles after their read. The residual reads
therefore start once the last H beat is two stages into the first pass, when its energy
is sure to land before the mask is used. The first pass leaves the slot one cycle after
the last residual read and marks it ready for the second pass when ``P_res`` arrives
(about 16 cycles later), holding the slot's live mask and ``K`` for the drain. The slot
stays filled until then, so the first pass does not start the slot at its pointer while
the slot's residual power is due. Two erased or empty slots behind it can bring the
pointer back to it that early.

The group sums have two copies. The first pass fills one while the second pass reads the
other, and a copy is filled again only after the second pass has finished the slot that
filled it.

The second pass uses ``kv`` only when the intake flagged a nonzero virtual entry, and
otherwise writes the set with ``kv = 0`` (MMSE-IRC numerics, Virtual columns). With
``kv > 0`` it walks the positions instead of the layers: the layers of the mask in
ascending order (read from the record store at their own layer), then the ``kv`` virtual
columns (from ``cm_cond_vcol``), then zero columns. The set record carries
``dexp`` in position order and the IRC fields (``cmap``, ``kv``, ``kp``, ``fb``) above the
base record. With ``kv = 0`` every write is that of the base order and ``cmap`` is the
identity.

The parameter set of a PRB also carries ``P_res`` of each update, and the sample path
takes ``max(256 N_live, P_res)`` as the noise term of the expected power. The flag report
carries ``pa`` of each update, zero for an unused update. The IRC fields leave on
``cond_hset_info`` above the base fields, and ``pa`` on ``cond_rpt_pa``.

Measured at the production size with no backpressure (``make test
TESTS=cond_set_stream``), a new set leaves every 83 cycles with ``K_p = 0`` and every 123
cycles with ``K_p = 12``, below the 128-cycle budget of the W path. The receiver is the
limit with residual records (123 beats per update) and the first pass without them. The
set of a lone PRB leaves 250 cycles after its head without a residual record and 303
cycles after it with one (``make test TESTS=cond_set_prod``).

.. list-table:: Storage of the estimate path at 16 layers and 64 antennas
   :header-rows: 1

   * - Array
     - Size
     - Ports
   * - Record store
     - 2 copies of 192 x 512 bits
     - receive write, one pass read each
   * - Exponent store
     - 2 copies of 24 x 512 bits
     - receive write, one pass read each
   * - Residual store
     - 144 x 512 bits
     - receive write, first pass read
   * - Group sums
     - 2 copies of 48 x 640 bits
     - first pass read and write, second pass read
   * - Residual exponents, IRC slot record
     - flops, 3 x 287 bits
     - 
   * - H~ buffer
     - 16 banks x 2 copies of 32 x 512 bits
     - second-pass write, gram read, solve read
   * - Whitening factors, slot results
     - flops, 3 slots
     -
   * - PRB parameter FIFO
     - flops, 4 x 4,553 bits
     - estimate path push, sample path pop

H~ buffer
---------

Bank ``k`` holds layer ``k`` and its word ``{set, quarter}`` holds antennas
``quarter NA/4`` to ``quarter NA/4 + NA/4 - 1``, exactly as an estimate beat does, so the
second pass writes one word per cycle with no transpose. A read of row ``a`` reads word
``{set, a / (NA/4)}`` of every bank and selects lane ``a mod (NA/4)``. The lane and an
erased flag are registered with the read, so a paused reader sees its data held. Rows of
an erased set read as zero.

Entries are allocated in round-robin order when the second pass starts a set and freed by
``sol_hset_free``. Because ``cm_solve`` frees sets in sequence order, the next entry in
round-robin order is always the oldest one. The checker asserts that an entry is only
allocated free, only written before it is handed over, and only freed after.

Sample path
-----------

The sample path is a pipeline of eight register stages and an output skid buffer. It
advances as a whole whenever the skid buffer can take an item, so it sustains one item
per cycle.

* Stage 1 registers the item. Its framing is counted from ``sym_map`` on the way in, and
  an exponent item gets its symbol index, its update and the layer selection of the power
  sum there.
* Stage 2 takes from the parameter set at the FIFO head the factors of the beat's
  quarter, or the shifts, live mask and selected norms of the symbol's update.
* Stage 3 forms the antenna exponents ``y_a``, stage 4 the maxima and live counts of
  groups of eight antennas, and stage 5 the block exponent ``sexp``. When an exponent item
  leaves stage 5 the per-antenna shifts are registered, so the beats behind it use them
  and the beats ahead of it have already gone.
* Stages 6 to 8 are the three ``cm_cond_scale`` stages of each lane (product, rounding
  bias, shift and saturation). The expected power is summed alongside: stage 2 expands
  the norms and ``P_res`` from mantissa and exponent, the adder trees bring the parts of
  their sum to stage 6, where the noise term is added, and stage 8 joins the parts and
  cuts the sum to the 32-bit mantissa and 6-bit exponent of ``cond_smp_epow``.

A PRB's head enters stage 1 only when its parameter set is in the FIFO, and the set is
popped when the PRB's last item moves on to stage 2.

Wide sums
---------

An entry energy has up to 79 bits (Q.16), so a column norm, ``Sres`` and the expected
power are sums of up to 89 bits. Each term is cut into three parts of 27 bits (26 for the
78-bit terms of the expected power), and each part has its own adder tree and
accumulator (``cm_cond_psum``), so no tree or accumulator adds more than 37 bits.
Synthesis builds an add that it finds room for as a ripple chain, and from about 40 bits
such a chain fills the cycle. The parts are joined only where the sum is cut to mantissa
and exponent:

* Column norms (``cm_cond_norm``). The lowest part starts at 128, the rounding half of the
  Q.8 norm. Two free-running registers join the parts and cut the sum, and ``ST_FIN``
  reads them three cycles or more after the last update (``a_norm_settled``).
* ``Sres``. ``cm_cond_rpow`` multiplies each part by 2731 in its first stage, with the
  rounding term 2^22 in the lowest, and joins the products in its second.
* Expected power (``cm_cond_epow``). The noise term is added to each part at stage 6,
  and stage 8 joins the parts and cuts the sum. ``P_res`` is compared with ``256 N_live`` at stage 6
  on the low bits that ``256 N_live`` can reach, with a flag for its higher bits
  registered at stage 3.

Gram array
----------

``cm_gram`` reads one row per advancing cycle, registers it, and broadcasts it to the
136 cells. Each cell registers its products, then the pair sums, then accumulates, so no
stage holds a multiply and an add. The accumulators start at the rounding offset plus the
shifted loading, so the result needs no adder after the sum. A finished sum moves to an
output bank while the next set accumulates, and ``gram_a`` reads rows out of the bank.
The array stalls only when a sum is finished and the bank is still busy.

Every register of ``cm_gram`` is enabled by ``sol_adv``. The set FIFO, the row counter
and the output bank move only with it, and no read is issued without it. The first row of
a set reaches the accumulators four cycles after its read and uses the loading of the set
at the reader, so ``NA`` must be at least 5.

Results
-------

Synthesized alone at full size under the port budgets and at medium effort by ``make
synth``, ``cm_cond`` meets 2,500 ps at the slow corner with 13 ps in the layout estimate,
and ``cm_gram``, at high effort, with 5 ps. Their cells, registers, macros, commits and
latest paths are in the synthesis notes (Results per unit). The latest paths of
``cm_cond`` are the factor select into the residual lanes' ``r_a gm`` product and the
virtual-column bias, and no path of the wide sums is among the latest four.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - H~ set interval of ``cm_cond``, production size, no backpressure, ``K_p = 0``
     - 83 cycles
   * - The same with ``K_p = 12`` (123 beats per update)
     - 123 cycles
   * - Estimate head to set record, lone PRB at production size, ``K_p = 0`` and ``K_p > 0``
     - 250 and 303 cycles
   * - ``cm_gram`` set interval, production size
     - 64 cycles, plus the cycles with ``sol_adv`` low

Build limits
------------

* ``ANTENNAS`` is a power of two from 8 to 64. Entry ``{slot, antenna}`` addressing and
  the bank lane select rely on it.
* ``LAYERS`` is even and from 4 to 16.
* ``cm_solve`` frees H~ sets in the order it receives them.

Rules decided here
------------------

* An abort seen at the estimate head sets ``CM_HDR_ERASE`` and ``CM_HDR_ABORT`` in the
  header that leaves on ``cond_smp`` and ``cond_rpt``, and the tag's erase bit.
* ``fet_est`` carries the full record count of every used update, erased PRBs included.
  With ``kp`` nonzero that count includes the 49 residual beats, also on an erased or
  fallen-back PRB.
* ``pa`` of an update that the PRB does not use is zero in the flag report.
* The nonzero flag is decided before the second pass, from the final group sums. A
  nonzero live entry ``pv_ga`` gives a nonzero ``qv_ga`` exactly when ``bitlen`` of one of
  its parts, taken on the one's complement of a negative part, plus ``xv_a`` is at least
  ``dexp_v,g - 15``. A column with ``Dv_g >= -4`` always has such an entry, so the flag
  compares with -19 (the exponent floor minus 15) on every live entry.
* A ``gram_a`` item moves only in a cycle with ``gram_a_valid``, ``gram_a_ready`` and
  ``sol_adv`` all high.
