Architecture
============

Cantaloupe-MIMO detects up to 16 uplink layers from 64 receive antennas, one PRB at a
time, on a slot that the front end has already written to shared memory. For every PRB we
condition the channel estimate, form W = (H^H H + s2 I)^-1 H^H on a chain of systolic
arrays, and push every data symbol of that PRB through a 256-MAC combiner. Equalized
symbols are demapped to 8-bit max-log LLRs and written in codeword order. Single-layer
DFT-s-OFDM allocations pass through an IDFT store before demapping.

There is one clock and one active-low asynchronous reset, synchronized on deassertion by
``cm_rst_sync``. Every block that is laid out on its own (each unit, ``cm_wr`` whole and
each module of ``cm_tpd``) passes the synchronized reset through one more flop,
``cm_rst_stage``, whose output is the block's internal ``rst_n``. The stage clears at once
and releases on the next clock edge, so every block leaves reset on the same edge, three
edges after ``rst_n`` is sampled high, and each layout times the release from its own
flop. Layer, antenna, PRB and allocation counts are parameters of ``cm_top``, so the small
formal build is the same RTL.

Units
-----

.. code-block:: text

               AXI4-Lite                  rd C (estimates, masks, descriptors)
                  |                          |
               cm_ctl --PRB commands--> cm_fetch <-- rd A, rd B (samples, exponents)
                  |                      |     \
                  |          sample rings|      \estimate ring
                  |                      v       v
                  |                    cm_cond (masks, alignment, whitening, equilibration)
                  |            samples /         \ H~ sets
                  |                   v           v
                  |              cm_comb <--W-- cm_solve <-- cm_chol <-- cm_gram
                  |        x (CP-OFDM) |    \ x (DFT-s layers)
                  |                    v     v
                  |              cm_demap   cm_tpd --> cm_demap_tp
                  |                    \     /
                  +--reports, CQ---->  cm_wr --> wr (LLRs, reports, completion entries)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``cm_ctl``
     - registers, descriptor ring, validation, two table banks, PRB scheduler, cycle
       counter, deadline and abort, completion queue, interrupt, soft reset sequencing
   * - ``cm_fetch``
     - three read managers with 32 outstanding bursts, 4 KB splitting, ID reordering,
       timeouts, the two 1,280-beat sample rings and the estimate ring, clip counts
   * - ``cm_cond``
     - antenna masks, noise whitening with the floor clamp, exponent alignment, column
       equilibration, expected power per PRB-symbol, the 8-set H~ buffer
   * - ``cm_gram``
     - 136-cell triangular array forming the loaded, equilibrated Gram matrix
   * - ``cm_chol``
     - systolic Cholesky with reciprocal-square-root boundary cells and the pivot guard
   * - ``cm_solve``
     - forward and back substitution, W and the full A^-1, per-layer scalars, W commit
   * - ``cm_comb``
     - W double buffer, 16 x 16 complex MAC array, exponent application, unbiasing,
       power check
   * - ``cm_tpd``
     - DFT-s-OFDM store and mixed-radix IDFT, two butterflies a cycle in radix-2 and
       radix-3 passes
   * - ``cm_demap``, ``cm_demap_tp``
     - max-log LLRs, requantization, de-weighting, saturation, erasure, distance check
       (``cm_demap_tp`` on the DFT-s-OFDM chunks, eight REs a cycle)
   * - ``cm_wr``
     - layer demapping into codeword order, write manager, reports, zero-fill,
       completion entries

Shared leaf modules (FIFOs, skid buffers, RAM wrappers, reset synchronizer and reset
stage) are in
``rtl/common`` and the shared constants in ``rtl/include``.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
     - Derivation
   * - Slot
     - 200,000 cycles
     - 500 us at 400 MHz
   * - Full-load combining
     - 170,352 cycles
     - 273 PRBs x 13 symbols x 48 beats, one beat per cycle
   * - Combiner time per PRB
     - 624 cycles
     - 13 x 12 REs x 4 beats
   * - Slot target
     - 190,000 cycles from the doorbell to the completion entry
     - leaves about 19,600 cycles for start-up, stalls and drain
   * - W path initiation interval
     - 128 cycles per channel update per PRB
     - two updates fit in 256 of the 624
   * - W latency
     - at most 640 cycles from H~ to W committed without guard reruns
     - Gram 64, Cholesky pass at most 224, two substitutions of 80 columns, margins
   * - Sample reads
     - 637 beats per PRB
     - 624 data, 13 exponent
   * - Estimate-port reads
     - 74 beats per PRB and update
     - 64 H, 8 exponent, 2 noise
   * - LLR writes
     - at most 32 beats per PRB-symbol
     - the port is ready 90% of cycles, about 43 beats in 48

PRB schedule and framed streams
-------------------------------

``cm_ctl`` walks the PRBs of a slot in ascending order and skips PRBs that no admitted
allocation covers. For each PRB it issues one command, which becomes the PRB header of
every stream downstream. The header is ``CM_HDR_W`` = 256 bits with the fields below
(offsets in ``rtl/include/cm_defs.vh``).

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - bank
     - 1
     - table bank of the slot
   * - first, last
     - 1, 1
     - first and last PRB that the scheduler issues for the slot
   * - erase, abort, rderr
     - 1, 1, 1
     - PRB erased, and its cause (deadline, read error or timeout)
   * - upd_mask
     - 2
     - channel updates used by at least one data symbol of the union
   * - prb
     - 9
     - PRB index
   * - sym_map
     - 14
     - union of the data-symbol bitmaps of the active allocations
   * - layer_mask
     - 16
     - layers of the active allocations
   * - alloc_map
     - 24
     - active allocations, bit ``i`` for allocation ``i`` (bits at ``ALLOCS`` and above
       are zero)
   * - wseq
     - 16
     - sequence number of the PRB's first W set
   * - slot
     - 8
     - slot number modulo 256
   * - kp
     - 4
     - MMSE-IRC interference columns ``K_p`` of the PRB, 0 with MMSE-IRC off
   * - fallback
     - 1
     - a residual read of the PRB failed, so the PRB runs plain MMSE (set by ``cm_fetch``)
   * - owner
     - 16 x 5
     - allocation index that owns each layer on this PRB

Symbol ``l`` uses update 0 when the slot has one update or when ``2 l <= s0 + s1``, and
update 1 otherwise. A PRB's used-update mask marks the updates that at least one symbol
of ``sym_map`` selects.

Every framed stream is a valid/ready stream with a 2-bit ``kind`` (head, side item, data)
and carries the header on its head item. Counts are fixed by the header and the table
bank alone. Errors, erasures and abort never drop a header or change a count; they zero
values and set flags.

.. list-table::
   :header-rows: 1

   * - Stream
     - Items per PRB, in order
   * - ``ctl_cmd`` (ctl to fetch)
     - the header alone
   * - ``fet_smp`` (fetch to cond)
     - head; then for each symbol of ``sym_map`` in ascending order one exponent item
       (``kind`` = side, ``4 NA`` exponent bits in memory order) and 48 sample beats
   * - ``fet_est`` (fetch to cond)
     - head (with the 64-bit clip mask ``fet_est_clip``); then for each used update in
       ascending order the ``4 NL + NL/2 + 2`` beats of its estimate record, followed,
       when ``kp`` is nonzero, by the 49 beats of its residual record
   * - ``cond_smp`` (cond to comb)
     - head; then for each symbol of ``sym_map`` one side item with the signed block
       exponent ``cond_smp_sexp`` and expected power ``cond_smp_epow``, and 48 beats of
       whitened, aligned mantissas (masked antennas zero)
   * - ``comb_x`` (comb to ``cm_demap``)
     - head; then for each symbol of ``sym_map`` 12 data items, one per subcarrier, each
       with ``NL`` equalized symbols (``comb_x_lvalid`` marks the CP-OFDM layers whose
       allocation has data on the symbol), then one side item with the symbol's flags
       and the per-layer scalars of the W set used
   * - ``comb_t`` (comb to tpd)
     - head; then for each symbol of ``sym_map`` on which a transform-precoded
       allocation of the PRB has data, 12 data items of biased estimates and one side
       item with per-layer mu, error variance and flags
   * - ``dm_llr`` (``cm_demap`` to wr)
     - head; then for each symbol of ``sym_map`` 12 data items of ``NL x 8`` LLR bytes
       and one side item with per-layer saturation and zero counts and the burst flags
   * - ``tpd_x``, ``dt_llr``
     - framed by chunk instead of PRB: one head item per (allocation, data symbol) and
       ``12 N / 8`` data items of eight REs in time order

A few rules hold on every stream and W path handshake:

* A unit may keep the header on its output for every item of the PRB, but a consumer
  reads it only on the head item. Side items of ``comb_x`` and ``comb_t`` carry the
  symbol and layer-valid fields of their symbol; lanes outside ``lvalid`` are zero.
* Ready outputs are low in reset and in the cycle of ``ctl_clear``, and a transfer in
  that cycle is dropped by both sides.
* An abort seen by ``cm_cond`` at a PRB's estimate head sets the erase and abort bits of
  that PRB's header on ``cond_smp`` and ``cond_rpt`` and the erase bit of its set tags.
* A PRB with no used update (no data symbol in ``sym_map``) yields a head and a report
  and no H~ set.
* Items on ``gram_a`` and ``chol_l`` move only in cycles where valid, ready and
  ``sol_adv`` are all high. ``cm_solve`` frees H~ buffer entries in the order it receives
  them.
* Each H~ buffer read port registers the erased flag of its set along with the read. The
  flag's reset and clear value never reaches ``cm_gram``, which takes ``cond_hrd_data``
  only after a read that followed the last reset or clear.

Allocation tables
-----------------

``cm_ctl`` exports both table banks as one flat vector ``ctl_tab`` of
``2 x CM_BANK_W`` bits, laid out as in ``rtl/include/cm_tab.vh``: a slot record followed
by ``CM_MAX_ALLOCS`` allocation records and the MMSE-IRC record. The layout is the same
in every build. Only the first ``ALLOCS`` allocation records of a bank are held in flops,
the rest read as zero, and the units look at the first ``ALLOCS`` records alone. Units index it with the header's bank and owner
fields. A bank is written only by validation and stays unchanged from the moment its slot
starts until it is released.

A bank is released when its slot completes normally, or, after an abort, when three
things have happened: ``cm_wr`` has captured the zero-fill context
(``wr_abort_ack``), ``cm_wr`` has retired every PRB that the scheduler issued for the
slot (``wr_prb_retire``), and ``cm_tpd`` holds no data of the bank (``tpd_bank_busy``
low). Erased PRBs therefore never read a table that a later descriptor has
overwritten.

The descriptor reader's address register (``ctl_drd_addr``) is loaded on every transition
into a state that presents a read, and ``cm_fetch`` takes the address only with
``ctl_drd_valid``, so its reset value is never observed.

W commit protocol
-----------------

W sets form one sequence, numbered in PRB order and then update order, counting used
updates only. The numbering continues across slots; every header carries the sequence
number of its PRB's first set. ``cm_solve`` produces and ``cm_comb`` consumes a two-set
buffer.

* ``cm_solve`` writes set ``k mod 2`` only while ``sol_commit_count - comb_release_count``
  is below 2, and increments ``sol_commit_count`` after the last coefficient and the
  per-layer scalars of set ``k`` are written.
* ``cm_comb`` derives the sequence number it needs from its headers, waits until
  ``sol_commit_count`` exceeds it (modulo 2^16), and reads set ``k mod 2``. Each set
  carries a tag (slot, PRB, update, bank, erase) that an assertion compares with the
  consumer's expectation.
* ``cm_comb`` increments ``comb_release_count`` after the last symbol that uses the set,
  so releases are in order and never precede the commit.
* Both tags reset to zero, but that value is never observed. A tag is read only for a
  committed set, and every commit writes its tag.
* ``cm_solve`` drives one advance enable ``sol_adv``. When no set is free the whole Gram,
  Cholesky and solve pipeline freezes, so no partial result is lost.
* Matrices leave ``cm_chol`` in sequence order. A rerun holds back the matrices behind
  it. An erased set is committed in its place, marked erased.

Unit boundaries
---------------

Every unit has ``clk``, the synchronized reset and ``ctl_clear``, a one-cycle pulse
from ``cm_ctl`` at the end of a soft reset that returns all processing state to its reset
value. Units that read the tables take ``ctl_tab`` and ``ctl_abort[1:0]`` (level, per
bank, set at the deadline until the bank is released). Signals are named after the
unit that drives them.

A unit takes the synchronized reset on ``rst_in_n`` and resets itself from its own stage.
``cm_wr`` does the same at its top and gives the staged ``rst_n`` to all of its modules.
``cm_tpd`` takes the reset on ``rst_n`` and passes it unchanged to the ``rst_in_n`` of
each of its blocks.

.. list-table:: Control, fetch and write
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``ctl_cmd_valid/ready/hdr``
     - ctl, fetch
     - PRB commands
   * - ``ctl_drd_valid/ready/addr/bytes``
     - ctl, fetch
     - descriptor or health-mask read on manager C (``bytes`` up to 1,024)
   * - ``fet_drd_valid/data/last/err``
     - fetch, ctl
     - its data beats in order, ``err`` on the last beat if any beat failed
   * - ``ctl_cfg_*``
     - ctl, units
     - ``clip_thresh``, ``dead_thresh``, ``burst_thresh``, ``noise_floor``,
       ``rd_timeout``, ``evm_thresh``
   * - ``ctl_quiesce``
     - ctl, fetch and wr
     - soft reset in progress: issue no new address, finish accepted bursts
   * - ``fet_idle``, ``wr_idle``
     - fetch, wr, to ctl
     - nothing outstanding on the unit's managers
   * - ``ctl_slot_valid/ready/bank/empty``
     - ctl, wr
     - a slot in ``bank`` starts; ``empty`` when no PRB will be issued for it
   * - ``wr_prb_retire``, ``wr_prb_retire_bank``
     - wr, ctl
     - one pulse per PRB header that the writer has finished with
   * - ``wr_abort_ack[1:0]``
     - wr, ctl
     - zero-fill context of the aborted slot in that bank captured
   * - ``tpd_bank_busy[1:0]``
     - tpd, ctl
     - tpd holds data of that bank or reads its table
   * - ``wr_done_valid/ready/slot/wrerr/erased``
     - wr, ctl
     - every LLR and report write of the slot has its B response
   * - ``ctl_cqe_valid/ready/addr/data``
     - ctl, wr
     - completion entry to write, 256 bits
   * - ``wr_cqe_done``, ``wr_cqe_err``
     - wr, ctl
     - B response of the completion entry

.. list-table:: W path
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``cond_hset_valid/ready/idx/info/dexp``
     - cond, gram
     - an H~ set in buffer entry ``idx`` (0 to 7) is complete
   * - ``gram_hrd_en/set/ant``, ``cond_hrd_data``
     - gram, cond
     - read port 1 of the H~ buffer: row ``ant``, all layers, one cycle latency
   * - ``sol_hrd_en/set/ant``, ``cond_hrd2_data``
     - solve, cond
     - read port 2 of the H~ buffer
   * - ``sol_hset_free/idx``
     - solve, cond
     - buffer entry free again
   * - ``gram_a_valid/ready/kind/info/dexp/load/data``
     - gram, chol
     - head, then row ``k`` of the loaded Gram matrix for ``k`` = 0 to ``NL - 1``
   * - ``chol_l_valid/ready/kind/info/dexp/load/drop/data``
     - chol, solve
     - head, then row ``k`` of L with ``l_kk`` and ``1/l_kk``
   * - ``sol_adv``
     - solve, gram and chol
     - advance enable of the W path
   * - ``sol_w_we/set/ant/data``
     - solve, comb
     - W column of one antenna for all layers
   * - ``sol_w_sc_we/set/tag/data``
     - solve, comb
     - per-layer scalars and tag of a set
   * - ``sol_commit_count``, ``comb_release_count``
     - solve, comb
     - W commit protocol counters
   * - ``sol_rpt_valid/ready/tag/sinr/mu/drop``
     - solve, wr
     - per-layer SINR, gain and drop flags of each committed set
   * - ``sol_rpt_vdrop``
     - solve, wr
     - virtual columns that the pivot guard dropped in the set (MMSE-IRC)
   * - ``cond_rpt_valid/ready/hdr/clip/dead/nfloor``
     - cond, wr
     - per-PRB antenna flags
   * - ``cond_rpt_pres``
     - cond, wr
     - residual power per live antenna of each used update (MMSE-IRC)

``info`` is the set's travelling record ``{owner, layer_mask, tag, idx}`` of
``80 + 16 + CM_TAG_W + 3`` bits, least significant field last. MMSE-IRC extends it (IRC
streams, below).

Samples, look-ahead and conditioning
------------------------------------

PRB-symbols are read alternately on manager A and manager B, counted in issue order
from reset or a soft reset, and one burst never holds two PRBs. Each has a 1,280-beat
ring that is both the reorder buffer and the combiner's look-ahead. ``cm_fetch``
reserves ring space at issue, in PRB-symbol order, and writes each returning beat to the
slot that its tracker entry names. A PRB's head is emitted on both streams only when
every read of the PRB has completed or timed out, so the erase flag and the clip mask in
the head are final.

The antenna mask of PRB ``p`` is the health mask, plus antennas whose clip count crosses
``CLIP_THRESH``, plus antennas whose whitened estimate energy is below ``DEAD_THRESH``.
The mask applies to H and to the samples: a masked antenna's samples are forced to zero
before exponent alignment and the power sum, so a stuck antenna neither sets the common
exponent nor triggers the burst check.

The power check compares each PRB-symbol's received power, summed by ``cm_comb`` as the
beats pass, with the expected power from ``cm_cond``: the sum of the whitened column
norms over the layers whose allocation has data on that symbol, plus the live antenna
count. ``cm_demap`` adds a second check on the mean squared distance to the nearest
constellation points, which finds bursts that the power check cannot separate at high
SNR.

Deprecoding
-----------

A transform-precoded allocation can be transformed only when its last PRB has been
combined, because every output sample of a data symbol depends on every subcarrier. When
such an allocation holds the slot's last PRB, the deprecoder's work after the last store
write adds to the combiner's time, so this tail sets the slot time. A full-load slot
without one completes in about 178,300 cycles (``make test``, ``top_full_load``), which
leaves about 11,700 cycles to the 190,000-cycle target, and we budget 11,000 cycles from
the last store write to the last LLR write. The passes of a 3,240-point allocation take
about 4,600 of them. At 256QAM every output item of the readout is one write beat, 5,265
in all, so the budget holds only while the writer keeps at least 0.85 beats a cycle within
a chunk with ``wready`` high 90% of cycles. The unit bench checks the budget up to the
deprecoder's last output item, and the writer's production bench checks the rate
(``wr_unit_prod``).

``cm_tpd`` keeps one symbol memory per data symbol, eight banks each, and runs the 13
transforms in lockstep, one butterfly issue per cycle on every lane. The tail of a
3,240-point allocation with 13 symbols is the seven passes and the readout of 13 chunks
at eight REs a cycle (5,265 cycles). To shorten the passes, a radix-2 or radix-3 pass
after the first issues two butterflies a cycle:

* The twin of a butterfly has the first digit ``q1`` two higher and every other digit
  equal. It reads the same rows and takes the same twiddles, and its legs lie in banks
  whose ``L`` is two higher, so a pair of radix-3 butterflies reads six different banks
  and a pair of radix-2 butterflies four.
* The first pass is radix 4 on ``q1`` itself and cannot pair. Radix-4 and radix-5 passes
  would need more than eight banks or a second set of twiddle multipliers, and run one
  butterfly a cycle.
* The lane forms the twin in the same stages as the butterfly. Its output 0 is written
  through a second shift-only output, and its other outputs use the twiddle multipliers
  that a radix-3 or radix-2 butterfly leaves free.

With the pairs the passes of 3,240 points take 4,428 butterfly cycles, against 7,398 at
one butterfly a cycle. A pair uses the arithmetic of two single butterflies, so the
outputs are the same bit for bit. The tail measured in the unit bench is 9,842 cycles
(``make test``, ``tpd_unit_prod``), against 12,811 without the pairs.
Two other ways are not built, and their figures are estimates. A readout of 16 REs a cycle
would save about 2,300 cycles in a 16QAM slot, because the write port then limits it,
but it widens the chunk demapper and the writer's packer. Issuing the PRBs of
transform-precoded allocations first helps only where other PRBs remain to be combined,
three in the 270-PRB case, and changes the scheduler's PRB order.

The store is sized by the build. Validation admits transform-precoded allocations of up
to 273 PRBs in total, each one layer wide, and no two share a layer on a PRB, so a build
never stores more than the smallest of 273, ``LAYERS x PRBS`` and ``ALLOCS x PRBS`` PRBs.
The plan and twiddle tables keep the rows that the longest length of ``PRBS`` PRBs can
address.

The burst and erased flags of each allocation and data symbol are reset, but the reset
value of the erased flags cannot be seen at the outputs. The side item of every data
symbol on an allocation's first PRB writes its flag without reading it, and the sequencer
reads the flags of an allocation only after its last PRB has been summed, so every flag
it reads has been written since reset. The proof ``m16_tpd_erased_reset`` (``make eqy``)
compares ``cm_tpd_in`` with a copy that resets the flags to one and shows by induction
that every flag agrees with the copy once its first PRB has written it. That the
sequencer reads only such flags rests on the combiner sending a side item for every data
symbol of every PRB, and is not proved.

Errors, abort and reset
-----------------------

* Read error. SLVERR, DECERR or a tracker timeout on any read of PRB ``p`` erases PRB
  ``p``. Its W sets are committed in sequence, marked erased, and all its LLRs are zero
  and flagged. A timed-out tracker entry frees its ring space at once. The entry and its
  ID stay busy until the last beat arrives, and late data is dropped.
* Pivot guard. A pivot below the floor reruns the Cholesky with raised loading. If it
  fails again, the pass is rerun with the loading that the numerics prove clears the
  floor, and the failing layers are flagged as dropped. A dropped layer stays in A. mu
  and SINR always come from the full A^-1 and the loading applied to each layer.
  Each pair leaving the column scaling carries the pass generation, and the guard takes
  a pair only where it is valid and of the current generation. The generation returns to
  0 with reset and clear, and the first enabled cycle reloads the whole output pair, so
  of the pair's reset value only the valid and generation fields are ever observed.
* Deadline. At the deadline ``cm_ctl`` issues no more PRBs for the slot and raises
  ``ctl_abort`` for its bank. PRBs already issued flow on as erased with their full
  counts. ``cm_wr`` drops their LLRs, captures a zero-fill context (per allocation, the
  first chunk not yet issued) and writes full beats of zeros over the unwritten ranges in
  the background, with at least one write beat in four.
* Soft reset. ``cm_ctl`` raises ``ctl_quiesce``. When ``fet_idle`` and ``wr_idle`` are
  both high it pulses ``ctl_clear`` and raises ``STATUS.READY`` again.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Ports
   * - Sample rings
     - 2 x 1,280 x ``DW`` bits
     - bus write, one in-order read
   * - Estimate ring
     - 512 x ``DW`` bits
     - bus write, one read
   * - H~ buffer
     - 8 sets x ``NA`` rows x ``NL`` complex
     - one write, two reads
   * - TPD store
     - 13 x 3,276 complex at full size, 13 x 288 at the small size, in eight banks per
       lane of whole multiples of 128 rows, built of 64-word register files
     - combiner write, lane read and write
   * - Demapper symbol buffer
     - 2 x 12 x ``NL`` x 48 bits
     - combiner write, LLR core read
   * - LLR staging
     - 2 x 12 x ``NL`` x 8 bytes
     - demap write, chunk read
   * - Writer report sums
     - 3 x ``ALLOCS`` x 478 bits
     - update write, update or report read
   * - Cholesky entry store
     - 4 matrices x ``NL (NL + 1) / 2`` x 64 bits, in ``2 NL`` banks
     - row write, pair read
   * - Cholesky factor buffer
     - ``NL (NL + 1) / 2`` x 64 bits, in ``2 NL`` banks
     - pair write, row read

Every RAM sits behind ``cm_ram_1p`` or ``cm_ram_2p``. The platform's macros are single
port without write masks, so arrays that need a read and a write in one cycle are banked
or mapped to the two-port register file.

Writer contexts
---------------

``cm_wr`` keeps three slot contexts (two live banks and one aborted slot that is still
zero-filling), each with a record per allocation, all sized by ``ALLOCS``. A context
copies the table records at the slot start, because after an abort the bank is released
while the zero-fill and the reports still need them.

We split the per-allocation state by who updates it:

* Issue progress and the report counters (saturated and forced-zero LLRs per layer,
  power and distance bursts, erased PRBs, write errors) stay in flops. The chunk
  scheduler, the DFT-s-OFDM packer, the zero-fill engine and the write responses can
  hit one allocation in the same cycle, and none of them can be held back.
* The report sums (SINR and gain sums, W set count, dropped layers and the three antenna
  flag ORs) are updated only by ``sol_rpt`` and ``cond_rpt``, which have ready signals.
  They sit in the report sums RAM, one word per context and allocation, on the two-port
  register file, so a read-modify-write step can read one word while it writes the
  previous one. The writer takes one record at a time and updates its allocations one per
  cycle. A record's allocations are distinct and records are separated by a cycle, so no
  step reads a word that the step before it is writing.

The W set and antenna reports are registered where they enter the writer, so the sums do
not sit behind the input budget of ``sol_rpt``.

The DFT-s-OFDM chunk writer loads its drop flag with every head it takes and reads it only
while it packs a chunk. Before the first head after a reset its window holds fewer bytes
than a beat and emits nothing, so the reset value of the flag is never observed. The miter
``m27_wr_tp_drop_reset`` proves this for the chunk writer at 8 antennas.

Cholesky storage
----------------

``cm_chol`` writes its held matrices a row at a time and reads them two elements at a
time in column-major order, and it does the opposite with the factor. We therefore bank
both arrays by column and by row parity. Each lower-triangle element ``(i, j)`` lives in
bank ``(j, i mod 2)``, at word ``i/2 - j/2`` (integer halves) of its matrix. A row
touches each column bank once, and the two elements of a pair are either adjacent rows of
one column or sit in two columns, so every bank sees at most one write and one read per
cycle. Each bank is a ``cm_ram_2p`` of 64-bit words, at most 2,048 bits in the entry store
and 512 bits in the factor buffer at 16 layers, so the wrapper builds every bank from flops
with a registered read, and no array of the unit reaches the 4,096-bit memory limit. At 16
layers the store holds 36,864 bits and the buffer 9,216.

The store is read one pair ahead of the issue, and the pass loading is added to the
diagonal on the registered read data, so the read adds no cycle to a pass. The factor
buffer reads the next row when the output takes the current item, so its read register
holds the row shown on ``chol_l`` while the output waits.

Substitution storage
--------------------

``cm_solve`` holds no RAM. Its factor store (``L`` and ``1/l_kk`` of four factors, 32,768
bits) and the inverse ``M`` (16,384 bits) are read far wider than a macro port:

* every substitution stage reads its own column or row of ``L`` in every cycle, 240
  entries in all, each from the slot of the column that the stage holds;
* a unit column writes one entry of every row of ``M``, and the scalar pipeline then
  reads one whole row per cycle.

Both are kept in flops, in banks of one row each (at most 1,024 bits), so no array
reaches the memory limit of synthesis. Every stage registers its slot select before its
multipliers, and the scalar pipeline registers the row it selects. Banked single-port
macros would need skewed writes and a rotation on both sides for arrays this small. The
Storage section of the Cholesky and solve notes has the details.

MMSE-IRC
--------

This section places MMSE-IRC in the units and re-derives the budgets that it touches. The interface is in :doc:`interface` (MMSE-IRC) and the arithmetic in
:doc:`numerics/irc`.

IRC adds up to ``K_p`` virtual columns to a W set, in the positions that the PRB's layers
leave free, so the Gram, Cholesky and solve arrays keep their size and their interval per
set. Most of the cost is on the estimate side: every used update of a PRB with
``K_p > 0`` brings a residual record of 49 beats, and ``cm_cond`` turns it into virtual
columns before the set can start. Sets with virtual columns take a 24-bit reciprocal in
the pivot stages, within the Cholesky pass of the base.

.. list-table::
   :header-rows: 1

   * - Unit
     - Addition for MMSE-IRC
   * - ``cm_ctl``
     - validates words 12 to 14, forms ``gm`` and ``gexp`` with a ``cm_rsqrt`` cell of
       its own, and puts ``K_p`` (4 bits) in every PRB header
   * - ``cm_fetch``
     - one estimate job per used update of ``4 NL + NL/2 + 2 + 49`` beats when
       ``K_p > 0``, in two address ranges. An error or timeout on the residual part sets
       a fallback bit in the PRB header instead of erasing the PRB, and the residual beats
       still leave on ``fet_est``, so the item count stays fixed by the header
   * - ``cm_cond``
     - group sums, residual power, virtual columns, the position map and the MMSE-IRC
       expected-power rule
   * - ``cm_gram``
     - position mask in place of ``layer_mask``, and the loading clamp of virtual
       positions
   * - ``cm_chol``
     - works on positions, and a second Newton step gives the pivot stages a 24-bit
       reciprocal on sets with virtual columns (that of ``cm_recip`` on the others)
   * - ``cm_solve``
     - writes W rows and scalars through the position map, zero scalars for layers
       outside the mask, dropped virtual count on ``sol_rpt``
   * - ``cm_comb``, ``cm_demap``, ``cm_tpd``
     - none, because the layer mask and the expected power keep their formats
   * - ``cm_wr``
     - the MMSE-IRC report fields and completion flag

IRC streams
~~~~~~~~~~~

The MMSE-IRC fields use bits that are zero with MMSE-IRC off, so a unit that ignores them
works as in the base detector. Their offsets and widths are in ``rtl/include/cm_defs.vh``
and ``rtl/include/cm_tab.vh``.

Slot constants travel in a record of their own after the last allocation record of each
table bank (``CM_IR_LO``), so the slot record keeps its layout. ``cm_ctl`` writes them at
validation, and all four are zero when ``gamma`` or ``K_max`` is zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``CM_IR_RESBASE``
     - 40
     - ``residual_base``
   * - ``CM_IR_KMAX``
     - 4
     - ``K_max``
   * - ``CM_IR_GM``, ``CM_IR_GEXP``
     - 16, 6
     - ``gm`` and signed ``gexp`` of the virtual-column scale

The PRB command carries ``kp`` (``CM_HDR_KP_LO``, bits [99:96]) with
``K_p = min(K_max, NL - L_p, 12)``. ``cm_fetch`` sets ``fallback`` (``CM_HDR_FALLBACK``,
bit 100) in the heads of both of its streams when a residual read of the PRB ended with
SLVERR, DECERR or a timeout. An erased PRB never has ``fallback`` set, because erasure
takes precedence and the PRB is not counted as fallen back. ``kp`` keeps its value on an
erased or fallen-back PRB.

On ``fet_est``, each used update with ``kp`` nonzero brings ``4 NL + NL/2 + 2 + 49`` data
beats: the estimate record, then the residual record in memory order (its exponent beat,
then 12 REs of four beats). Every item is of kind data, and the count follows from the
header alone. ``cm_fetch`` sends the residual beats right behind the estimate beats with no
idle cycle while ``fet_est_ready`` is high, so a consumer that takes one beat per cycle
sees 123 beats in 123 cycles at full size. The residual beats are zero when ``fallback``
is set, and every beat is zero on an erased PRB.

The H~ set record is ``CM_INFO_IRC_W`` bits wide. The base record sits in the low
``CM_INFO_W`` bits, and the fields below sit above it.

.. list-table::
   :header-rows: 1

   * - Field
     - Offset
     - Bits
     - Value
   * - ``cmap``
     - ``CM_INFO_CMAP_LO``
     - 16 x 4
     - layer at position ``k`` in bits ``4k + 3`` to ``4k``, the identity when ``kv`` is
       zero
   * - ``kv``
     - ``CM_INFO_KV_LO``
     - 4
     - virtual columns used by the set, 0 on fallback and for an erased set
   * - ``kp``
     - ``CM_INFO_KP_LO``
     - 4
     - ``kp`` of the header
   * - ``fb``
     - ``CM_INFO_FB``
     - 1
     - ``fallback`` of the header

With ``kv`` nonzero, positions ``L_p`` and above hold zero in ``cmap``, and with ``kv``
zero, positions ``NL`` and above do. ``cm_cond`` fills the fields, and
``cm_gram`` and ``cm_chol`` pass them on unchanged with the rest of ``info``. The record
reaches ``cm_wr`` on ``sol_rpt_info``, which then carries ``kp`` and ``fb`` of every set.

The two report streams add one field each:

* ``sol_rpt_vdrop`` (``CM_VDROP_W`` = 4 bits) is the popcount of the drop flags of
  positions ``L_p`` to ``L_p + kv - 1``, and zero when ``kv`` is zero.
* ``cond_rpt_pa`` (2 x ``CM_PRES_W`` = 64 bits) holds ``pa`` of update 0 in bits
  [31:0] and of update 1 in [63:32], in UQ16.16. A field is zero for an unused update, on
  an erased PRB, with ``kp`` zero and on fallback.

The writer counts a set into the mean residual power when its PRB has ``kp`` nonzero and
neither ``fallback`` nor erase, so no valid bit travels with ``pa``.

Estimate path of ``cm_cond``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The residual beats follow the noise beats of the same record. So that the receive stage
takes one beat per cycle, it keeps both noise beats in registers and runs the noise lanes
(16 cycles per record) while the residual beats arrive, rather than holding
``fet_est_ready`` low while the lanes work. The first pass starts when the
whitening factors are ready, reads the ``4 NL`` H beats and then the 48 residual beats
that have landed meanwhile, and accumulates the group sums and the residual power on the
way. The second pass writes the layer columns and the virtual columns of the set in
position order, at most ``4 NL`` layer-quarters, as for a set without virtual columns.

.. list-table:: Added storage at 16 layers and 64 antennas
   :header-rows: 1

   * - Array
     - Size
     - Ports
   * - Record store, residual part
     - 2 copies of 144 x 512 bits (48 beats for each of the 3 slots)
     - receive write, one pass read each
   * - Residual exponents
     - 3 beats of 512 bits
     - receive write, first pass read
   * - Group sums
     - 2 x 12 x 64 complex 20-bit values (61,440 bits)
     - first pass write, second pass read

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - With MMSE-IRC
     - Derivation
   * - Estimate-port intake
     - 123 beats per PRB and used update
     - 74 estimate and 49 residual beats, 0.39 beats per cycle at two updates per 624
       cycles
   * - Receive interval of ``cm_cond``
     - 125 cycles, within the 128 of the W path
     - 123 beats at one per cycle with no bubble between the records, plus the 2 cycles
       of handoff of the measured base interval (92 = 74 + 16 + 2), with the 16 noise-lane
       cycles hidden under the residual beats
   * - First and second pass
     - 113 and at most 64 cycles per set
     - ``4 NL`` H beats plus 49 residual beats, and at most ``4 NL`` writes
   * - Gram, Cholesky, solve intervals
     - as in the base: 64, 83 and 85 cycles per set measured
     - ``L_p + K_p <= NL``, so every set has the base size
   * - W latency, H~ set to commit
     - 592 cycles measured with and without virtual columns (``make test``,
       ``wpath_unit_prod``), against the 640-cycle budget
     - the pivot reciprocal takes 7 cycles, so the Cholesky pass stays at 224
   * - Estimate head to first H~ set
     - 303 cycles measured for a lone PRB, 53 more than the 250 of the base
       (``make test``, ``cond_set_prod``)
     - the first pass reads 49 more beats after the H beats
   * - W latency, estimate head to commit
     - 53 cycles more than the base
     - the set starts later, and the pass keeps its length

The residual adds 53 cycles in front of the H~ set, which lands in the look-ahead that
the rings must cover.

A PRB's heads leave ``cm_fetch`` only when every read of the PRB has finished, so its
samples wait in the rings while its W is formed. For the combiner to start PRB ``p``
without waiting, the last sample read of ``p`` must issue at least
``T = T_read + 49 + T_lead`` cycles before the start, where ``T_read`` = 400 is the
largest read latency, 49 cycles return one PRB-symbol, and ``T_lead`` is the time from
the heads to set ``(p, 0)`` committed with one guard rerun. Over ``T`` the combiner
takes 0.510 beats a cycle from each ring (637 beats per 624 cycles over two rings), and
the ring must also hold the 343 beats of ``p`` itself (7 PRB-symbols of 49 beats), so a
ring needs at least ``0.510 T + 343`` beats.

.. list-table:: Ring depths at 400 cycles of read latency with one guard rerun
   :header-rows: 1

   * - Ring
     - Base
     - With MMSE-IRC
     - Provided
   * - Sample ring, per port
     - ``T_lead`` = 250 + 640 + 224 = 1,114, ``T`` = 1,563, 1,141 beats
     - ``T_lead`` = 303 + 640 + 224 = 1,167, ``T`` = 1,616, 1,168 beats
     - 1,280
   * - Estimate ring
     - 4 records of 74 beats, 296 beats
     - 4 records of 123 beats, 492 beats
     - 512

Both columns use the 640-cycle bound of the W latency rather than the measured 592, and
the 224-cycle Cholesky pass for the rerun. The IRC column adds the measured 303 cycles
from estimate head to set. The estimate ring must hold the records of the PRB whose heads
are next and of the PRB after it, two updates each. A record taken by ``cm_cond`` frees
space for the records two PRBs ahead, which land within 400 + 123 cycles, well before
their heads at least 1,248 cycles later in a full-load slot. The 1,280-beat sample rings
and the 512-beat estimate ring therefore suffice, with 112 beats and 20 beats to spare.
The estimate ring fits exactly four IRC records, so a record layout that grows by a single
beat per record (125 beats) would need a deeper ring.

The full-load slot with IRC on has ``K_p = 0`` on every PRB (16 layers) and reads no
residual (178,357 cycles, ``make test``, ``top_irc_full_load_prod``). A slot of 12 layers
on every PRB with ``K_max = 4`` and two updates keeps the combiner's 624 cycles per PRB
and finishes in 178,333 cycles (``make test``, ``top_irc_twelve_layers_prod``).
