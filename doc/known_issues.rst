Known issues
============

Each entry is one missed target, sign-off step not run or weakness, with its reason. No
test in ``dv/tests.list`` is marked ``xfail`` at present.

Missed targets
--------------

* Abort bound at 4 layers by 8 antennas. Two waits in the composed bound of 989,362 cycles
  have no proof (completion entries of other slots that pass a report burst, and chunk
  bursts still waiting for the write port after the zero-fill), so ``cm_slot_sva`` checks
  a bound in every top-level test instead (``formal/README.rst``, Abort bound).
* Exactly-once writes at 4 layers by 8 antennas. No proof covers a PRB command reaching
  the staging buffer as one head and side item per data symbol, or the deprecoder's one
  head per data symbol, so ``a_chunk_order``, ``a_tp_chunk_inside`` and ``cm_slot_sva``
  check them in simulation. H~ ownership is composed from unit proofs by reasoning
  (``formal/README.rst``, H~ buffer ownership).
* Equivalence of ``cm_demap``, ``cm_demap_tp``, ``cm_solve``, ``cm_tpd`` and ``cm_wr``
  synthesized whole. Every whole-unit proof ran out of time or memory, also with
  ``rst_n`` named and, on ``cm_demap`` and ``cm_demap_tp``, by the Yosys and ABC
  stand-in, so they are proved module by module only (``cm_wr_ctx`` with an 8 GB
  budget).
  ``cm_chol`` is proved whole on the RTL before its bank row was widened
  (``syn/gatesim.rst``).

Sign-off steps not yet run
--------------------------

* Paths that cross the modules of ``cm_tpd`` or ``cm_wr`` are timed only by synthesis of
  the whole unit, because both are laid out module by module (``pnr/README.rst``).
* Whole-design synthesis runs at 4 layers, 8 antennas and 6 PRBs only, because at full
  size it does not fit in 24 GB. Paths between units at full size are timed only against
  the port budgets (``syn/README.rst``).
* Gate-level equivalence of the whole design (``make gatesim-equiv``) gives no answer,
  because the proof's 8 GB ran out within a minute. It was not run on the current
  netlist, nor with a named reset or by Yosys and ABC.
* Gate-level simulation runs nine small-size cases, none with a write error or a full
  completion queue. The 9,399 unreset register bits that synthesis makes constant are
  outside the X check. A reading of their RTL covers them, and no check repeats it when
  the RTL changes (``syn/gatesim.rst``).
* Coverage exclusions name files and line numbers, so they must be moved by hand when a
  file changes above them. ``make coverage`` notices only an exclusion that lands on a
  line with no coverage point.
* ``make coverage`` runs at the small size without the production-size cases and unit
  benches, so a Cholesky rerun and the transform-precoding size and capacity rejections
  add nothing to its figures. They are reached by ``top_guard_raise_prod``,
  ``top_guard_drop_prod`` and ``top_cov_tp_limits`` (``cov/README.rst``).

Weaknesses found by reasoning or by probes
------------------------------------------

* SINR is UQ20.12 and saturates at 60.2 dB. Half an LSB is 0.3 dB at about -27.7 dB, so
  a layer there can miss the accuracy bound by rounding alone, and no test places one.
* The accuracy sweeps (``make accuracy``) use perfect channel estimates, so they bound the
  fixed-point error only. The integer BER is slightly above the double model's at 47 of
  57 judged points (+0.27% on average), inside the 5% bound.
* The full-size fault case (``make robustness``) runs at one operating point (per-layer
  SNR from -9 to +9 dB). Dead and clipping antennas at high SNR run only at the small size.
* A raised loading of 0x8200 on 16 identical columns gives layers 1 to 15 gain 0 and zero
  LLRs, but the report does not flag them as dropped (``top_guard_raise_prod``).
* Identical columns at the small size never trip the pivot guard, because every pivot
  stays at least its loading. That bound does not hold at 64 antennas (the Cholesky
  numerics, "When pass 1 fails").
* Transform-precoded counts of an aborted slot are checked at the top level only when the
  abort precedes the first PRB (``top_tp_abort_counts``), because the model cannot know
  which PRB-symbols reached the writer. The writer bench checks them exactly or in a range.
* A writer report relies on a PRB's sums landing before the B response of the
  allocation's last chunk on it. No port check sees the sums, so a late sum shows only as
  a wrong report byte. ``top_allocs_limit`` stresses this timing and passes.
* The writer's per-allocation flops (table copy, report counters, distance tally) and
  their selection logic are over half of its cells and registers at the small size.
* The distance count of transform-precoded allocations keeps 13 nine-bit counts per
  allocation and writer context, about 8,400 flops at full size.
* ``ctl_tab`` keeps its 24-record layout (10,704 bits) at every ``ALLOCS``, with the
  records past ``ALLOCS`` tied to zero, so unit layouts still carry those port bits.
* ``solve_columns`` in ``make formal`` is bounded at depth 80 and sees erased sets only,
  because a set that is not erased first commits at step 101. ``make formal-long``
  proves it to depth 110 (``solve_columns_long``, 2,037 s). An inductive form gave no
  answer in 900 s.
* ``chol_order`` has no cover, because a cover of a set leaving after two failed passes
  reached only step 19 of 170 in 37 s. Its fault check fails the induction only, and a
  bounded run of that fault found no counterexample up to step 59 in 900 s.
* The helper invariants of ``chol_order``, ``solve_retire`` and ``m27_wr_tp_drop_reset``
  name internal registers, so an added pipeline register breaks the induction until it
  is listed.
* About 40 indexed reads can pass the end of an array whose depth is not a power of two
  (``cm_chol``, ``cm_ram_2p``, ``cm_cond_rx``, ``cm_solve_store``, ``cm_tpd_in``,
  ``cm_tpd_pass``, ``cm_tpd_seq``, ``cm_tpd_out``), and two write indices of ``cm_tpd_in``
  are wider than their array. Only the Cholesky reads are reasoned safe, and the others
  rely on indices staying in range, which no proof shows.
* The zero-fill grant check (``a_zf_grant_gap``) never saw a request wait in any
  top-level case, so no limit planted at the ports can make it fail. The wait and push
  checks do fail with planted limits (``doc/testplan.rst``).
* The fetch bench's directed last-beat case assumes that a last beat and a timeout reach
  the PRB's head with the same latency. At seeds 1 to 12 a last beat in the expiry cycle
  leaves the PRB clean and one a cycle later erases it.
* In a paired radix-3 pass of the deprecoder only two of eight banks are free for a store
  write. ``tpd_unit_prod`` measures a lag of at most 2 cycles and a tail of 6,627 cycles.
* ``cov_tpd_abort`` places its deadlines from each slot's input start in its own run, so
  a change to the read path or the deprecoder's timing moves them (``make tpd-timing``).
* Reports of aborts with PRBs in flight (reason 0 or 32) are checked only for a clear
  zero-filled flag, and the aborted flag of a rejected allocation there is unchecked,
  because such a report may be written before the deadline.
* Dead antennas still count in the column norms and exponents of their PRB, because the
  dead mask is known only after the first pass over the estimate.
* The distance-check flag is carried per PRB-symbol as an OR over layers, so every
  allocation on that PRB-symbol counts it.
* The chunk demapper of the DFT-s-OFDM path reports the distance check but cannot
  de-weight the chunk, because its LLRs have already left.
* A Cholesky guard rerun costs about 200 cycles and holds back the sets behind it.
* The W path runs ahead of the combiner only as far as the sample rings reach (about 3.7
  full-load PRBs), because a PRB's estimate head waits for its sample reads.
* A soft reset waits for every outstanding read, as AXI requires of a manager, so a
  subordinate that never answers can be cleared only by ``rst_n``.
* The writer takes finished contexts for ``wr_done`` in a fixed priority, so by reasoning
  a stream of lower contexts could hold one back without bound (``done_wait`` bounds it
  while no slot starts). No test reaches such a stream.
* Completion entries go first at the write arbiter, so by reasoning refused slots that
  keep adding entries could, with another slot's zero-fill, hold back a report burst
  without bound. No test reaches this.
* ``a_done_gap`` met no wait in ``top_abort_partial``, ``top_abort_random_seed3`` or
  ``top_abort_random_hang``, so no test shows that it fires.
* ``rtl/top/cm_top.v`` has 739 lines of logic, past the 600-line guide, because it holds
  the wiring of every unit (no ``assign`` or ``always``). ``cm_comb.v`` is at 600.
* Three coverage points stay unreached: the de-weighting threshold saturation in
  ``cm_comb``, the read timeout of manager C in ``cm_fetch_drd`` and scalar shifts above
  8 in ``cm_solve_scalar``.
* The first line of ``cm_wr_sum.v`` says the sums sit in one RAM, where there are two. It
  was left so because the RTL was frozen for the layout run.
* Design-review finding B4 is accepted. Update symbols 1 and 2 make the combiner wait on
  W, as measured in ``top_mu_mix``.
* The reset checks of ``cm_axi_sva`` and the unit checkers skip the first clock edge of a
  run, because a two-state random start can hold the synchronized reset with no edge to
  clear the registers (seeds 3 and 12 of ``cm_top``).
* The abort bound of ``cm_slot_sva`` rests on architecture budgets (W latency, 128-cycle
  interval, writer rate), not on interface promises, and is loose (the largest count is
  0.37 of it).
* ``fakeregfile_128x64`` cannot be routed clean, because its supply rails lie within the
  M4 spacing of most pins. The RAM wrapper tiles the 64-word file instead, which adds
  about 37,000 um2 of macro area in ``cm_fetch`` and ``cm_cond`` and 76,000 um2 in
  ``cm_tpd`` at full size (``doc/units/ram.rst``).
* A module whose flops share a clock tree with register-file macros and take port inputs
  directly can miss hold, because the tree gives the flops about 450 ps of latency
  against a 50 ps minimum input delay. ``cm_wr_ctx`` with eleven macros missed by 326 ps
  at WC, and at 4 allocations its sums sit in flops and it meets.
* ``zf_push`` took 789 s in ``make formal`` on a loaded machine (3.3 to 5 minutes alone),
  so its limit was raised from 900 s to 1,800 s.
