Cholesky and solve
==================

``cm_chol`` and ``cm_solve`` are the back half of the W path. They take the loaded Gram
matrix of each H~ set from ``cm_gram``, factor it, and commit W and the per-layer scalars
to the combiner. The integer steps of both units are defined in the Cholesky and solve
numerics.

Cholesky pipeline
-----------------

We factor with one pipeline stage per pivot rather than with one array that loops over
the pivots. Stage ``k`` computes the reciprocal of pivot ``k`` and applies the update of
pivot ``k`` to the trailing matrix while the matrix streams through it, so several
matrices are in the pipeline at once, each in a different stage. This is how the unit
reaches its interval with a pass latency of about two intervals.

* The lower triangle travels in column-major order, two elements per cycle (a *pair*),
  with the row and column of each element beside it. A 16-layer matrix is 68 pairs.
* Elements keep their position in the stream. Stage ``k`` captures column ``k`` as it
  passes, starts the pivot reciprocal on the pivot, and rewrites every element of a later
  column with ``a - P y 2^-(23+e)``. Earlier columns and column ``k`` pass unchanged.
* Each pair carries a bit that says whether its set has virtual columns (``kv > 0``).
  The stage latches it with the pivot and takes ``recip24`` for such a set and the
  reciprocal ``y1 2^6`` of ``cm_recip`` for any other (Cholesky numerics, Reciprocal and
  reciprocal-square-root cells).
* The reciprocal is ready 7 cycles after the pivot enters a stage, and a trailing
  element needs it 4 cycles after it enters. When fewer than 3 pairs separate the pivot
  from the first trailing element, the stage delays the whole stream by the difference.
  Every stage is then a fixed delay of 8 to 10 cycles, which keeps the control to a valid
  bit per pair.
* After the last stage a collector takes the reciprocal square root of each diagonal
  element with ``cm_rsqrt``, scales its column, and writes the factor into the factor
  buffer. The collector compares each pivot with its floor on the way.

The pivot reciprocal computes the integers of the numerics in fewer steps than they are
written:

* The clamp ``max(d, 4)`` shares the cycle of the normalization and the seed table.
* With ``t = f y0``, ``th = t >> 17`` and ``b = 1`` when the low 17 bits of ``t`` exceed
  ``2^16``, the first step's ``u`` equals ``2^19 - th - b``. The stage registers
  ``y0 th`` and forms ``y1 = rhu(y0 2^19 - y0 th - b y0, 18)`` in the next cycle.
* The second step registers ``t2`` in two bands of ``fn``, then the four products of
  ``y1`` with the 17-bit halves of each band, and forms ``y = rhu(y1 2^41 - y1 t2, 34)``
  from them in one sum.

Every product is registered before the sum that follows it, and the three cycles
saved keep the reciprocal at the 7 cycles given above. ``python3
dv/unit/wpath/check_recip_steps.py`` compares both results with the steps of the numerics
over every 24-bit mantissa and exits nonzero on any difference.

Matrices are held in four entries from arrival until their factor has been sent. An
issuer reads the oldest unissued entry as pairs on consecutive cycles, one pair ahead,
and adds the pass loading to each diagonal element as it leaves the store. One pass
occupies the issuer for 69 cycles. The entry store and the factor buffer are banked by
column and row parity (see the RAM section of the architecture).

.. list-table:: Cholesky timing at 16 layers
   :header-rows: 1

   * - Figure
     - Value
   * - Stage delays, pivots 0 to 14
     - 8 cycles for pivots 0 to 11, then 9, 10 and 10 (125 in all)
   * - Last matrix row accepted to last factor row sent
     - 224 cycles with and without virtual columns (``wpath_chol_latency`` of
       ``wpath_unit_prod``, ``make test``), bound 224
   * - Factors sent back to back
     - one every 83 cycles over the throughput run of ``wpath_unit_prod`` (``make
       test``), bound 128
   * - Entries
     - 4

Output and hazards
~~~~~~~~~~~~~~~~~~

The head of a set is sent in the cycle after the last pair of its pass has been written
to the factor buffer and the guard has accepted the pass, and the ``NL`` rows follow one
per cycle. Rows are read from the buffer while the next pass is already writing it. To
avoid overwriting a row that has not been sent, the issuer, the stages and the collector
hold when the collector is about to write a row at or after the next unsent one. The next
pass writes column 0, which touches every row, in its first pairs, so the hold costs about
9 cycles per set at 16 layers, most of the difference between the 69 cycles of a pass and
the measured interval. A second factor buffer would remove it at the cost of 9,216 flops.

Enables
~~~~~~~

``sol_adv`` low holds every register of the unit, the input and output handshakes
included (``gram_a_ready`` is low and no ``chol_l`` transfer counts). The pipeline has a
second hold, the one above, which stops the issuer, the stages and the collector but not
the input store or the output, so an output stall can never wait on the pipeline.

Pivot guard
~~~~~~~~~~~

A pass is judged when its last pair reaches the collector. If a pivot failed and the pass
was not the third, the guard raises the loading in the entry as the numerics define it,
moves the issue pointer back to that entry, and flips a generation bit. Pairs of the old
generation that are still in the pipeline (the passes of later matrices issued behind the
failing one) are dropped by the collector and reissued in order after the rerun, so
matrices still leave in sequence order. A one-bit generation is enough: the next
decision can only come from the rerun itself, which enters the pipeline after every pair
of the old generation.

Each rerun costs one pass latency (about 225 cycles) for the failing matrix and holds the
matrices behind it for the same time. The third pass uses the proven loading, so a set
takes at most three passes.

Erased sets
~~~~~~~~~~~

An erased set takes an entry and one pass like any other, so it keeps its place in the
sequence, but the issuer sends zeros, the guard does not judge it, and its rows leave as
zero with the loading as received.

Multipliers
~~~~~~~~~~~

Every product wider than 20 bits goes through ``cm_chol_mul`` or ``cm_chol_dot``
(``rtl/chol``, also used by ``cm_solve``). They split each operand into 16-bit chunks
(the first operand of ``cm_chol_dot`` into 8-bit chunks in the solve stages),
register the 17 x 17 partial products, and add them in a second cycle, where a rounding
constant can join the sum for free. A product and the addition that consumes it therefore
never share a cycle. The cells keep their 18 x 20 products in single stages and register
each product before the sum that follows it.

The dot products of the pivot stages take a third cycle (``SPLIT``), because their 67-bit
sum of eight partial products does not fit one cycle at the slow corner. The second cycle
adds the low 32 bits and the high bits of every term apart, and the third joins the two
with one short carry. The result is the same integer. The 65 x 18 product that follows
is the latest path of the unit.

Solve arrays
------------

``cm_solve`` keeps each factor in one of four slots from its reception until its W set is
committed. A column source walks the slots in order and feeds one column per cycle into
the forward array: the ``NL`` scaled unit columns, an idle gap, then the ``NA`` antenna
columns read from the H~ buffer. The gap is four cycles in production and 30 in the
4-layer, 8-antenna build, where the per-layer scalars would otherwise not be ready by the
last W column.

* The forward array has ``NL`` stages and the back array ``NL`` more. A stage holds the
  whole column vector and does one step of the substitution in 6 cycles: scale the pivot
  entry by ``1/l_kk`` (2 cycles), form the partial products of the other entries' ``L``
  operands with the new value (1 cycle), subtract their sum from the entry (2 cycles) and
  saturate the differences to 32 bits (1 cycle). Each stage picks its ``L`` operands from
  the slot named in the column tag, so columns of several factors can be in the arrays at
  once.
* The scaled pivot drives the multipliers of every updated entry, so its fan-out takes
  a large part of the product cycle. The ``L`` operands are therefore split into 8-bit
  chunks, which halves the depth of each multiplier. The entry enters the sum of the
  products as ``v 2^22 + 2^21 - 1``, and ``floor((v 2^22 + 2^21 - 1 - P) / 2^22)``
  equals ``v - rhu(P, 22)``, so the rounding and the subtraction cost no adder of their
  own. The sum of the 16 partial products of a component and the entry is split into low
  and high halves in one cycle and joined in the next, as in the pivot stages of
  ``cm_chol``.
* A one-cycle stage between the arrays rounds the vector from F20 to F16.
* The unit columns come out of the back array first. Each one is stored as a column of
  ``M`` (the equilibrated inverse) and fixes the row exponent of its layer. After the last
  unit column the scalar pipeline starts and produces one layer per cycle, 30 cycles deep.
* Each antenna column is turned into W mantissas with the row exponents and written to
  the combiner. The last column of a set also writes the scalars and the tag, and
  commits.

.. list-table:: Solve timing at 16 layers and 64 antennas
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Columns per set
     - 16 unit, 4 idle, 64 antenna (84 cycles)
     - construction
   * - Sets committed back to back
     - one every 85 cycles with and without virtual columns (bound 128)
     - ``make test`` (``wpath_unit_prod``)
   * - H~ set complete to commit, empty pipeline
     - 592 cycles with and without virtual columns (bound 640)
     - ``make test`` (``wpath_unit_prod``)
   * - Factor head accepted to commit
     - 298 cycles
     - timestamps added to a copy of the ``wpath_unit_prod`` bench

The second cycle of the entry update puts 32 cycles into every latency above, one in
each of the 32 stages, and nothing into the interval.

Storage
~~~~~~~

``cm_solve`` holds no RAM. Both of its large arrays are read too widely for a one-port
macro, so they are kept in flops, split into banks of at most 1,024 bits, and no array
reaches the flow's memory limit of 4,096 bits.

* ``L`` of each slot is one bank per row (the entries left of the diagonal and
  ``1/l_kk``), written whole when the row arrives from ``cm_chol``. In every cycle each of
  the 32 stages reads its own column (forward) or row (back) of ``L``, up to 15 entries,
  from the slot of the column it holds, 240 entries in all. Each stage registers its
  four-way slot select before its multipliers, so no bank read shares a cycle with
  arithmetic.
* ``M`` is one bank per row. A unit column leaving the back array writes one entry of
  every row, and after the last unit column the scalar pipeline reads one whole row per
  cycle and registers it. The next set's unit columns arrive only after its antenna
  columns, so writes and reads never meet (``a_inverse_quiet``). Banked single-port
  macros would need the writes skewed across banks and a rotation on both sides, for
  arrays that fit in flops anyway.
* The slot records, the row shifts and the scalars are under 2,000 bits each.

H~ reads
~~~~~~~~

The H~ buffer answers one cycle after the address. So that a freeze cannot separate an
address from its data, the address in each cycle belongs to the column that the first
tag register will hold in the next cycle: the next column when ``sol_adv`` is high, and
the column already held when it is low. The data that arrives in any cycle therefore
belongs to the held column. ``sol_hset_free`` is raised in the cycle that the last
antenna row of a set is taken, and for an erased set in the cycle its single column is
taken.

Commit
~~~~~~

The unit writes set ``commit_count mod 2`` only while ``commit_count - release_count``
is below 2. Writes leave from one output register. ``sol_adv`` is

``!(out_valid && in_use >= 2) && !(out_last && report_full)``

so when the next write would need a set that the combiner still holds, or a report has
no room, the whole W path holds and the write waits in the output register. The scalars
and tag are written with the last W column, and ``sol_commit_count`` increments at the
same clock edge, so the combiner sees the new count one cycle after the last write. An
erased set writes no W column, only zero scalars and its tag, and is committed in its
place in the sequence.

Every data output of the write interface and of ``sol_rpt`` comes straight from a
register, so the combiner and the writer get the whole cycle. The scalars are formed one
cycle ahead of the commit, from the scalar results and the slot record of the column
entering the output register, and the slot record is copied into that register with the
column. A slot is rewritten only after its set commits, so the copies are current when
they are written. Reports go through two entries to ``cm_wr``, the older one in the
output register. This adds no cycle to the commit or to a report. The write enables,
the H~ read address, ``chol_l_ready`` and ``sol_hset_free`` still follow ``sol_adv``,
which depends on ``comb_release_count`` in the same cycle.

Dropped layers
~~~~~~~~~~~~~~

A layer is dropped in a set when ``cm_chol`` flags it or when its LLR scale can give no
nonzero LLR (the substitution numerics, "Dropped layers"). The scalar pipeline tests the
second condition at Q27 as a bound on the SINR code, chosen by the layer's modulation,
and carries the result beside the LLR multiplier to Q30. Comparing a 32-bit code with a
4-bit constant adds no depth, whereas the product ``llr_mult Dmax`` would have needed a
stage after the multiplier. The model tests (``dv/model/tests/test_drop_rule.py``) compare
the bound with the product test over every SINR code below ``2^16``, and no larger code can
reach a shift of 31. The bound checker repeats the product test on every layer in
simulation (``a_llr_drop``).

The flag is written into the layer's scalar word, and the commit ORs it with the guard's
drop of the slot record into ``CM_SC_DROP``. The ``drop`` field of ``sol_rpt`` is taken
from the committed scalars, so it always agrees with what the demappers see. The test
adds no pipeline stage, and the figures of the timing table include it.

Unit bench
~~~~~~~~~~

``wpath_unit_small`` and ``wpath_unit_prod`` run ``cm_gram``, ``cm_chol`` and
``cm_solve`` together on sets from ``dv/model/wpath_vectors.py`` and compare every Gram
and factor item, every W column, the scalars, the tags and the reports with the integer
model. After the chained sets the bench holds ``cm_chol`` off and sends factors to
``cm_solve`` itself, for two reasons:

* ``cm_gram`` applies a loading of at least ``2^8``, so the unit column shifts ``c_j`` of
  9 and 10 (a loading below ``2^5``) never occur in a chained set. Three sets carry
  loadings from 0 to ``2^22``, and the bench fails if no inverse row with ``c_k`` above 8
  passes the gain stage.
* A weak layer reaches SINR codes below 16 only in steps of about 16 at its Gram loading.
  With the loading of an H~ column at exponent 0 the vectors place it exactly on either
  side of the drop bound of every modulation (codes 5 and 6 for pi/2-BPSK, 11 and 12 for
  QPSK, 12 and 13 for 16QAM, 13 and 14 for 64QAM and 256QAM).

The bench binds the checkers of the three units, so their assertions hold on every
vector set as well as in the top-level tests.

The expected drop flags come from the multiplier and shift test of the numerics, not from
the SINR bound that the RTL uses. The interval and latency are measured on the chained
sets only.

Ten chained sets at the end of the chained run carry virtual columns (``kv`` up to 12 at
16 layers and up to 3 at 4 layers). They cover residuals from the interference model,
zero residuals, residuals equal to a layer's channel, a fallen-back PRB and an erased one,
and two sets whose virtual columns are full-scale copies of one column at the virtual
loading clamp. At 64 antennas the full-scale base sets and some of these copies make the
guard rerun, and the generator fails if no chained set reruns. Two factors sent straight
to the substitution carry guard drops on layer and virtual positions, so that layer
mapping of the drop flags and ``sol_rpt_vdrop`` are checked with nonzero counts. No
chained set of either size reaches a dropped virtual column. The expected values of every
IRC set come from the MMSE-IRC model (Gram with the virtual clamp, the Cholesky pass with
the wide reciprocal, the substitution by position and the map back to the layers).

After the other chained sets come two IRC sets that each meet an empty pipeline and
twelve sent back to back, all with estimated residuals and at least one virtual column.
The bench measures the W latency and Cholesky pass latency on the isolated sets of both
kinds and the interval on both back-to-back runs, and fails above 640, 224 and 128
cycles.

Synthesis
---------

Both units are synthesized whole at full size under the port budgets of
``syn/budgets.tsv`` by ``make synth SYN_UNITS=<unit> SYN_THREADS=4``. The table gives the
runs at the default medium effort on ``de611bf``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Slack of the layout estimate
     - Latest path
   * - ``cm_chol``
     - 1,031,285
     - 145,770
     - -2 ps (missed)
     - a partial product of ``T = P y`` to its sum
   * - ``cm_solve``
     - 3,621,154
     - 496,108
     - +2 ps
     - the slot register of the scalar pipeline through the record select to a
       partial product of the gain

At medium effort ``cm_chol`` misses by 2 ps, so ``make synth`` runs it at high effort,
where it meets (synthesis notes, Results per unit). The entry in the product sum, the
8-bit chunks and the split sums cost ``cm_solve`` 48,000 registers (11%) and 7.5% of its
area, mostly the split sums and the wider set of partial products. The figures of the
other units are in the synthesis notes (Results per unit).

The module rows below show where the time goes. ``cm_solve_stage`` is the six-cycle
stage, from ``make synth SYN_UNITS=cm_solve_stage SYN_PARAMS="LAYERS=16 ANTENNAS=64
K=15 BACK=1"`` at medium effort with 500 ps at every port rather than the budget table,
and ``cm_chol_stage`` is the pivot stage with the seven-cycle reciprocal, from ``make
synth SYN_UNITS=cm_chol_stage SYN_PARAMS="LAYERS=16 K=9 PAIR_W=153"`` run the same way.
Both stage rows are of the parent of ``8fab57a`` and do not include its split-sum join.
The other rows are from synthesis alone at speed effort with zero input delay, and the
RTL of those modules is the same as in that run. The scalar pipeline is left out, because
its RTL differs from the one synthesized alone.

.. list-table::
   :header-rows: 1

   * - Module (16 layers, 64 antennas)
     - Cells
     - Registers
     - Layout estimate
     - Timing report without placement
   * - ``cm_chol_collect``
     - 21,051
     - 2,814
     - 1,027 ps
     - met
   * - ``cm_chol_stage`` (pivot 9)
     - 53,962
     - 5,490
     - met with 13 ps (the ``P y`` product, a partial product to its sum)
     - -201 ps
   * - ``cm_solve_stage`` (back, pivot 15)
     - 180,215
     - 19,695
     - met with 8 ps (the join of the split sum)
     - -290 ps (an input, with its 500 ps budget, to a partial product of the scaled
       pivot)
   * - ``cm_recip`` (48 bits), ``cm_rsqrt``
     - 3,101, 3,973
     - 216, 316
     - 1,041 ps, 905 ps
     - met

Synthesis spends the spare time of a path on area, so the estimate of a path that meets
is close to zero. The timing report without placement is pessimistic for the larger
modules and is not the figure we sign off on.

Design decisions
----------------

The interface and architecture leave these points open. We chose the smallest rule that
works.

* The position map of a set is decoded once, when its factor head reaches the solve store
  (the position of every layer, the layers outside the mask, the virtual positions). The
  W columns and scalars are then routed by a multiplexer per layer with a registered
  select, in the cycles that already form them, so the map adds nothing to the W latency.
* A layer outside the mask of a set with virtual columns is written with its ``drop`` flag
  set, as the LLR-scale rule gives for its zero multiplier.

* The Cholesky pass latency is counted from the last matrix row accepted to the last
  factor row sent, because no column can start before the whole lower triangle has
  arrived.
* ``cm_chol`` relies on diagonal entries from ``cm_gram`` below 511 for the guard proof.
* Every set, erased or not, arrives with an H~ buffer entry, and ``cm_solve`` frees it
  with ``sol_hset_free``.
* An erased set writes no W column, only its zero scalars and tag.
* An owner index above 23 in the set record reads the modulation of allocation 0.
  ``cm_solve_store`` builds a table of the modulation for all 32 owner codes, whose codes
  above 23 hold that of allocation 0, so the read never passes the end of a table bank.
* The loads of each Cholesky entry are addressed by the entry and layer fields side by
  side, and every entry holds a power of two of loads, so no load read passes the end of
  the store.
* ``cm_chol`` instantiates no RAM. Its matrix store and factor buffer are flops, because
  the pipeline reads and writes many entries per cycle.
