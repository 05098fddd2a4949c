cm_tpd design notes
===================

``cm_tpd`` turns the combiner's biased estimates of every transform-precoded allocation
into time-domain symbols, one chunk per data symbol, for ``cm_demap_tp``. The integer
steps are in the deprecoding numerics. We keep the store, the radix lanes and the readout
in separate modules around one sequencer, so every lane is the same datapath driven by
the same control words.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cm_tpd_in``
     - takes ``comb_t``, writes each transform-precoded RE to its symbol memory, sums
       ``mu`` and ``v + mu^2`` per allocation and update, keeps the burst and erased flags
       per allocation and data symbol, and reports an allocation whose last PRB is stored
   * - ``cm_tpd_seq``
     - pending allocations, pass plan, butterfly addresses, twiddles, the token line that
       times the lanes, the readout order and the chunk heads
   * - ``cm_tpd_lane``
     - one symbol memory (four banks of 819 x 48 bits behind ``cm_ram_2p``) and its
       butterfly pipeline, 13 instances in lockstep
   * - ``cm_tpd_scal``
     - ``mu_avg``, the output factor, the SINR and the LLR multiplier and shift of each
       update
   * - ``cm_tpd_out``
     - scales by the chunk factor, packs eight REs per item and queues the items
   * - ``cm_tpd_plan_rom``, ``cm_tpd_twiddle_rom``
     - generated constant tables (``gen_cm_tpd_tables.py``)

Operation
---------

An allocation is processed when the side item of its last data symbol on its last PRB
has been summed. The sequencer reads its pass plan, starts the scalars of both updates,
and runs the passes. Each pass issues one butterfly leg per cycle to all 13 lanes at the
same address. A lane collects the ``r`` legs, computes the butterfly in five stages,
shifts the outputs out one per cycle through the twiddle multiply and writes each back to
the address it was read from, ``r + 9`` cycles after the read. The next pass starts when
the token line is empty. The readout then sends, for every data symbol ``j``, the head and
the ``M`` REs of lane ``j`` in time order, four per cycle.

Each symbol memory is split into four banks by the quarter of the allocation: RE ``a`` of an
allocation of ``M = 12 N`` REs is at row ``store_off / 4 + a mod 3N`` of bank ``a / 3N``.
The first pass is always radix 4 with legs ``3N`` apart, so the first digit of the readout
order selects the bank and samples ``4g .. 4g + 3`` share one row. Offsets are multiples
of 12, so every allocation starts on a row.

.. list-table:: Latency of a 3,240-point, 13-symbol allocation, measured in the unit
   testbench with ``tpd_x_ready`` high
   :header-rows: 1

   * - Figure
     - Cycles
   * - last store write to the first head (seven passes)
     - 22,815
   * - last store write to last output item
     - 33,357
   * - budget (last store write to last LLR write)
     - 16,000

The lanes reach one leg per cycle rather than one butterfly per cycle, and the readout four
REs per cycle rather than eight, so the tail is about twice the budget. The passes are
limited by the one read port that a butterfly's legs share after the first pass. Reading
the four banks in parallel in the first two passes (four blocks, one per bank, through four
butterfly units per lane) would remove about 4,900 cycles. Meeting the budget needs every
pass at one butterfly per cycle.

Store ownership
---------------

The store holds one slot at a time. The first data item of a new bank waits on
``comb_t`` while the other bank still has a partly stored allocation, a pending
allocation or a running one. ``tpd_bank_busy[b]`` is high while any of these belongs to
bank ``b``, while an item of bank ``b`` is being stored or summed, while the head of a
PRB of bank ``b`` waits at the input, and in the cycle an allocation passes from the input
to the queue.

Store writes of the input share the write port of the lanes. The sequencer leaves one
butterfly slot empty when a write waits, and the write takes the lanes' idle write cycle.
A running transform therefore slows the input to about one RE per 15 cycles.

Abort and clear
---------------

``ctl_abort`` of the bank in the store clears its pending allocations and partial sums.
A transform stops issuing at once and the sequencer waits for its token line to drain.
A chunk whose head has been sent is finished with its computed values, and no further
chunk of the allocation follows. Items of an aborted bank are taken from ``comb_t`` and
dropped. ``ctl_clear`` returns every control register to its reset value. Store contents
are not cleared and are never read before they are written again.

Rules decided here
------------------

* The gain and noise sums of an update are taken from the allocation's first data symbol
  that uses the update, on every PRB. All symbols of a PRB that use one update carry the
  same scalars.
* Erasure is per PRB and update, as the combiner sends it. The erased flag of a chunk is
  set when every PRB of the allocation is erased on that symbol.
* Chunk flag [2] (aborted) is never set. ``cm_wr`` drops the chunks of an aborted slot.
* Data items carry the chunk head on ``tpd_x_chk`` as well, and their lanes past the end
  of the chunk are zero.
* ``dv/sva/cm_tpd_sva.sv`` is bound in the unit testbench. The top-level file list does
  not list it yet.

Verification
------------

``dv/unit/tpd/tb_tpd.sv`` runs ``tpd_vectors.py`` at time zero. The script writes one
case per transform length (53 lengths, 1 to 13 data symbols, random QPSK-like data with
gain and noise, an occasional erased PRB or power burst), impulse, constant and
full-scale inputs, an all-erased symbol, aborts in the transform and in the readout, a
clear and a reset in the transform, two allocations sharing their PRBs on two layers, and
an allocation of the other bank that arrives while the first is still read out (its first
store write must follow the first allocation's last item). Expected REs come from
NumPy's IFFT with the bound of the numerics, and the LLR scale and flags from an integer
model of the scalar steps.

.. list-table:: Results
   :header-rows: 1

   * - Run
     - Result
   * - seed 1, 4 layers, 74 cases
     - pass, largest error 0.40 of the bound (30.5 LSB on a full-scale input), RMS error
       at most 0.49 of its limit
   * - seed 2, 16 layers
     - pass, largest error 0.40 of the bound
   * - chunk heads, LLR scale, flags, framing, bank busy, abort, clear, reset, bank handoff
     - pass, checker quiet
   * - synthesis of ``cm_tpd`` at 16 layers, slow corner, 2,500 ps, layout estimate
     - 299,785 cells (49,233 registers), met with 10 ps to spare, latest path the radix
       select of the twiddle delay into the twiddle product

The synthesis figure comes from a single-unit run outside the project flow, without
placement, with the symbol memories mapped by the RAM wrapper.
