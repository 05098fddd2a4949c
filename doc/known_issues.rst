Known issues
============

This list holds every missed target, failing or unwritten check, feature not yet built
and weakness found by a probe or by reasoning, one line and a reason each. No test in
``dv/tests.list`` is marked ``xfail`` at present.

Missed targets
--------------

* A full-load slot whose 270-PRB allocation is transform-precoded takes 192,275 cycles,
  against 190,000 (``MEASURE cycles`` of ``top_dfts_long_prod``, which does not assert
  it). The deprecoder's tail of about 14,000 cycles after the last store write adds to
  the combiner's 178,000 cycles, because the last transform can start only when its last
  symbol is stored.
* Synthesis timing. ``make synth`` synthesizes each unit alone at full size. Two paths
  miss 2,500 ps at the slow corner: the entry update of a back-substitution stage in
  ``cm_solve`` (-146 ps, ``make synth SYN_UNITS=cm_solve``) and the writer's report sums
  behind the 500 ps input budget on ``sol_rpt`` (-9 ps, ``make synth``). ``cm_chol``
  meets with 9 ps to spare (``make synth SYN_UNITS=cm_chol``). Two attempts were made at
  these paths. The best ``cm_solve`` figure was +30 ps, in the run before its outputs
  were registered; the register does not touch the failing path, and the cause of the
  change is not known. The whole design at the small size misses by 34 ps by the layout
  estimate (``make synth-top SYN_PARAMS="LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=24"``), with
  its latest path from the deprecoder sequencer's shift register to a lane's write data;
  before the solve outputs were registered it missed by 102 ps on the report path. See
  ``syn/README.rst``.
* Whole-design synthesis at full size does not fit in the machine's 24 GB; only
  unit-by-unit figures exist.
* ``cm_chol`` (``lbuf``, ``ent_a``) and ``cm_solve`` (``lmat``, ``inverse_q``) hold
  register arrays over 4,096 bits outside the RAM wrappers, because they are read on
  many ports at once. Synthesis refuses them at the flow's memory limit unless the limit
  is raised, and ``cm_solve`` alone is 3.2 million cells.
* Mutation testing. Of the thirty deliberate faults, M15 is proved equivalent by eqy
  (``formal/eqy/m15_comb_threshold.eqy``, run by ``make mutants`` and ``make eqy``), and
  M22 and M29 are waived with their reasons in ``dv/mutants/waived.tsv``. Six survive
  every test run on them (M16, M17, M19, M20, M24, M27). Each changes the reset or clear
  value of a register that drives its module's outputs and is masked in the consuming
  unit. A proof from reset of ``cm_wr_tp`` for M27 did not close, and the other five need
  their whole unit in the proof. ``make mutants`` reports them as known survivors. The
  requirement allows at most two waived faults and no survivors, so this is a miss.

Sign-off steps not yet run
--------------------------

* Place and route. ``make pnr`` (``pnr/README.rst``) routes ``cm_gram``, ``cm_comb``,
  ``cm_demap``, ``cm_ctl``, ``cm_chol``, ``cm_cond`` and ``cm_solve`` at their smallest
  sizes with no DRC violation, no negative setup or hold slack at WC and BC, and a proved
  equivalence of the routed netlist. ``cm_fetch`` does not route (2,333 violations at the
  stop, mostly spacing at the M4 pins of its 24 register-file macros with the 2 um halo).
  ``cm_tpd`` (531,884 cells, 416 macros) and ``cm_wr`` (562,359 cells) are too large at
  the small size and have not been laid out. The layouts were made on the RTL before the
  last Cholesky, solve, deprecoder and writer changes.
* Six units are still past 40,000 cells at the smallest size their parameters allow, and
  ``ALLOCS`` saves nothing because the tables are sized for 24 allocations.
* Gate-level equivalence. ``make gatesim-equiv`` gives no answer for the synthesized
  ``cm_top`` at the small size, because the proof's 8 GB memory budget runs out within a
  minute. Units synthesized alone are proved for ``cm_gram``, ``cm_fetch``, ``cm_comb``,
  ``cm_ctl`` and ``cm_cond`` (``make gatesim-equiv-units``). ``cm_demap`` and
  ``cm_demap_tp`` give no answer in 900 s, and ``cm_chol``, ``cm_solve``, ``cm_tpd`` and
  ``cm_wr`` have not been tried (``syn/gatesim.rst``).
* Gate-level simulation (``make gatesim-test`` and ``make gatesim-xcheck``) passed
  ``top_qpsk_one`` and the known-value check of every control output from X on a netlist
  of an earlier commit. The later Cholesky, solve, deprecoder and writer changes have not
  been run at gate level. Synthesis turns 8,346 unreset register bits into constants, so
  the X check does not cover them.
* Coverage exclusions name files and line numbers, so they must be moved by hand when a
  file changes above them. ``make coverage`` fails only when an exclusion lands on a line
  with no coverage point, not when it lands on another line that has one.
* ``make coverage`` runs at the small size only and leaves out the production-size cases
  and the unit benches (``cov/README.rst``). A Cholesky rerun after a failed pivot, an
  abort while a deprecoder chunk head waits and the transform-precoding size and
  capacity rejections are not reached.
* Formal proofs: the bound from ``ctl_abort`` to ``wr_done`` with a write channel ready
  one cycle in N, chunk address uniqueness across allocations, and H~ buffer ownership
  are not proved (``formal/README.rst``).
* The full ten-slot production run (``gen_case.py back_to_back_prod``) takes about 11
  minutes and is not in the regression. It passed once with every byte exact in
  1,750,717 cycles against 1,900,000. The regression runs three production slots.

Weaknesses found by reasoning or by probes
------------------------------------------

* The power-check count (report 0x10) of a transform-precoded allocation counts chunks,
  while the model counts PRB-symbols. The two differ when one symbol's burst hits two or
  more PRBs of the allocation, which no test places.
* The writer's unit bench does not predict the erased and distance counts of a
  transform-precoded allocation in an aborted slot, because PRB-symbols dropped after an
  abort leave no trace in memory. It checks only that the erased count does not exceed
  the bench's own tally.
* The distance count of transform-precoded allocations keeps 13 nine-bit counts per
  allocation and writer context, about 8,400 flops at full size.

* Identical channel columns never trip the Cholesky pivot guard at the top level,
  because every pivot is at least its loading. The guard's reruns and dropped-layer flag
  are exercised only in the W path bench.
* SINR is reported in UQ16.16 and saturates at 48.2 dB, which one layer can reach at
  30 dB input SNR with 64 antennas. No measured case hits it.
* Dead antennas still count in the column norms and column exponents of their PRB,
  because the dead mask is known only after the first pass over the estimate.
* The demapper's distance-check flag is carried per PRB-symbol as an OR over layers, so
  every allocation on that PRB-symbol counts it.
* The chunk demapper of the DFT-s-OFDM path reports the distance check but cannot
  de-weight the chunk, because its LLRs have already left.
* A DFT-s-OFDM store write that arrives while a transform runs waits for a cycle in which
  no butterfly writes its bank, and after two cycles takes an empty butterfly slot, so
  each such write can cost the transform one cycle. The tail of a 270-PRB, 13-symbol
  allocation is 12,811 cycles against 16,000 (``tpd_unit_prod``), measured without store
  writes during the transform; no test measures it with them.
* A Cholesky guard rerun costs about 200 cycles and holds back the sets behind it.
* A PRB's estimate head waits for its sample reads, so the W path runs ahead of the
  combiner only as far as the sample rings reach (about 3.7 full-load PRBs).
* A soft reset waits for every outstanding read; a subordinate that never answers keeps
  the block in soft reset until ``rst_n``.
* The writer's per-slot contexts are about 73% of its gates (table copies and report
  sums in flops).
* Design-review finding B4 is accepted: update symbols 1 and 2 make the combiner wait on
  W, measured in ``top_mu_mix``.
* The fetch unit bench cannot reach four faults planted in a copy of its RTL during
  bring-up: a last beat and a timeout on one tracker in the same cycle, a shortened
  clip-count wait, abort handling after ``ctl_abort`` falls, and one term of the skip
  condition.
