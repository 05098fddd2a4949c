Known issues
============

Each entry is one missed target, sign-off step not run or weakness, with its reason. The
``xfail`` tests of ``dv/tests.list`` are listed under missed targets.

Missed targets
--------------

* Abort bound at 4 layers by 8 antennas, composed from unbounded proofs: 1,495,186 cycles
  for the largest slot at the small size plus the wait for software, 66,624 more for
  CP-OFDM chunks in flight and 73,094 more for an open DFT-s-OFDM chunk. It reads
  from the RTL, not from a proof, the scheduler model inside ``abort_chain``, that at most
  one DFT-s-OFDM chunk is open at the abort and is issued to its end, that the readout,
  chunk demapper and writer count the same N, the arbiter's grant and take rules that
  ``wr_tp_drain`` assumes, and the report-done and chunk-grant wiring of ``cm_wr``
  (``formal/README.rst``, Abort bound). Two attempts were made.
* Exactly-once writes at 4 layers by 8 antennas. No proof covers a PRB command reaching
  the staging buffer as one head and side item per data symbol, or the deprecoder's one
  head per data symbol, so ``a_chunk_order``, ``a_tp_chunk_inside`` and ``cm_slot_sva``
  check them in simulation. H~ ownership is composed from unit proofs by reasoning
  (``formal/README.rst``, H~ buffer ownership).
* Equivalence of ``cm_tpd`` synthesized whole. With ``rst_n`` named, 1,800 s and 9 GB,
  the checker reached its wall limit with no stage usable as a hint, so ``cm_tpd`` is
  proved module by module only. The other ten units are proved whole on the current RTL,
  ``cm_demap``, ``cm_demap_tp``, ``cm_solve`` and ``cm_wr`` with their reset named
  (``syn/gatesim.rst``).

Sign-off steps not yet run
--------------------------

* The net from the synchronizer's flop in ``cm_top`` to the stage flops of the 27 blocks
  is timed only against the input budget of each block's ``rst_in_n``, because no layout holds
  the whole design.
* Whole-design synthesis runs at 4 layers, 8 antennas and 6 PRBs only, because at full
  size it does not fit in 24 GB. At full size a path between units is timed in two parts,
  each unit against its side of the border budgets of ``syn/budgets.tsv``, whose pairs
  fit every border in one period with 200 ps of wire (``make synth-budgets``). The wire
  allowance and the clock trees of the synthesis estimate are not checked against a
  layout of the whole.
* Gate-level equivalence of the whole design (``make gatesim-equiv``) gives no answer,
  because the proof's 8 GB run out within a minute. It is not run on the current
  netlist, nor with a named reset or by Yosys and ABC.
* Gate-level simulation runs nine small-size cases, none with a write error or a full
  completion queue. The 10,416 unreset register bits that synthesis makes constant are
  outside the X check. A reading of their RTL covers 9,399 of them, those of the netlist
  of ``dd58a49``. The other 1,017 are not read, and no check repeats the reading when the
  RTL changes
  (``syn/gatesim.rst``).
* Coverage exclusions name files and line numbers, so they must be moved by hand when a
  file changes above them. ``make coverage`` notices only an exclusion that lands on a
  line with no coverage point.
* ``make coverage`` runs at the small size without the production-size cases and unit
  benches, so a Cholesky rerun and the transform-precoding size and capacity rejections
  add nothing to its figures. They are reached by ``top_guard_raise_prod``,
  ``top_guard_drop_prod`` and ``top_cov_tp_limits`` (``cov/README.rst``).

Weaknesses found by reasoning or by probes
------------------------------------------

* The layout's equivalence proof and every gate-level proof of a netlist with a reset
  stage run without the checker's rule against pulses on clear pins, because the
  platform's only flop with a clear stores the complement of its data, so the checker
  finds no partner for a block's reset stage. For layouts, the layout report's check that
  every clear pin is driven from the stage flop through buffers and inverters alone takes
  its place (``pnr/README.rst``, Constraints). The synthesized netlists have no such
  check, and a ``cm_gram`` netlist with one register cleared around its stage gives the
  unit proof no answer rather than a difference (``syn/gatesim.rst``, Equivalence).
* ``cm_tpd_seq`` synthesized alone at its layout size misses the clock by 4 ps in the
  estimate of synthesis, on the 50-bit subtract of its scalar pipeline. Its layout meets
  (``syn/README.rst``, Deprecoder modules and border paths).
* ``make synth-budgets`` pairs border nets only. The rows of the chip ports in
  ``syn/budgets.tsv`` (``cm_top``) are not compared with the rows of the unit that drives
  or reads each port, so a missing ``cm_top`` row shows only in the whole-design synthesis
  at the small size.
* No legal entry energy reaches 2^77 (2 x 32765^2 x 4^23 at most), so the top bits of the
  widest part of a column norm (bits 83 and 84), of ``Sres`` (87 and 88) and of the
  expected-power sum (79 to 81) are never set, and a part one or two bits too narrow at
  the top would pass every test. ``cond_set_carry_small`` and ``_prod`` reach every
  bit below those.
* SINR is UQ20.12 and saturates at 60.2 dB. Half an LSB is 0.3 dB at about -27.7 dB, so
  a layer there can miss the accuracy bound by rounding alone, and no test places one.
* The accuracy sweeps (``make accuracy``) use perfect channel estimates, so they bound the
  fixed-point error only. The integer BER is slightly above the double model's at 47 of
  57 judged points (+0.27% on average), inside the 5% bound.
* The full-size fault case (``make robustness``) runs at one operating point (per-layer
  SNR from -9 to +9 dB). Dead and clipping antennas at high SNR run only at the small size.
* Identical columns at the small size never trip the pivot guard, because every pivot
  stays at least its loading. That bound does not hold at 64 antennas (the Cholesky
  numerics, "When pass 1 fails").
* Transform-precoded counts of an aborted slot are checked at the top level only when the
  abort precedes the first PRB (``top_tp_abort_counts``), because the model cannot know
  which PRB-symbols reached the writer. The writer bench checks them exactly or in a range.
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
* The zero-fill grant check (``a_zf_grant_gap``) never saw a request wait in any
  top-level case, so no limit planted at the ports can make it fail. The wait and push
  checks do fail with planted limits (``doc/testplan.rst``).
* The fetch bench's directed last-beat case assumes that a last beat and a timeout reach
  the PRB's head with the same latency. At seeds 1 to 12 a last beat in the expiry cycle
  leaves the PRB clean and one a cycle later erases it.
* In a paired radix-3 pass of the deprecoder only two of eight banks are free for a store
  write. ``tpd_unit_prod`` measures a lag of at most 2 cycles and a tail of 6,630 cycles.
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
* A Cholesky guard rerun costs about 225 cycles and holds back the sets behind it.
* The W path runs ahead of the combiner only as far as the sample rings reach (about 3.7
  full-load PRBs), because a PRB's estimate head waits for its sample reads.
* A soft reset waits for every outstanding read, as AXI requires of a manager, so a
  subordinate that never answers can be cleared only by ``rst_n``.
* The ready outputs of the control unit's handshakes (``ctl_cmd_ready``,
  ``ctl_drd_ready``, ``ctl_slot_ready``, ``ctl_cqe_ready`` and ``wr_done_ready``) are not
  held low in the cycle of ``ctl_clear``, as the stream rules of the architecture ask.
  Both ends of each give the clear priority over a transfer, so a transfer in that cycle
  is dropped by both, and no checker looks at these ready outputs in that cycle.
* ``a_done_gap`` met no wait in ``top_abort_partial``, ``top_abort_random_seed3`` or
  ``top_abort_random_hang``, so no test shows that it fires.
* ``rtl/top/cm_top.v`` has 739 lines of logic, past the 600-line guide, because it holds
  the wiring of every unit (no ``assign`` or ``always``). ``cm_comb.v`` is at 606, six
  lines over the guide with its reset stage.
* Column shifts above 8 in the solve scalars never occur through ``cm_gram``, whose
  loading is at least 2^8. Only the direct factors of ``wpath_unit_small`` and
  ``wpath_unit_prod`` reach them, and the coverage build leaves the unit benches out, so
  line coverage still shows that branch unhit. The saturation in that branch is not
  reached at all.
* SINR codes 1 to 15 occur at the Gram loading only in steps of about 16 (clamped
  ``dexp``), so the LLR-scale drop bound is placed exactly only by the direct factors of
  the W path bench.
* The completion-order check of ``cm_slot_sva`` has never fired. No test made a complete
  slot's entry wait while another passed it, even with three complete slots behind a full
  queue, so a planted bound of 0 cannot fail there.
* Report order is checked at the ports only in total for aborted slots, because the ports
  cannot show when the rest of a slot's zero-fill holds a report back
  (``top_abort_random``).
* A built report that stops being ready before its first burst gives way to any other
  ready report and is built again when it is next in order, 47 cycles each time. Nothing
  bounds how often that happens while its slot keeps starting LLR writes, so the report
  order bound counts reports written, not builds. The writer benches saw at most three
  such restarts in a run.
* The port check that a report's first burst follows the B responses of every LLR and
  zero-fill write of its slot (``report_after_slot_responses`` in ``cm_slot_sva``) gives
  a burst to the slot whose LLR bytes it carried, and a byte to the oldest open slot that
  covers it and has not written it yet. Two open slots with overlapping LLR ranges could
  make it fail wrongly.
* The ``top_report_wait_*`` cases reach the window in which a report can be built before
  a later LLR burst of its slot starts only at some B response times, and a change of the
  writer's timing can move them out of it without a failure. The port check itself runs
  in every top-level case.
* An ``RD_TIMEOUT`` of 0x400 erases 4 of 6 PRBs per slot at the small size with no fault,
  and 0x800 none. The interface states no lower limit for it.
* ``sum_land`` assumes one W set per PRB and update and one antenna record per PRB, which
  upstream guarantees but no proof shows. That each report is built once per slot rests
  on the report-done wiring in ``cm_wr``, which was read, not proved.
* ``rpt_steps`` assumes that a report's ready term falls only after a grant or chunk of
  its slot, the slot's abort or the report's own done event, which holds only while the
  landed marks of the report sums rise. That was read from ``cm_wr_alloc`` and
  ``cm_wr_sum``, not proved. ``a_rpt_grant_ready`` checks the result at every report
  grant in simulation.
* The DFT-s-OFDM writer hazard (a burst granted one beat short, then a hang) is shown
  only by ``wr_tp_drain`` and the writer bench. From the ports no case
  reached it in 207 runs of ``top_tp_page_cross``, because a 64-byte-aligned LLR base
  cannot start a chunk 2 bytes into a beat.
* ``seed=N`` in ``dv/tests.list`` does not change a generated case. The generator always
  uses seed 1, and the testbench's ready and latency draws follow the case file's seed,
  so ``seed=N`` changes only the simulator seed and the random start state.
* Design-review finding B4 is accepted. Update symbols 1 and 2 make the combiner wait on
  W, as measured in ``top_mu_mix``.
* Some cycle rules of the interface were read from the RTL and no test checks them.
  ``cm_axi_sva`` lets ``wvalid`` rise with ``awvalid``, although the first beat of a
  write burst comes in the cycle after its AW handshake at the earliest. The two cycle
  stamps of a completion entry and ``LAST_DURATION`` are not compared with the cycles
  they name, and ``STATUS.ZFILL`` is read only while an abort is in progress.
* The reset checks of ``cm_axi_sva`` and the unit checkers skip the first clock edge of a
  run, and those of ``cm_reset_sva`` the first two, because a two-state random start can
  hold the synchronized reset or a block's reset stage low with no edge to clear the
  registers (seeds 3 and 12 of ``cm_top``). The fetch, W-path and writer benches pulse
  their units' reset stages at time zero for the same reason.
* The abort bound of ``cm_slot_sva`` rests on architecture budgets (W latency, 128-cycle
  interval, writer rate), not on interface promises, and is loose (the largest count is
  0.37 of it).
* ``fakeregfile_128x64`` cannot be routed clean, because its supply rails lie within the
  M4 spacing of most pins. The RAM wrapper tiles the 64-word file instead, which adds
  about 37,000 um2 of macro area in ``cm_fetch`` and ``cm_cond`` and 76,000 um2 in
  ``cm_tpd`` at full size (``doc/units/ram.rst``).
* A module whose flops share a clock tree with register-file macros and take port inputs
  directly can miss hold, because the tree gives the flops about 450 ps of latency
  against a 20 ps minimum input delay. With eleven macros the writer's contexts miss hold by
  326 ps at WC, so at 4 allocations their sums sit in flops and ``cm_wr`` meets whole.
* abc pdr's time on ``zf_push`` varies widely between runs of the same model (83 to 338 s
  alone, and once undecided at the 1,800 s limit in ``make formal``). Three pdr settings
  run at once and the first answer counts, which narrows the spread but does not bound
  it: a run in which all three stall fails ``make formal`` by time-out.

MMSE-IRC
--------

* With MMSE-IRC, a residual equal to a layer's channel does not fail the guard, because
  the collapsed virtual column's pivot equals its loading. It stays within 0.3 dB only
  up to ``gamma`` = 2 (0.48 dB at 4, 2.4 dB at 16), beyond the 50 dB design bound.
* MMSE-IRC counts white noise ``1 + gamma`` times, so its reported SINR is conservative
  by up to ``10 log10(1 + gamma)`` dB where noise dominates. The double model has the
  same property.
* Finding I3 does not show at the base word widths (no guard rerun in 300 trials,
  0.018 dB worst error), so the widths follow from finding I2.
* The estimate ring has 20 beats to spare with MMSE-IRC (four 123-beat records in 512).
* The MMSE-IRC accuracy sweeps (``make accuracy-irc``) have no dead or masked antennas, no
  guard rerun and no collapsed residual. Those are reached only by the ``top_irc_*``
  cases, bit-exact against the integer model. A doubled ``gamma`` moves the SINR too little
  to fail the sweep, so the sweep's planted fault is a conjugated virtual column.
* ``top_irc_full_load_prod`` forms no virtual column, because ``K_p`` is 0 on PRBs with
  16 layers. ``top_irc_twelve_layers_prod`` and ``top_irc_accuracy_prod`` carry the IRC
  load at full size.
* ``cond_set_stream_mixed_small`` catches the first-pass restart that ``cond_restart``
  checks at 4 layers by 8 antennas only. At 16 by 64 the same stream does not reach it.
* No top-level case drops a virtual column. With the 24-bit reciprocal, rounding cannot
  fail a raised virtual pivot, so ``top_irc_residual_equals_layer`` expects a dropped
  count of zero, as the model gives. Report field 0x3C [31:16] and flag 13 are checked
  nonzero only by the W path and writer benches, which force the drop flags.
* The MMSE-IRC set count per PRB is proved stage by stage (receive stage, second pass),
  not end to end, and the ring order that the two conditioning passes share was read
  from the RTL (``formal/README.rst``, MMSE-IRC).
* ``solve_vmap`` leaves out the drop flag of the LLR-scale rule and has no cover.
  ``cond_rcopy`` has no cover in ``make formal``, because the first residual result comes
  after about 70 steps, and ``cond_restart``, which uses the real residual unit, is
  bounded to 80 cycles.
* That validation writes ``K_max`` = 0 when ``gamma`` is 0, and that the fetch managers
  mark residual beats correctly, were read from the RTL and are not proved.
* Mutant M07 (``cm_cond_rx.v``, ``step_busy_q`` set on a clear) is waived. Because the receive
  stage keeps the noise beats in registers, the noise step that it starts after a clear only
  rewrites factor entries that the next record's own step writes again. No test catches
  it and it has not been proved equivalent.
* Two cover properties of the conditioning checker (``c_twelve_groups``,
  ``c_virtual_set``) need at least 13 layers and are not hit in the 4-layer coverage build.
