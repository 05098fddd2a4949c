Known issues
============

This list holds every missed target, failing or unwritten check, feature not yet built
and weakness found by a probe or by reasoning, one line and a reason each. No test in
``dv/tests.list`` is marked ``xfail`` at present.

Missed targets
--------------

* Mutation testing. Of the thirty deliberate faults, 23 are killed, M15 is proved
  equivalent by eqy, and M17, M19, M20 and M24 by miters of the unit and its faulty copy
  from reset under SymbiYosys (``formal/eqy``, run by ``make mutants`` and ``make eqy``,
  described in ``formal/README.rst``). None is waived. Two survive every test run on them
  (M16, M27). Each changes the reset value of a register that drives its module's
  outputs. A miter of ``cm_wr_tp`` from reset for M27 did not finish in 900 s, and M16
  has no proof. The requirement allows no survivors, so this is a miss. M22 left the
  table when the writer's contexts were restructured and its line was removed, and M31
  was drawn in its place. M09, M25 and M29 follow their lines into the restructured
  writer with the same faults, and M29, waived before, is now killed.
* Formal proofs at 4 layers by 8 antennas. The bound from ``ctl_abort`` to the completion
  entry is not proved. Of its parts, ``zf_push`` (a zero-fill beat within 12 cycles with
  the write port ready one cycle in four) and ``zf_share`` (at most three bursts pass a
  waiting zero-fill) are proved, while ``zf_grant`` stays undecided after 900 s and is
  left out of ``make formal``. LLR byte address uniqueness across allocations and
  exactly-once writes per allocation are not proved; the testbench checks both in every
  top-level test. H~ buffer ownership is proved on the conditioning side only
  (``hbuf_own``); reads and frees by ``cm_gram`` and ``cm_solve`` are checked by
  concurrent assertions alone (``formal/README.rst``).
* ``cm_fetch`` does not route in ``make pnr``. With its 24 register-file macros moved onto
  their pin tracks after macro placement, 4,759 violations remained after five detailed
  routing iterations (from 12,191), mostly fixed-shape spacing on M4 inside the macros'
  pin edges. Two router pin-access settings did not lower the count. This was the second
  attempt; a placement with the pin edges facing open space, or fewer and larger macros
  per ring, is what is left to try (``pnr/README.rst``).
* Whole-design synthesis. ``make synth`` synthesizes each unit alone at full size, and
  every unit meets 2,500 ps in its latest run (``syn/README.rst``). The whole design at
  4 layers, 8 antennas and 6 PRBs misses by 7 ps by the layout estimate (``make
  synth-top SYN_PARAMS="LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=24"``, 1,815,060 cells), on the
  path from the combiner's first-beat select (``u_comb/u_mac.first_d``) into an
  accumulator (``g_acc[0].acc_i_q``), where it missed by 34 ps in the deprecoder before.
  At full size the whole design does not fit in the machine's 24 GB. The unit rows of
  ``cm_ctl``, ``cm_fetch``, ``cm_cond``, ``cm_gram``, ``cm_comb``, ``cm_demap`` and
  ``cm_demap_tp`` are from a run before the allocation-sizing changes.

Sign-off steps not yet run
--------------------------

* Place and route. ``make pnr`` routed ``cm_gram``, ``cm_comb``, ``cm_demap``,
  ``cm_ctl``, ``cm_chol``, ``cm_cond`` and ``cm_solve`` at their smallest sizes with no
  DRC violation, no negative setup or hold slack at WC and BC, and a proved equivalence
  of the routed netlist, but on RTL older than the current Cholesky, solve, writer,
  control and allocation-sizing changes, so those layouts must be made again.
  ``cm_tpd`` (519,949 cells and 104 macros at the small size, mostly the arithmetic of
  its 13 lanes, which no size parameter shrinks) and ``cm_wr`` (370,270 cells at the
  small size, 164,143 at ``ALLOCS`` = 4) are too large and have not been laid out.
* Gate-level equivalence. ``make gatesim-equiv`` gives no answer for the synthesized
  ``cm_top`` at the small size, because the proof's 8 GB memory budget runs out within a
  minute. Units synthesized alone are proved for ``cm_gram``, ``cm_fetch``, ``cm_comb``,
  ``cm_ctl`` and ``cm_cond`` on older RTL (``make gatesim-equiv-units``). ``cm_demap`` and
  ``cm_demap_tp`` give no answer in 900 s, and ``cm_chol``, ``cm_solve``, ``cm_tpd`` and
  ``cm_wr`` have not been tried (``syn/gatesim.rst``).
* Gate-level simulation (``make gatesim-test`` and ``make gatesim-xcheck``) passed
  ``top_qpsk_one`` and the known-value check of every control output from X on a netlist
  of an earlier commit. The current RTL has not been run at gate level. Synthesis turns
  8,346 unreset register bits into constants, so the X check does not cover them.
* Coverage exclusions name files and line numbers, so they must be moved by hand when a
  file changes above them. ``make coverage`` fails only when an exclusion lands on a line
  with no coverage point, not when it lands on another line that has one.
* ``make coverage`` runs at the small size only and leaves out the production-size cases
  and the unit benches (``cov/README.rst``). A Cholesky rerun after a failed pivot is not
  reached in the coverage build (it is reached at production size by
  ``top_guard_raise_prod`` and ``top_guard_drop_prod``). An abort while a deprecoder
  chunk head waits and the transform-precoding size and capacity rejections are not
  reached.

Weaknesses found by reasoning or by probes
------------------------------------------

* SINR is UQ20.12 and saturates at 60.2 dB. Half an LSB is 0.3 dB at about -27.7 dB
  SINR, so a layer below that can miss the accuracy bound by rounding alone; no test
  places one there.
* The accuracy sweeps (``make accuracy``) use perfect channel estimates, so they bound
  the fixed-point error only. The integer BER is slightly above the double model's at 47
  of 57 judged points (+0.27% on average), inside the 5% bound.
* The full-size fault case (``make robustness``) runs at one operating point (per-layer
  SNR from -12 to +9 dB), where the power check catches every burst. Dead and clipping
  antennas at high SNR run only at the small size.
* A raised loading of 0x8200 on 16 identical columns brings layers 1 to 15 to gain 0 and
  zero LLRs without flagging them as dropped (``top_guard_raise_prod``).
* Identical channel columns at the small size never trip the Cholesky pivot guard,
  because every pivot stays at least its loading. The bound that would exclude a failing
  pivot does not hold at 64 antennas (the Cholesky numerics, "When pass 1 fails").
* At the top level, the erased, power-check and distance counts of transform-precoded
  allocations in an aborted slot are checked only for a slot aborted before its first
  PRB (``top_tp_abort_counts``), because for a deadline that falls with PRBs in flight
  the model cannot know which PRB-symbols reached the writer. The writer bench checks
  them exactly when the abort comes after every sent PRB has retired, and within a range
  when the abort overtakes staged PRBs.
* A writer report relies on the W set and antenna reports of a PRB being summed before
  the B response of the allocation's last chunk on that PRB. The sums take a few cycles
  to land through the sums RAM, and ``sol_rpt`` and ``cond_rpt`` can be held briefly.
  Nothing checks this ordering.
* The writer's per-allocation state in flops (table copy, report counters, distance
  tally) and its selection logic are about two thirds of its cells and 60% of its
  registers at the small size. The report sums are in a RAM.
* The distance count of transform-precoded allocations keeps 13 nine-bit counts per
  allocation and writer context, about 8,400 flops at full size.
* ``ctl_tab`` keeps its 24-record layout (10,704 bits) at every ``ALLOCS``, with the
  records past ``ALLOCS`` tied to zero, so unit layouts still carry those port bits.
* The ``solve_columns`` proof is bounded at depth 80, but at 4 layers by 8 antennas the
  first commit of a set that is not erased comes at step 101, so its column-count
  property is only checked on erased sets. A run to step 101 took 14 minutes.
* Synthesis warns that reads of the Cholesky entry banks, whose depths are not powers of
  two, can pass the end of the array. Reads are enabled only for valid rows, so this
  cannot happen, but an equivalence check must allow any value there.
* The zero-fill grant and wait checks in the top-level tests are armed only while the
  write subordinate answers within 4 cycles. A one-cycle grant bound planted in a copy
  did not fire in ``top_abort_partial``, so no test exercises the grant bound.
* The fetch bench reaches a last beat and a timeout of one tracker entry in the same
  cycle only by numbers (56 to 89 last beats per small run land in the 32-cycle scan
  window), so a single seed may miss it.
* In a paired radix-3 pass of the deprecoder only two of eight banks are free for a store
  write. ``tpd_unit_prod`` measures items lagging at most 2 cycles behind their offer,
  and a tail of 6,627 cycles from the last store write.
* ``cov_tpd_abort`` places its deadlines from runs of the deprecoder before its passes
  were paired, so its aborts may land in other states than intended
  (``make_cases.py tpd_timing`` gives the new times).
* The interface does not say whether the zero-filled flag of a report is set beside the
  aborted flag for an allocation aborted before any LLR was written; the testbench
  accepts either.
* Dead antennas still count in the column norms and column exponents of their PRB,
  because the dead mask is known only after the first pass over the estimate.
* The demapper's distance-check flag is carried per PRB-symbol as an OR over layers, so
  every allocation on that PRB-symbol counts it.
* The chunk demapper of the DFT-s-OFDM path reports the distance check but cannot
  de-weight the chunk, because its LLRs have already left.
* A Cholesky guard rerun costs about 200 cycles and holds back the sets behind it.
* A PRB's estimate head waits for its sample reads, so the W path runs ahead of the
  combiner only as far as the sample rings reach (about 3.7 full-load PRBs).
* A soft reset waits for every outstanding read; a subordinate that never answers keeps
  the block in soft reset until ``rst_n``.
* Design-review finding B4 is accepted: update symbols 1 and 2 make the combiner wait on
  W, measured in ``top_mu_mix``.
