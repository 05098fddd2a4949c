Known issues
============

This list holds every missed target, failing or unwritten check, feature not yet built
and weakness found by a probe or by reasoning, one line and a reason each. No test in
``dv/tests.list`` is marked ``xfail`` at present.

Missed targets
--------------

* Formal proofs at 4 layers by 8 antennas, abort bound. The bound from a deadline to the
  completion entry is composed from proofs (``ctl_deadline``, ``abort_chain``,
  ``abort_ack``, ``zf_mark``, ``zf_steps``, ``zf_push``, ``zf_grant``, ``zf_share``,
  ``b_drain``, ``rpt_steps``, ``sum_grant``, ``rpt_share``, ``done_wait``,
  ``cqe_entry``, ``cqe_share``): 989,362 cycles at the small size for the slot with the
  most bursts, with the write port ready one cycle in four, plus the wait for software
  (``formal/README.rst``, Abort bound). Two quantities in it are not bounded by a proof:
  completion entries of other slots that pass a report burst, and chunk bursts issued
  before the abort that still wait for the write port after the zero-fill. In simulation
  ``cm_slot_sva`` checks a bound from the deadline to the completion entry in every
  top-level test (largest count 10,335 of 27,932 cycles, ``top_abort_random``).
* Formal proofs at 4 layers by 8 antennas, exactly-once writes. They are proved link by
  link (``ctl_order``, ``wr_stage``, ``wr_chunk``, ``wr_chunk_addr``, ``wr_burst``,
  ``wr_counts``, ``zf_addr``, ``wr_tp_addr``), except that each PRB command reaches the
  staging buffer as one head and one side item per data symbol in order (through fetch,
  conditioning, combining and demapping) and that deprecoding sends one head per data
  symbol. ``a_chunk_order`` and ``a_tp_chunk_inside`` check these in the top-level tests,
  and ``cm_slot_sva`` checks per slot, at the write port, that every LLR and report byte
  is written exactly once before the completion entry. H~ ownership is proved unit by
  unit from allocation to free (``hbuf_own``, ``gram_own``, ``chol_frame``,
  ``chol_order``, ``solve_frame``, ``solve_retire``, ``solve_own``) and composed by
  reasoning, which rests on every unit taking the same ``ctl_clear`` and ``sol_adv`` and
  on ``hbuf_own``'s model of the first conditioning pass (``formal/README.rst``, H~
  buffer ownership).
* Equivalence of the synthesized units with their RTL. ``cm_demap``, ``cm_demap_tp``,
  ``cm_solve``, ``cm_tpd`` and ``cm_wr`` give no answer as whole units, which is a
  failure. With ``rst_n`` named as a reset (``make gatesim-equiv-units
  GATE_EQUIV_RESET=rst_n=0``, 3 GB) ``cm_demap`` still gave no answer in 1,800 s and
  ``cm_solve`` in 900 s, and ``cm_demap_tp``, ``cm_wr`` and ``cm_tpd`` ran out of memory.
  The stand-in proof by Yosys and ABC (``make gatesim-dsec-units``), which compares only
  output bits that the RTL defines, gave no answer on ``cm_demap`` in 2,400 s with 9 GB
  and ran out of 9 GB on ``cm_demap_tp`` before the proof. It was not run on the others.
  Its earlier counterexample on ``cm_demap`` was a power-up value of ``out_kind_q`` that
  the RTL leaves as x, not a fault. The stand-in starts the netlist at 0, where the
  checker lets it start anywhere, and ``xprop`` may leave out more output bits than the
  RTL does. Each unit is proved module
  by module (``make gatesim-equiv-modules``), ``cm_wr_ctx`` only with an 8 GB budget,
  which proves the modules' netlists and not the unit's. ``cm_fetch``, ``cm_comb`` and
  ``cm_cond`` are proved whole on the current RTL, ``cm_chol`` on the RTL before its bank
  row was widened, and ``cm_gram`` and ``cm_ctl`` on older RTL that has not changed since
  (``syn/gatesim.rst``). The routed netlist of every laid-out unit and module, ``cm_chol``
  included, is proved equal on the current RTL (``make pnr``).

Sign-off steps not yet run
--------------------------

* Paths that cross the modules of ``cm_tpd`` or ``cm_wr`` are timed only by the synthesis
  of the whole unit, because those two units are laid out module by module
  (``pnr/README.rst``).
* Whole-design synthesis runs at 4 layers, 8 antennas and 6 PRBs only (``make synth-top
  SYN_PARAMS="LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=24"``), where it meets 2,500 ps with 24 ps
  to spare. At full size the whole design does not fit in 24 GB, so paths between units
  are timed only against the port budgets. Each unit alone meets at full size, ``cm_tpd``
  with 3 ps to spare (``make synth``, ``syn/README.rst``).
* Gate-level equivalence of the whole design. ``make gatesim-equiv`` gives no answer for
  the synthesized ``cm_top`` at the small size, because the proof's 8 GB runs out within
  a minute. It was not run on the current netlist, nor with a named reset or by Yosys
  and ABC.
* Gate-level simulation runs nine small-size cases only (``make gatesim-test``, ``make
  gatesim-xcheck``): a clean slot, a deadline abort with zero-fill, DFT-s-OFDM with a
  read error, read errors and time-outs, and soft and hard resets in traffic and during
  zero-fill. They pass on the netlist of the current RTL with every control output known
  after reset. No gate-level case runs a write error or a full completion queue.
  Synthesis turns 9,399 unreset register bits into constants, which the X check does not
  cover. A reading of the RTL of the 260 registers behind them found only data registers
  written before they are read, but no check repeats that when the RTL changes
  (``syn/gatesim.rst``).
* Coverage exclusions name files and line numbers, so they must be moved by hand when a
  file changes above them. ``make coverage`` fails only when an exclusion lands on a line
  with no coverage point, not when it lands on another line that has one.
* ``make coverage`` runs at the small size only and leaves out the production-size cases
  and the unit benches (``cov/README.rst``). A Cholesky rerun after a failed pivot is not
  reached in the coverage build (it is reached at production size by
  ``top_guard_raise_prod`` and ``top_guard_drop_prod``). The transform-precoding size
  and capacity rejections are reached only by ``top_cov_tp_limits`` in the 69-PRB
  coverage run, whose points are all hit at the small size already, so line and branch
  coverage cannot show them. The test checks their reason codes.

Weaknesses found by reasoning or by probes
------------------------------------------

* SINR is UQ20.12 and saturates at 60.2 dB. Half an LSB is 0.3 dB at about -27.7 dB
  SINR, so a layer below that can miss the accuracy bound by rounding alone; no test
  places one there.
* The accuracy sweeps (``make accuracy``) use perfect channel estimates, so they bound
  the fixed-point error only. The integer BER is slightly above the double model's at 47
  of 57 judged points (+0.27% on average), inside the 5% bound.
* The full-size fault case (``make robustness``) runs at one operating point (per-layer
  SNR from -9 to +9 dB), where the power check catches every burst. Dead and clipping
  antennas at high SNR run only at the small size.
* A raised loading of 0x8200 on 16 identical columns brings layers 1 to 15 to gain 0, so
  their LLRs are zero and carry no information, but the report does not flag them as
  dropped (``top_guard_raise_prod``).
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
  to land through the sums RAM, and ``sol_rpt`` and ``cond_rpt`` can be held briefly. No
  check at the ports sees the sums, so a late sum shows only as a report byte that
  differs from the model. ``top_allocs_limit`` stresses this timing and passes, and no
  report of ``make test`` began before its allocation's LLR B responses.
* The writer's per-allocation state in flops (table copy, report counters, distance
  tally) and its selection logic are over half of its cells and half of its registers at
  the small size. The report sums are in two RAMs.
* The distance count of transform-precoded allocations keeps 13 nine-bit counts per
  allocation and writer context, about 8,400 flops at full size.
* ``ctl_tab`` keeps its 24-record layout (10,704 bits) at every ``ALLOCS``, with the
  records past ``ALLOCS`` tied to zero, so unit layouts still carry those port bits.
* The ``solve_columns`` proof in ``make formal`` is bounded at depth 80 and sees erased
  sets only, because the first commit of a set that is not erased comes at step 101.
  ``make formal-long`` runs it to depth 110 (``solve_columns_long``, pass, 2,037 s). An
  inductive form gave no answer after 900 s.
* ``chol_order`` has no cover. A cover of a set leaving after two failed passes reached
  only step 19 of 170 in 37 s. Its fault check (a guard that takes stale pairs) fails
  the induction only, and a bounded run of that fault gave no counterexample up to step
  59 in 900 s.
* The helper invariants of ``chol_order``, ``solve_retire`` and ``m27_wr_tp_drop_reset``
  name internal registers, so a pipeline register added to those modules breaks the
  induction until it is listed.
* Synthesis and ``make elab`` warn of about 40 indexed reads that can pass the end of an
  array whose depth is not a power of two (``cm_chol``, the flop arrays of
  ``cm_ram_2p``, ``cm_cond_rx``, ``cm_solve_store``, ``cm_tpd_in``, ``cm_tpd_pass``,
  ``cm_tpd_seq`` and ``cm_tpd_out``), and of two write indices in ``cm_tpd_in`` wider
  than their array. Only the Cholesky reads have been reasoned safe (they are enabled
  only for valid rows). The others rely on their indices staying in range, which the
  tests exercise but no proof shows, and an equivalence check must let those reads take
  any value.
* The zero-fill grant check (``a_zf_grant_gap``) is met with a wait of zero: no request
  waited a cycle for a grant in any top-level case, so no limit planted at the ports can
  make it fail. The wait and push checks are armed in ``top_cov_zf_wait`` and
  ``top_cov_zf_wait_gaps`` and fail with planted limits (``doc/testplan.rst``).
* The fetch bench's directed last-beat case assumes that a last beat and a timeout reach
  the PRB's head with the same latency. A last beat in the expiry cycle leaves the PRB
  clean and one a cycle later erases it, at seeds 1 to 12.
* In a paired radix-3 pass of the deprecoder only two of eight banks are free for a store
  write. ``tpd_unit_prod`` measures items lagging at most 2 cycles behind their offer,
  and a tail of 6,627 cycles from the last store write.
* ``cov_tpd_abort`` counts its deadlines from each slot's input start as seen in its own
  run, so a change to the read path or the deprecoder's timing moves them, and ``make
  tpd-timing`` places them again.
* Reports of aborts with PRBs in flight, whose reason may be 0 or 32, are checked only
  for a clear zero-filled flag, and the aborted flag of a rejected allocation in such a
  slot is left unchecked, because its report may be written before the deadline.
* Dead antennas still count in the column norms and column exponents of their PRB,
  because the dead mask is known only after the first pass over the estimate.
* The demapper's distance-check flag is carried per PRB-symbol as an OR over layers, so
  every allocation on that PRB-symbol counts it.
* The chunk demapper of the DFT-s-OFDM path reports the distance check but cannot
  de-weight the chunk, because its LLRs have already left.
* A Cholesky guard rerun costs about 200 cycles and holds back the sets behind it.
* A PRB's estimate head waits for its sample reads, so the W path runs ahead of the
  combiner only as far as the sample rings reach (about 3.7 full-load PRBs).
* A soft reset completes only once every outstanding read has returned, as AXI requires
  of a manager. A subordinate that never answers breaks AXI, and only ``rst_n`` then
  clears the block.
* The writer takes finished contexts for ``wr_done`` in a fixed priority, so by reasoning
  slots that keep starting and finishing in a lower context could hold back a finished
  one without bound. ``done_wait`` proves at most two are taken first while no slot
  starts. No test reaches such a stream.
* Completion entries go first at the write arbiter, so by reasoning refused slots that
  keep adding entries, together with another slot's zero-fill, could hold back a report
  burst without bound. No test reaches this.
* ``a_done_gap`` ran without meeting a wait in ``top_abort_partial``,
  ``top_abort_random_seed3`` and ``top_abort_random_hang``, so no test shows that it
  fires.
* ``rtl/top/cm_top.v`` has 739 lines of logic, past the 600-line guide, although it holds
  only the wiring of the units (no ``assign`` or ``always``). ``cm_comb.v`` is at 600.
* Three coverage points stay unreached: the de-weighting threshold saturation in
  ``cm_comb``, the read timeout of manager C in ``cm_fetch_drd`` and scalar shifts above
  8 in ``cm_solve_scalar``.
* The first line of ``cm_wr_sum.v`` says the sums sit in one RAM; there are two. The
  comment was left because the RTL was frozen for the layout run.
* Design-review finding B4 is accepted: update symbols 1 and 2 make the combiner wait on
  W, measured in ``top_mu_mix``.
* The reset checks of ``cm_axi_sva`` and the unit checkers skip the first clock edge of
  each run, because a two-state random start can hold the synchronized reset asserted
  with no edge to clear the registers behind it (seeds 3 and 12 of ``cm_top`` did). The
  first edge of every later hard reset is checked.
* The abort bound of ``cm_slot_sva`` rests on architecture budgets (W latency, 128-cycle
  interval, writer rate), not on interface promises, and is loose (the largest count is
  0.37 of it).
* ``fakeregfile_128x64`` cannot be routed clean, because its supply rails lie within the
  M4 spacing of most of its pins. The RAM wrapper tiles from the 64-word file instead,
  which adds about 37,000 um2 of macro area in ``cm_fetch`` and ``cm_cond`` and 76,000
  um2 in ``cm_tpd`` at full size (``doc/units/ram.rst``).
* A module whose flops share a clock tree with register-file macros and take inputs
  straight from ports can miss hold: the first layout of ``cm_wr_ctx`` with eleven
  macros missed by 326 ps at WC, because the tree gave the flops about 450 ps of latency
  against a 50 ps minimum input delay. At 4 allocations its sums sit in flops and it meets.
* ``zf_push`` took 789 s in ``make formal`` on a loaded machine, against 3.3 to 5
  minutes alone, so its limit was raised from 900 s to 1,800 s.
