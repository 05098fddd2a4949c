cm_tpd design notes
===================

``cm_tpd`` turns the combiner's biased estimates of every transform-precoded allocation
into time-domain symbols, one chunk per data symbol, for ``cm_demap_tp``. The integer
steps are in the deprecoding numerics. We keep the store, the radix lanes and the readout
in separate modules around one sequencer, so every lane is the same datapath driven by
the same control words. ``cm_tpd`` itself holds no logic, so that each module can be laid
out on its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cm_tpd_in``
     - takes ``comb_t``, passes each transform-precoded RE on with its lane and frequency
       index, sums ``mu`` and ``v + mu^2`` per allocation and update, keeps the burst and
       erased flags per allocation and data symbol, reports an allocation whose last
       PRB is stored, and drives ``tpd_bank_busy``
   * - ``cm_tpd_addr``
     - store address of an input RE: its pass digits, bank and row, in nine stages, and
       the write enable of its lane
   * - ``cm_tpd_seq``
     - pending allocations, pass plan, store layout of the allocation, scalars of both
       updates, chunk heads and the state machine
   * - ``cm_tpd_pass``
     - digit counter, twiddle indices and leg offsets of every butterfly, and whether the
       pass runs in pairs
   * - ``cm_tpd_legs``
     - bank and row of every butterfly leg, the per-bank read and write controls and the
       token line that times them
   * - ``cm_tpd_rdout``
     - store rows and bank order of every output item of a chunk
   * - ``cm_tpd_twiddle``
     - one twiddle from the three tables, four instances for outputs 1 to 4
   * - ``cm_tpd_lane``
     - one symbol memory (eight banks of 48-bit words behind ``cm_ram_2p``, 512 rows at
       full size, each built of 64-word register files) and its butterfly pipeline, 13
       instances in lockstep
   * - ``cm_tpd_scal``
     - ``mu_avg``, the output factor, the SINR and the LLR multiplier and shift of each
       update
   * - ``cm_tpd_out``
     - puts eight REs in time order, scales them by the chunk factor and queues the items
   * - ``cm_tpd_plan_rom``, ``cm_tpd_twiddle_rom``
     - generated constant tables (``gen_cm_tpd_tables.py``)

Operation
---------

An allocation is processed when the side item of its last data symbol on its last PRB
has been summed. The sequencer reads its pass plan, starts the scalars of both updates,
waits for the store writes already taken to land, and runs the passes. Each pass issues
one butterfly per cycle to all 13 lanes, or a pair of them in a radix-2 or radix-3 pass
after the first. A lane reads the legs from as many different banks, computes the
butterfly in five stages, multiplies the outputs other than output 0 by their twiddles in
parallel (output 0 has the twiddle ``2^16`` and is only shifted) and writes every output
back to the bank and row it was read from, eight cycles after the read. The next pass
starts when the token line is empty. The readout then sends, for every data symbol
``j``, the head and the ``M`` REs of lane ``j`` in time order, eight per cycle.

A pair is the butterfly of first digit ``q1`` (0 or 1) and its twin of ``q1 + 2``, on legs
0 to ``r - 1`` and ``r`` to ``2 r - 1``. The lane has six output slots: slot 0 and slot 5
are shift-only and take output 0 of the butterfly and of the twin, and slots 1 to 4 take
a twiddle each. The sequencer gives the twin's outputs the twiddles of the butterfly's.

.. list-table::
   :header-rows: 1

   * - Pass
     - Legs
     - Slots of legs 0 to ``2 r - 1``
     - Twiddles of slots 1 to 4
   * - radix 2, paired
     - 4
     - 0, 1, 5, 2
     - ``w(1)``, ``w(1)``, unused, unused
   * - radix 3, paired
     - 6
     - 0, 1, 2, 5, 3, 4
     - ``w(1)``, ``w(2)``, ``w(1)``, ``w(2)``
   * - radix 4 or 5, and the first pass
     - ``r``
     - 0 to ``r - 1``
     - ``w(1)`` to ``w(4)``

A paired pass ends after the blocks of ``q1 = 0`` and ``1``, which are the first half of
the allocation, so it takes half the butterfly cycles.

Store layout
------------

We write the address of an RE as its pass digits ``q_1 .. q_P`` (``a = q_1 L_2 + ... +
q_P``) and its time index after the last pass as ``t = q_1 + 4 u`` with ``u = q_2 + r_2
(q_3 + r_3 (...))``. An RE is kept in bank ``4 B + L`` with

.. code-block:: text

   L = (q_1 + sum over p >= 2 of floor(q_p / 2)) mod 4
   B = xor over p >= 2 of (q_p mod 2)

at row ``floor(t / 8)`` of the allocation. The legs of a butterfly differ in one digit
only, and the values ``0 .. r - 1`` of that digit give ``r`` different banks for every
radix. The twin of a pair has ``L`` two higher and the same rows, so the ``2 r`` legs of
a radix-2 or radix-3 pair lie in different banks too. The eight samples of an output item
are ``u = 2g`` and ``u = 2g + 1``, whose ``B`` differ, so an item reads one row of all
eight banks. The checker asserts the first property on every butterfly of the unit
testbench, which runs all 53 lengths.

Allocations are packed by their store offsets, which are multiples of 4, so a row holds
four REs of each of two neighbours when the offset is an odd multiple of 4. Such an
allocation starts at row ``ceil(store_off / 8)`` and keeps its last ``u`` group (four
REs) in the half row below, with ``B`` inverted when needed so that this group lies in
banks 4 to 7. The last half row of an allocation always lies in banks 0 to 3, so
neighbours never meet and each bank needs ``ceil(12 S / 8)`` rows for a store of ``S``
PRBs. ``S`` is the smallest of 273 (what validation admits), ``LAYERS x PRBS`` and
``ALLOCS x PRBS``, because transform-precoded allocations are one layer wide and never
share a layer on a PRB: 410 rows at full size and 36 at the small size. A bank has a
whole multiple of 128 rows (512 at full size, 128 at the small size), because a bank of
fewer rows would be built of flops and cost far more cells than the macros. It is tiled
from 64-word register files, two for every 128 rows. The 128-word register file would
take less area, but the router cannot reach many of its pins without a spacing fault (the
RAM wrapper notes, "Pin access"). The input computes the digits of each frequency index
by multiplying with ``2^14 / r`` for the radices from the last pass down, and ``u`` by
Horner's rule on the way.

.. list-table:: Latency of a 3,240-point, 13-symbol allocation, measured in the unit
   testbench (``tpd_unit_prod``) with ``tpd_x_ready`` high
   :header-rows: 1

   * - Figure
     - Cycles
   * - last store write to the first head (seven passes)
     - 4,565
   * - last store write to last output item
     - 9,842
   * - the same, with an erased 3-PRB allocation offered at the combiner's pace (13 items
       in 48 cycles) from 1,600 cycles after the last store write, which puts it in the
       paired radix-3 passes, from its own last store write
     - 6,630
   * - largest lag of those items behind their offer (a lag of two offers would stall
       the combiner, about 7 cycles)
     - 2
   * - input of the 45,900 items of the 3,240-point allocation offered back to back,
       asserted at most 5 cycles for 4 items
     - 50,216
   * - budget (last store write to last LLR write), asserted on both cases up to the
       last output item
     - 11,000

The seven passes take 4,428 butterfly cycles (810, 810 paired, four times 540 paired and
648) and about 20 cycles of drain each. The readout is 13 chunks of 405 items.

Store ownership
---------------

The store holds one slot at a time. The first data item of a new bank waits on
``comb_t`` while the other bank still has a partly stored allocation, a pending
allocation or a running one. ``tpd_bank_busy[b]`` is high while any of these belongs to
bank ``b``, while an item of bank ``b`` is being stored or summed or is in the address
stages, while the head of a PRB of bank ``b`` waits at the input, and in the cycle an
allocation passes from the input to the queue.

The input holds one item at a time. A data item gives one store write a cycle, one per
layer, and the next item is taken in the cycle in which the held one gives its last
write, so a transform-precoded item of one layer takes one cycle. An item that waited a
cycle more would hold the combiner back on the last PRBs of an allocation, where its
items come at the combiner's full rate.

A store write takes its bank's write port in any cycle in which no butterfly output is
written to that bank. A write that has waited two cycles gets an empty butterfly slot
from the sequencer, so a running transform delays the input by a few cycles at most.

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
* Every table is read across the whole range of its index, although no index passes the
  last entry in operation. An allocation index past the last record reads a copy of the
  record 8 places below, and a sum index past the last allocation reads a copy of the sum
  16 places below (at 24 allocations). The mux already selects these words, so the
  address path gains no logic. The update map covers symbols 14 and 15 by the same rule
  as the others. Symbol flags past the last allocation and lanes past lane 12 read zero,
  and pass 7 takes the radix weight of digit 6. A sum write past the last allocation is
  dropped.
* ``dv/sva/cm_tpd_sva.sv`` is bound in the unit testbench and at the top level. It checks
  that the legs of every butterfly read and write banks of their own and that a store
  write never meets a butterfly write in its bank.

Verification
------------

``dv/unit/tpd/tb_tpd.sv`` runs ``tpd_vectors.py`` at time zero. The script writes one
case per transform length (53 lengths, 1 to 13 data symbols, random QPSK-like data with
gain and noise, an occasional erased PRB or power burst), impulse, constant and
full-scale inputs, an all-erased symbol, aborts in the transform and in the readout, a
clear and a reset in the transform, two allocations sharing their PRBs on two layers, and
an allocation of the other bank that arrives while the first is still read out (its first
store write must follow the first allocation's last item), and a 270-PRB allocation
followed by an erased 3-PRB allocation of the same bank whose store writes arrive while
the first transforms (every erased chunk must have the LLR scale of a zero SINR and zero
REs, and no item may still wait when the combiner offers the item two after it). Expected
REs come from NumPy's IFFT with the bound of the numerics, and the LLR scale and flags
from an integer model of the scalar steps.

.. list-table:: Results
   :header-rows: 1

   * - Run
     - Result
   * - seed 1, 4 layers, 75 cases (``tpd_unit_small``)
     - pass, largest error 0.40 of the bound (31.0 LSB on a full-scale input), RMS error
       at most 0.49 of its limit
   * - seed 2, 16 layers (``tpd_unit_prod``)
     - pass, largest error 0.40 of the bound
   * - seed 3, random start state (``tpd_unit_small_rand``)
     - pass, largest error 0.41 of the bound
   * - chunk heads, LLR scale, flags, framing, bank busy, abort, clear, reset, bank
       handoff, store writes during a transform
     - pass, checker quiet
   * - synthesis of ``cm_tpd`` at full size, slow corner, 2,500 ps, layout estimate,
       border budgets
     - 565,559 cells (63,286 registers, 832 register-file macros of 190,798 um2), met
       with 10 ps to spare, latest path from a lane's data register into its twiddle
       products
   * - the same at the small size (4 layers, 6 PRBs, 24 allocations)
     - 517,551 cells (60,893 registers, 208 register-file macros), met with 3 ps to
       spare, latest path from a lane's data register into its twiddle products

A paired pass uses the arithmetic of two single butterflies, so the errors are the same
with and without pairs, and every output is bit-exact against the integer model. The
synthesis figures come from ``make synth`` with ``cm_tpd`` as the only unit, at full size
on ``de611bf`` and at the small size on ``9e4b249``.

Each lane keeps its own copy of the twiddle registers, so a twiddle register drives the
multipliers of one lane rather than 26 across the 13 lanes. The copies cost 1,872 flops
in the lanes and save 576 in the sequencer. They are marked to be kept, because synthesis
otherwise merges them into one and the small size misses by 20 ps. Tiled from 64-word
register files, the store takes twice the macros of 128-word files, and 190,798 um2 of
macro area at full size against 114,478 um2.

Layout
------

``cm_tpd`` is too large to lay out whole (about 530,000 cells at the small size, most of
them the 13 lanes), so we lay out its five blocks on their own from the unit flow
configuration and constraints. The top holds only wiring, and the 13 lanes share one
layout. Each block takes the parameters that ``cm_tpd`` gives it at the small size (4
layers, 6 PRBs, 24 allocations), which for the lane is a store of 128 rows per bank, the
least a bank is built of. The sizes are listed in ``pnr/pnr.mk`` (``PNR_BLOCKS_cm_tpd``).

The figures of each block, from the run of ``make pnr`` over every unit, are in the
layout notes (``pnr/README.rst``, Results). ``cm_tpd_seq`` is past the 40,000 cells that a
block should stay under, which we accept rather than split its state machine from the
plan, scalar and pass logic.

Each block is timed against its rows of the border budgets (``syn/budgets.tsv``, see
``syn/README.rst``), so a path that crosses several blocks fits in one period when every
border on it keeps to the pairing rule. Three kinds of path pass through a block without
a register, and their rows leave room for them:

* ``cm_tpd_seq`` forms ``engine_busy`` and ``store_fence`` from ``owner_bank`` of
  ``cm_tpd_in``.
* ``cm_tpd_in`` forms ``tpd_bank_busy`` from ``engine_busy``, the offered head and the
  store's busy flags, and ``comb_t_ready`` from ``engine_held``, the clear, the offered
  kind and the store's ready ``re_ready``, which leaves a register of ``cm_tpd_addr``.
* ``cm_tpd_out`` drives ``tpd_x_kind``, ``tpd_x_chk`` and ``tpd_x_data`` through the read
  select of its queue.

The store write acknowledge stays inside ``cm_tpd_addr``. The sequencer gives the write
enables of its next cycle (``wr_en_next``), and the address block registers its stall from
them, so ``re_ready`` and the lane write enables leave registers. The sequencer forms the
same acknowledge from ``wr_en`` for its butterfly bubble, and the testbench checks that
the two agree.
