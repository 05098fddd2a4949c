Combiner and demappers
======================

``cm_comb`` turns whitened sample beats into equalized symbols, ``cm_demap`` turns the
CP-OFDM symbols into LLRs, and ``cm_demap_tp`` does the same for the DFT-s-OFDM chunks
that ``cm_tpd`` produces. The integer steps of all three are in the combiner and
demapper numerics notes.

Combiner
--------

The combiner is one pipeline that moves only when both output skid buffers can take an
item, so a stall on either output freezes the whole datapath and no item is lost. The
ready of ``cond_smp`` is that same advance signal, qualified by the sequencer.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``cm_comb.v``
     - sequencer, W commit handling, per-symbol state, power threshold, outputs
   * - ``cm_comb_wbuf.v``
     - two W sets in registers, per-layer scalars and tags, registered beat read
   * - ``cm_comb_mac.v``
     - ``NL x NA/4`` complex multipliers, adder trees, RE and power accumulators
   * - ``cm_comb_scale.v``
     - gain product, shift with clip, round half up

.. list-table:: Pipeline (``NA`` = 64)
   :header-rows: 1

   * - Token index
     - Stage
   * - 0
     - sample beat and its W columns registered
   * - 1
     - real products and squares
   * - 2
     - complex products and per-antenna power
   * - 3 to 6
     - adder tree, one level per stage
   * - 6
     - power compare when a side token is here
   * - 7
     - RE sum final, gain product starts
   * - 8, 9
     - shift and clip, then round
   * - 10
     - push into the output skid buffers

A multiply and an add never share a stage. The widest single-stage operations are the
38 x 17 gain product and the 71-bit shifter of the scale unit. The W columns are
explicit registers, one per set and antenna, and each multiplier input slot picks one of
eight columns by set and beat.

Each RE accumulator word (the I or Q sum of one layer) has its own register of the
accumulate and first-beat flags. A single shared register would fan the first-beat flag
out to every accumulator and be the latest path of the whole design.

Sequencer
~~~~~~~~~

A head item latches the header and looks up, for every layer, its owner's
transform-precoding bit and data-symbol bitmap, and the slot's update count and update
symbols. One cycle later the next symbol of ``sym_map`` is prepared: its update index,
its sequence number ``wseq + index among used updates``, and whether it is the last
symbol of its update (the release flag). The exponent item of a symbol is accepted only
when that preparation is current and the registered ``sol_commit_count`` is ahead of the
sequence number. At that moment the set's tag is compared with the expected tag (an
assertion), the erase decision is taken, and the per-layer exponents and the power
threshold are computed over the next three cycles.

Per-symbol state is kept in two entries selected by symbol parity, because a symbol's
side item leaves the pipeline while the next symbol's beats are already in it.

Side items
~~~~~~~~~~

The side item of a symbol must follow its twelfth RE. When the next input item is the
exponent item of the next symbol and it can be accepted, that item carries the side
token, so a run of symbols costs no extra cycle. Otherwise (a head follows, the input is
idle, or the next W set is not committed) the sequencer inserts a side token and holds
the input for that cycle. A PRB of 13 symbols therefore takes 638 input cycles plus one
cycle for the head preparation.

W release
~~~~~~~~~

``comb_release_count`` increments when the side token of a symbol with the release flag
leaves the pipeline. The scalars on ``comb_x_scal`` are read from the set at that moment,
before the release, so the producer can never have overwritten them. Releases are in
order because symbols are.

Erasure
~~~~~~~

An erased symbol runs through the same pipeline at the input rate and still waits for
its W set, so erased PRBs keep the commit sequence. Only the outputs are forced to zero.

Demapper of the combiner stream
-------------------------------

``cm_demap`` has an input side and an output side joined by a symbol buffer of two halves
of 12 REs (``cm_ram_2p``, ``NL x 48`` bits an RE).

* The input side runs every data item through ``NL`` grid units (``cm_demap_grid``),
  writes the scaled coordinates and nearest levels to the buffer half of the symbol, and
  sums the decision distance per layer. The side item's multipliers, shifts, drop bits
  and flags are latched for the half. When the side token leaves the grid pipeline the
  distance check runs in two stages and the symbol is queued for output.
* The output side takes queued heads and symbols in order. A head waits until the LLR
  pipeline is empty and goes straight to the output skid buffer. A symbol reads its 12
  REs from the buffer, one a cycle, through ``NL`` LLR cores (``cm_demap_llr``), then
  emits the side item with the counts.

A half is busy from the first data item of its symbol until that symbol's side item
leaves, so the input waits only when both halves are busy. The output side needs about
21 cycles a symbol against 49 input cycles, so the demapper never slows the combiner.

Demapper of the chunk stream
----------------------------

``cm_demap_tp`` chains eight grid units and eight LLR cores, one per lane, and moves only
when its output skid buffer can take an item. The chunk head sets the modulation,
multiplier, shift and flags that travel with each item, and the RE count ``12 N``. After
the last data item one cycle is held for the side item, which carries the counts and the
distance flag of the chunk.

Shared modules
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Latency
     - Job
   * - ``cm_demap_grid``
     - 7
     - derotation, grid scaling, nearest level, clipped decision distance
   * - ``cm_demap_llr``
     - 6
     - coefficient lookup, distance differences, requantization, counts
   * - ``cm_demap_coef``
     - 0
     - generated table of ``A`` and ``B`` per bits-per-dimension, bit and level

The requantization product ``D x llr_mult`` is formed as two 26 x 8 products in one
stage and their sum in the next, because the full 26 x 16 product does not meet the clock
in synthesis.

``cm_demap_coef.v`` is generated by ``gen_demap_coef.py`` in the same folder and then
formatted. The grid and LLR path was checked bit-exact against an exhaustive
nearest-point search on 4,000 random symbols of every modulation, and the hard decisions
of that search against py3gpp's symbol modulation.

Measured
--------

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Combiner and demapper, small size, all outputs always ready
     - 2,085 cycles for 2,062 input items (4 PRBs, 42 symbols)
   * - Chunk demapper, all outputs always ready
     - 98 cycles for 73 input items of 12 chunks
   * - Bit-exact against the integer steps of the numerics notes
     - combiner, demapper and chunk demapper, random stalls, 8 and 6 seeds, sequence
       numbers across the 2^16 wrap
   * - Clear in mid-traffic at three points, then a second case from sequence zero
     - bit-exact, bound checks quiet, 5 seeds
   * - Random two-state initial values
     - bit-exact, 1 seed
   * - Integer LLR steps against py3gpp's soft demodulation, 2,000 noisy QPSK (5 dB)
       and 16QAM (12 dB) symbols
     - hard-decision BER equal within 0.0005, signs agree on 99.65 % (the rest
       round to zero), LLR about 4 times the natural-log value
   * - Synthesis, slow corner, 2,500 ps, layout estimate: ``cm_comb`` at full size
       under the port budgets of ``syn/budgets.tsv``
     - 1,004,177 cells (160,475 registers), met with 55 ps to spare, latest path a
       scale product
   * - Same for ``cm_demap``, symbol buffer in ``cm_ram_2p``
     - 300,446 cells (40,076 registers, 17 macros), met with 9 ps to spare, latest
       path the low half of an LLR core's requantization product
   * - Same for ``cm_demap_tp``
     - 131,590 cells (17,212 registers), met with 1 ps to spare

The synthesis figures are from ``make synth SYN_UNITS=<unit> SYN_THREADS=4`` on commit
``de611bf``. The synthesis notes list each unit's latest path.

Rules decided here
------------------

The interface and architecture leave these points open, and we decide them as follows.

* The side item of ``comb_x`` and ``comb_t`` carries ``sym`` and ``lvalid`` as on the
  data items. On head items ``sym`` and ``lvalid`` are zero, and ``hdr`` is zero on every
  item that is not a head.
* W columns on ``sol_w_data`` carry I in the low 16 bits of each 32.
* The tag's update bit is the update number (0 or 1), not the index among used updates.
* ``ctl_abort`` is sampled when a symbol's exponent item is accepted.
* A chunk whose ``12 N`` is not a multiple of eight ends with a partial item. Its lanes
  past the end carry zero LLRs and are not counted.
* ``dm_llr_flags`` carries ``CM_FL_DIST_BURST`` as an OR over the layers. The layers that
  fired are not visible at the port.
* ``cm_demap_tp`` reports the distance check of a chunk but cannot de-weight it, because
  the chunk's LLRs have left before the check completes.
