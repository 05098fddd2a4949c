Test plan
=========

We verify Cantaloupe-MIMO at the top level with one SystemVerilog testbench, ``tb_top``,
which holds models of the shared memory (three read subordinates and one write
subordinate), the LDPC-side reader and the host around ``cm_top``. The front end and
channel estimator reach it as the memory image of each case. Expected values come from
the interface specification or from the Python models in ``dv/model``, never from the
design. ``tb_top`` takes the four size parameters and refuses a case whose ``P`` record
differs. The clock period is 2.5 ns, and ``rst_n`` is low for the first 16 cycles.

Running the tests
-----------------

``make test`` runs every line of ``dv/tests.list`` (format at its head) in
``build/tests/<name>``. ``TESTS`` selects tests by substring and ``JOBS`` sets how many run
at once (``make test TESTS="top_abort" JOBS=2``). ``rand=`` starts a module from a random
two-state state, and ``dv/run_tests.py --seed N`` reruns a selection from another seed.
Every ``xfail`` test is in :doc:`known_issues` with its reason. The full-size runs of
``dv/signoff.list`` are run by ``make accuracy``, ``make robustness`` and ``make
ten-slots`` into ``build/signoff``.

Testbench
---------

* The read subordinates interleave IDs out of order, keep each ID in order, leave gaps
  in ``rvalid`` and raise ``arready`` on 75% of cycles unless the case sets
  ``C ARREADY``. A hung burst never returns.
* The scoreboard requires each strobed byte to be written once per ``E W`` range that
  covers it, counted since the last reset, and reports a write outside every range.
* ``cm_axi_sva`` and the unit checkers of ``dv/sva`` are bound into ``cm_top``. Their
  reset checks start at the second clock edge, because a random two-state start can hold
  the synchronized reset with no edge to reset the registers behind it.
* ``cm_reset_sva`` is bound into ``cm_top`` and checks from the third clock edge that the
  internal reset of each of the 27 laid-out blocks equals the synchronizer's output
  delayed by one edge (``reset_same_edge``), that no valid or ready output is high while
  any block is in reset (``reset_ports_quiet``), and that the register port's ready
  outputs stay low until the third edge at which ``rst_n`` is sampled high
  (``reset_register_port``).
* ``E HITS port address n`` requires exactly ``n`` read bursts to hit the read fault at
  that address, and every read fault prints ``MEASURE fault_hits``.
* ``TEST PASSED`` needs ``H END``, no watchdog, every ``E`` record met, no write burst
  open and no failed assertion.
* ``C RESEED 1`` restarts the random streams of the memory models and the host at every
  hard reset, so a slot rung again after one repeats the earlier run cycle for cycle.

By default reads take 150 to 400 cycles, ``wready`` is high on 90% and ``awready`` on
70% of cycles, and B responses take 2 to 40 cycles. Every test, and every hard and soft
reset of the host program, makes a register access in the first cycle after the reset.
The block's cycle counter runs about 16 cycles behind the testbench (``H CYCLE`` prints
the offset). ``MEASURE cycles`` runs from the first ``RING_HEAD`` write to the B response
of the last completion entry and is compared with ``E CYCLES``.

Slot checks at the ports
~~~~~~~~~~~~~~~~~~~~~~~~

``cm_slot_sva`` in ``tb_top`` follows each slot from its ring entry read to its
completion entry at the ports alone, with the allocation table decoded from the testbench
memory. A byte that an open slot has already taken is a repeat, and one of a completed
slot is late (``llr_once``). A byte that no slot's LLR ranges, aligned reports or
completion queue cover is a stray write (``write_in_range``), unless it belongs to a slot
abandoned by a soft reset. At the entry, every LLR byte of each allocation that is not
malformed and every aligned report must have been written exactly once, none of a
refused slot, and the status must be 2 or 3 exactly for a refused slot (``llr_complete``).
Every burst of the slot must have had its B response (``entry_after_responses``). Each
malformed allocation's report must hold its slot id, index and reason code (the lowest
that applies, found from the table), flags 0x4 and zero counts (``malformed_report``).

A report must follow the LLRs of its allocation (``report_after_llrs``). The first burst
of a report of an allocation with LLR writes counts as issued in the first cycle of its
``awvalid``. Every LLR and zero-fill burst of its slot whose address was taken before
then must have had its B response in an earlier cycle (``report_after_slot_responses``).
A burst belongs to the slot whose LLR bytes it carries.

A slot is aborted when the block's counter reaches its deadline while it is open, or when
it opens past it. From then to its completion entry, the cycles in which the write port
stalls nothing and the queue has room must stay within ``ABORT_SETTLE_CYCLES + R +
ABORT_RING_BEATS + ABORT_W_LATENCY + ABORT_PRB_CYCLES x min(P, ABORT_RING_BEATS /
ABORT_PRB_BEATS) + B + ABORT_BEAT_CYCLES x F`` (``abort_progress``). The constants are 64
cycles to settle, 2,560 beats of the two sample rings, the 640-cycle W latency budget, 256
cycles for the two W sets of a PRB, 49 items of a PRB-symbol and 6 cycles a zero-fill
beat. ``R`` and ``B`` are the upper ``C LAT`` (plus ``RD_TIMEOUT`` on a hang) and
``C BLAT`` limits, ``P`` the slot's PRBs, and ``F`` is ``ceil(L / beat) + 1`` per
allocation with LLRs plus the report and entry beats.

Reset checks at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~

``cm_port_reset_sva`` in ``tb_top`` numbers the edges that sample ``rst_n`` high after it
rises, from 1. Every valid and ready output of the five ports must be low at edges 1 to 3
(``release_quiet``), and the register read and write that the host presents from edge 1
must be taken at edge 4 exactly (``release_first_access``). Every release must have such
an access. While ``rst_n`` is low, ``reset_quiet`` of ``cm_axi_sva`` holds the outputs
low.

A soft reset is followed from its ``CTRL.SOFT_RESET`` write. Once a ``STATUS`` read taken
after that write shows ``READY`` low, no manager may issue a read or write address until
a later ``STATUS`` read shows ``READY`` set (``soft_reset_quiet``). By that read every
read burst must have had its last beat and every write burst its B response, with no
address waiting (``soft_reset_drained``). A reset that ends before the first ``STATUS``
read is counted and leaves nothing to check.

``H SOFT_RESET_RING n`` starts a soft reset and writes ``CQ_HEAD`` together with a
``STATUS`` read. When that read shows ``READY`` low, ``CQ_HEAD`` must read its old value or
zero. It then polls with a ``STATUS`` read and a ``RING_HEAD`` write of ``n``. The write of
the first pair that reads ``READY`` set is the doorbell, so it comes at most one poll after
the end of the reset, and ``RING_HEAD`` must read ``n`` after it. The read and the write
of each pair must be taken in the same cycle. ``H SOFT_RESET_HELD n`` starts a soft reset
that a read which never returns must hold, and requires ``STATUS`` to read ``READY`` low
for ``n`` cycles.

Reports near the deadline
~~~~~~~~~~~~~~~~~~~~~~~~~

``cm_slot_sva`` checks each report's aborted flag against the cycles from the deadline to
the report's first burst (``report_deadline``). The abort cycle is the one in which the
block's counter equals the deadline. The counter in a cycle is the value that a
``CYCLE_LO`` read taken in that cycle returns, because a read returns the register as it
is when the read arrives. A report whose first burst is issued more than three cycles
after the abort cycle must have the flag, and one issued at most three cycles after it
must have it clear. The check needs a ``CYCLE_LO`` read since the last hard reset and a
deadline that falls after the slot's first LLR address, so that the slot is compared. When
another slot can be due in the same cycle, the fourth cycle is left open. Malformed
allocations are skipped.

``E DEADLINE_REPORTS n`` requires ``n`` reports to be checked this way, and
``E DEADLINE_LAGS a b`` a report at every lag from ``a`` to ``b``. ``H SET_DEADLINE
address ring alloc lag`` writes a descriptor deadline ``lag`` cycles before the counter at
which the last slot of ring index ``ring`` without a deadline issued the report of
allocation ``alloc``.

Tests
-----

The first rows are the unit testbenches and model tests. Top-level cases run at 4 layers,
8 antennas, 6 PRBs and 24 allocations unless a row says otherwise. Case files in
``dv/tests/cases`` are hand-written from the interface specification, except the
``cov_*`` ones that ``cov/make_cases.py`` writes. The other cases are generated from the
integer model, which refuses a case that misses its double-model bound, and check every
LLR, report and completion byte.

====================================  ===================================================================================
Test                                  Checks
====================================  ===================================================================================
``model_tests``                       models, layouts, constellations against py3gpp, generator, committed cases
``model_accuracy_prod``               short SINR and BER sweeps at 16 by 64, both rules failing planted errors
``model_sinr_30db_prod``              the short SINR sweep at 30 dB
``model_irc_accuracy_prod``           MMSE-IRC integer model against double IRC at 16 by 64, SINR 0.3 dB, BER 5%
``model_irc_sinr_range_prod``         MMSE-IRC SINR over rank 1 to 4 at 0 to 30 dB, ``K_max`` 1 to 12
``model_irc_sweep_prod``              short MMSE-IRC SINR, BER and benefit sweeps at 16 by 64 against double IRC, two
                                      planted faults failing
``fetch_unit_small``                  ``cm_fetch`` items, heads, clip masks, 4 KB splits, errors, hangs, abort, clear
``fetch_unit_small_rand``             the same from a random start state
``fetch_unit_layout``                 the same at the laid-out size (``RING_TILE_DEPTH_MAX`` 64)
``fetch_unit_prod``                   the same at production size
``wr_unit_small``                     ``cm_wr`` LLR bytes once each, reports, entries, aborts, write errors, resets,
                                      a gain-0 dropped layer, sums held back past the last B response
                                      MMSE-IRC report fields and completion flag 6, computed by the bench itself
``wr_unit_small_seed2``               the same at seed 2
``wr_unit_small_rand``                the same from a random start state
``wr_unit_prod``                      the same at production size, with a second abort during a zero-fill
                                      and the DFT-s-OFDM write rate at 256QAM
``wr_unit_prod_rand``                 the same from a random start state
``wr_unit_allocs4``                   ``cm_wr`` at ``ALLOCS`` = 4
``tpd_unit_small``                    ``cm_tpd`` on 75 cases (53 lengths, edge inputs, aborts, resets) against NumPy
``tpd_unit_small_rand``               the same from a random start state
``tpd_unit_prod``                     ``cm_tpd`` at 16 layers, the DFT-s-OFDM tail and the input rate
``cond_set_power_small``, ``_prod``   high whitened power (one layer with antenna 3 at 5e4 to 1e6 noise units,
                                      every layer at 46 dB, full scale, DMRS interference at 50 dB): expected
                                      power, rounded norms, ``P_res`` and ``pa`` bit-exact, each entry energy
                                      within its bound
``cond_set_carry_small``, ``_prod``   column norms, ``Sres`` and expected power that carry at every bit from 16 up
                                      (entries of one level just below a power of two, sums at or just below a
                                      power-of-two edge of their rounded value, big and small sums in turn, every
                                      entry at the largest energy with ``K`` = 0, 1 and 12, every antenna live),
                                      bit-exact, and the bits at which a dropped, doubled or late carry would show
``wpath_unit_small``                  W sets, scalars and tags of ``cm_gram``, ``cm_chol`` and ``cm_solve``, H~ ownership,
                                      direct factors with column shifts 9 and 10, layers on each side of the drop bound
                                      sets with and without virtual columns, reciprocal chosen by ``kv`` as in the model
``wpath_unit_prod``                   the same at 16 by 64, with the W interval, W latency and Cholesky pass latency,
                                      each for sets with and without virtual columns (bounds 128, 640, 224)
``top_regs``                          reset values, field access, strobes, unmapped offsets, read and write at once
``top_hard_reset_regs``               registers back to reset, first access after each of two hard resets
``top_soft_reset_idle``               configuration kept, indices and counters cleared, two soft resets in a row
``top_cq_refused``                    allocation count 25 (status 3), descriptor SLVERR (2), an empty slot (0)
``top_malformed``                     ten malformed allocations, reasons 1 to 5, no LLR write, flag 5
``top_bad_header``                    five invalid headers, zero-fill once (one range across 4 KB), reason 22, status 4
``top_rejected``                      reasons 17, 18 and 19, zero-fill of the full count, flag 4
``top_cq_full``                       a two-entry queue with three slots, ``STATUS.CQ_WAIT`` while full
``top_cq_full_idle``                  ``STATUS.CQ_WAIT`` clear while the queue is full and no completion waits,
                                      then set when the third slot's completion meets the full queue
``top_conflict_zero_input``           a layer taken twice (reason 16) beside all-zero inputs, no hang
``top_soft_reset_mid``                soft resets in the first reads and with a zero-fill burst half sent
``top_hard_reset_mid``                the same with hard resets
``top_abort_bank_reuse``              abort with PRBs in flight, write port at 30%, an estimate read failing
``top_write_error``                   SLVERR on a zero-fill burst, one error counted, completion flag 2
``top_late_estimate``                 half of the estimates written late (``F LATE``), exact counts, no hang
``top_stuck_antenna``                 a masked full-scale antenna flags no PRB-symbol, unmasked all 78
``top_noise_extremes``                noise code 0 (antennas floored) and 0xFFFF (LLRs within +-2 of zero)
``top_qpsk_one``                      one QPSK allocation from doorbell to LLRs, report and completion
``top_hdr_fault``                     invalid headers and every validation class beside admitted allocations
``top_rd_errors``                     SLVERR on samples, exponents and estimates, a hung burst, erased PRBs
``top_mu_mix``                        all modulations, half-slot bitmaps, updates at symbols 1 and 2 and at 2 and 11
``top_exp_spread``                    PRB gains over many exponent steps, 16QAM and above, DFT-s-OFDM
``top_abort``                         abort with the write port at 50% and an estimate read failing
``top_back_to_back``                  ten slots rung at once, one and two updates
``top_fault_scenario``                dead, junk and clipping antennas, a 20 dB burst on every fourth PRB
``top_corners``                       the corner cases of the requirements at the small size
``top_full_load``                     16 layers on 273 PRBs, ``E CYCLES 190000``
``top_burst_high_snr``                production size, 256QAM at 30 dB, bursts found by the distance check
``top_identical_columns``             identical columns at 30 dB, SINR within 0.3 dB, no confident LLR
``top_few_antennas``                  three live antennas for four layers, none on PRB 4
``top_back_to_back_prod_short``       three production slots of 64 PRBs rung at once, no abort
``top_exact_resets``                  soft and hard reset while a 256QAM slot writes, then a clean run
``top_abort_exact``                   a slot past its deadline at the start, all zero, reason 32
``top_abort_partial``                 abort while a 256QAM slot writes, bytes between zero and the model
``top_fault_prod_short``              the fault scenario at production size on 32 PRBs
``top_tp_two_allocs``                 two transform-precoded allocations, store writes during a transform
``top_dfts_long_prod``                a 270-PRB transform-precoded allocation beside full MU-MIMO, 190,000 cycles
``top_dfts_full_256_prod``            the same at 256QAM, 5 to 25 dB, ``arready`` and ``awready`` always high, 190,000 cycles
``top_dfts_full_256_low_prod``        the same with the transform-precoded allocation on PRBs 0 to 269
``top_dfts_sizes_prod``               1-PRB and 270-PRB transform-precoded allocations beside MU-MIMO
``top_tail_pi2bpsk_prod``             the slot of ``top_dfts_full_256_prod`` with its 270-PRB allocation at pi/2-BPSK. This
                                      and the cases below are held to 190,000 cycles
``top_tail_qpsk_prod``                the same at QPSK
``top_tail_16qam_prod``               the same at 16QAM
``top_tail_64qam_prod``               the same at 64QAM
``top_tail_short_tp_prod``            the 256QAM slot with PRBs 0 to 2 of layer 0 as three 1-PRB transform-precoded
                                      allocations
``top_tail_short_tp_last_prod``       the same with the 270-PRB allocation on PRBs 0 to 269 and the 1-PRB ones after it
``top_tail_dmrs0_prod``               the 256QAM slot with DMRS on symbol 0 (bitmap 0x3FFE) in every allocation
``top_tail_dmrs13_prod``              the same with DMRS on symbol 13 (bitmap 0x1FFF)
``top_tail_two_updates_prod``         the 256QAM slot with updates at symbols 2 and 11
``top_tail_reports_prod``             24 allocations (the three 1-PRB ones, layers 1 to 15 in five PRB ranges), so 24
                                      reports at the end, ring and completion queue of 256 entries
``top_tail_combined_prod``            1-PRB allocations on PRBs 0 to 2, DMRS on symbol 13, two updates and 24 allocations
                                      in one slot
``top_tp_read_error``                 an erased PRB and a burst inside a transform-precoded allocation
``top_dfts_colocated``                identical columns at 40 dB beside a transform-precoded layer
``top_allocs_fill``                   ``ALLOCS`` = 4, ``PARAM0``, ``PARAM1``, longer descriptors refused
``top_allocs_exceed``                 ``ALLOCS`` = 4, allocation counts 5 and 36 refused (status 3)
``top_tp_power_count``                a burst on three PRBs of a transform-precoded allocation, count 3
``top_tp_abort_counts``               transform-precoded allocations aborted before any PRB, zero counts
``top_sinr_limit_prod``               production size, SINR above 48.2 dB within 0.3 dB of the double model
``top_guard_raise_prod``              pivot guard raises the loading (table below)
``top_guard_drop_prod``               pivot guard drops a layer (table below)
``top_abort_random``                  three of five slots aborted at random deadlines, ``wready`` at 20%
``top_abort_random_hang``             the same with hung sample bursts
``top_allocs_limit``                  ``ALLOCS`` one-PRB allocations, ports always ready
``top_regs_during_slot``              register writes during a slot, ``ENABLE`` cleared, ring moved
``top_reset_zero_fill``               soft and then hard reset while an aborted slot zero-fills
``top_abort_cq_full``                 an aborted slot's entry waiting in a full two-entry queue
``top_regs_seed12``                   ``regs.txt`` from start state 12
``top_abort_random_seed3``            ``abort_random`` from start state 3
``top_allocs_limit_seed12``           ``allocs_limit`` from start state 12
``top_two_layers_qpsk``               2-layer build, QPSK with both layers in reversed list order
``top_two_layers_mixed``              2-layer build, every modulation and a transform-precoded layer
``top_cov_completion_order``          a refused slot completing before the zero-filling slot ahead
``top_cov_tpd_lengths``               every transform length of the small size over two slots
``top_cov_tpd_abort``                 ten deadlines at set deprecoder states (below), then a clean slot
``top_cov_tpd_head_abort``            a deadline while a chunk head waits behind a slow write port
``top_cov_tpd_resets``                soft and hard reset while the deprecoder runs its passes
``top_cov_tpd_faults``                erased transform-precoded PRBs, an estimate error and a burst
``top_cov_tpd_mixed_updates``         transform-precoded and CP-OFDM allocations on PRB 0, two updates
``top_cov_zf_wait``                   zero-fill behind other slots' bursts, ports always ready
``top_cov_zf_wait_gaps``              the same with both ready signals at 90%
``top_cov_tp_limits``                 at 69 PRBs, rejection for size (reason 20) and store capacity (21)
``top_cov_abort_flags``               allocations not admitted in aborted slots, completion flags 0x31
``top_power_thresh_limits``           power threshold saturating and shifting to zero at extreme exponents
``top_power_thresh_zero``             ``BURST_THRESH`` 0, every PRB-symbol a de-weighted burst
``top_power_hot_antenna_two``         2-layer build, no noise, antenna 3 whitened to 5e4 to 3e5 noise units: no power burst
``top_power_hot_antenna_prod``        the same at production size on 20 PRBs, 5e4 to 1e6 noise units
``top_power_high_snr_prod``           16 orthogonal columns at 46 dB per layer and antenna on PRBs 0 and 1: no power burst
``top_power_burst_46db_prod``         the same with a burst 20 dB over the expected power on one PRB-symbol, counted once
``top_power_irc_residual``            MMSE-IRC beside an interferer 50 dB over the noise, residual power the larger term: no burst
``top_power_full_range``              estimates and samples near full scale at exponent 15, noise code 1: no burst
``top_c_timeouts``                    hung estimate, descriptor and health reads on manager C, then a clean slot
``top_order_refused_reports``         12 refused slots beside 24-report slots and a zero-fill, port order bounds
``top_order_completion_cycle``        short slots cycling past an aborted slot, completion order bound
``top_tp_page_cross``                 transform-precoded chunks split at 4 KB pages in one-beat parts, nine slots
``top_tp_page_cross_slow``            the same from case seed 2, ``wready`` at 30% and ``awready`` at 60%
``top_tp_page_cross_seed31``          the same from case seed 31
``top_irc_zero_residual``             zero residuals, ``K_max`` 12 at -5 dB: LLRs and SINR sums equal MMSE-IRC off, no burst
``top_irc_gamma_zero``                ``gamma`` 0 with ``K_max`` 4 and ``residual_base`` 0, then ``K_max`` 0: no residual read
``top_irc_full_layers``               PRBs with every layer read no residual (``E HITS`` 0), ``K_p`` 3 elsewhere, no burst
``top_irc_small_room``                ``K_max`` above the free room, ``K_p`` 3 and 1 reported
``top_irc_mixed_residuals``           zero residuals on even PRBs, sets without virtual columns counted in the power mean
``top_irc_full_scale``                full-scale residual mantissas at exponent 15 and the largest ``gamma``
``top_irc_masked_antennas``           large residuals on masked, dead and clipping antennas are ignored
``top_irc_residual_error``            SLVERR and a timeout on residual records: fallback counted and flagged, not erased
``top_irc_estimate_error``            an estimate read error with IRC on erases the PRB without fallback
``top_irc_dfts``                      DFT-s-OFDM allocations with IRC on
``top_irc_abort``                     deadline abort with a hung residual read in flight (``E HITS`` 1), next slot exact
``top_irc_back_to_back``              four slots with their own ``K_max`` and ``gamma``
``top_irc_bad_header``                ``K_max`` 13 or an unaligned ``residual_base`` rejects the slot (reason 22)
``top_irc_low_snr``                   -5 dB, rank-2 interference on DMRS and data, no burst (finding I1)
``top_irc_two_layers``                the 2-layer build with IRC on
``top_irc_residual_equals_layer``     residuals equal to layer 12 at 30 dB: no layer dropped, drop count as the model
``top_irc_guard_rerun_prod``          residuals in the span of two layers at 40 dB: the guard reruns, no guard drop
``top_irc_full_load_prod``            16 layers on 273 PRBs with IRC on (``K_p`` 0, no read), ``E CYCLES 190000``
``top_irc_twelve_layers_prod``        12 layers on 273 PRBs, ``K_max`` 4, two updates, ``E CYCLES 190000``
``top_report_wait_small``             eight slots of a first allocation on 1 or 2 PRBs and two single-PRB ones after it,
                                      QPSK to 256QAM, one data symbol, ``awready`` always, ``wready`` 90%, B after 1 to
                                      120 cycles, one doorbell per slot
``top_report_wait_small_seed7``       the same from case seed 7
``top_report_wait_two``               the same in the 2-layer build
``top_report_wait_prod``              the same at production size with first allocations of 1, 30, 45 and 91 PRBs
``top_report_unaligned``              three slots whose allocation 0 has its report address 0x24, 0x04 or 0x3C past a
                                      64-byte boundary: nothing written for it, allocation 1 exact, completion flag 5
``top_report_unaligned_two``          the same in the 2-layer build at 0x10
``top_report_unaligned_prod``         the same at production size at 0x24
``top_abort_malformed_early``         two slots past their deadline at the start, allocation 0 admitted and six
                                      malformed ones (N 0, ``nu`` 0, modulation 6, empty and full bitmap, unaligned LLR
                                      base) in two orders: malformed reports exact with flags 0x4, completion status 1
``top_abort_malformed_mid``           the same slot with its deadline passing after validation, before any report
``top_abort_malformed_mid_rotated``   the same in the second order
``top_abort_malformed_between``       the same with the deadline passing between the malformed reports
``top_soft_reset_ring``               soft resets in the first reads and with LLR bursts in flight, each ended by
                                      ``H SOFT_RESET_RING``, then a hard reset with a write burst half sent
``top_soft_reset_hang``               a soft reset held for 5,000 cycles by two sample reads that never return, with
                                      the read timeout off, ended by a hard reset, then a clean slot
``top_hard_reset_mid_prod``           hard resets of a 16-PRB slot at production size in the first reads and with
                                      21 reads open and a write burst half sent
``top_soft_reset_ring_prod``          ``H SOFT_RESET_RING`` on the same slot with 21 reads open
``top_soft_reset_early_prod``         the same 3,000 cycles earlier, a PRB command waiting through the clear cycle
``top_report_deadline_sweep_0``       deadline from 2 cycles after to 7 cycles before the first burst of the first
                                      report, one cycle apart, ten runs after hard resets, lags -2 to 3 all seen
``top_report_deadline_sweep_2``       the same for the last report of the slot
``top_report_deadline_two_slots``     the same with the deadline on a second slot too, both due in the same cycle
``top_irc_accuracy_prod``             the MMSE-IRC benefit slot on 273 PRBs (``make accuracy-irc-slot``)
``cond_set_stream_mixed_small``       a set with residuals then two erased records, no first-pass restart
``top_ten_slots``                     ten 273-PRB slots with deadlines (``make ten-slots``)
``top_accuracy_prod``                 the base 0 dB BER slot on 273 PRBs (``make accuracy-slot``)
``top_fault_prod``                    the fault scenario on 273 PRBs (``make robustness``)
====================================  ===================================================================================

A slot aborted with PRBs in flight is checked byte by byte between zero and the model
value (``E T``), with its report flags under masks (``E M``). The aborted flag of a
rejected allocation in an aborted slot is not checked, because its report may be written
before the deadline. The block writes 0x3 there. A malformed allocation's report must
have flags 0x4 in every slot (``malformed_report``).

The guard cases put four 4-layer allocations on PRBs 0 and 1, with one estimate value on
every antenna (exponent 0, noise code 0x1c00, ``NOISE_FLOOR`` 1, ``DEAD_THRESH`` 0x100),
which whitens to ``dexp`` 7 and takes the regularization floor (256) in the first pass.

========================  =====  ===========  ======  ==========================================  =================
Test                      I = Q  ``A00``      Passes  Loading of the result pass                  Dropped
========================  =====  ===========  ======  ==========================================  =================
``top_guard_raise_prod``  20311  206,227,997  2       0x100 on layer 0, 0x8200 on layers 1 to 15  1 to 15 (gain 0)
``top_guard_drop_prod``   22354  249,806,208  3       0x81000 on every layer                      layer 15 (0x8000)
========================  =====  ===========  ======  ==========================================  =================

The zero-fill checks of ``cm_formal_zfwait_sva`` assume a port ready one cycle in four
that answers within four cycles. Planted in a copy of the checker, a wait bound of 40
cycles fails ``top_cov_zf_wait`` twice, one of 1 cycle fails it in 10,958 cycles and
``top_abort_partial`` in 497, a push bound of 3 cycles fails ``top_cov_zf_wait_gaps`` 11
times, and a grant bound of 1 cycle fails nothing, because no request waits for a grant.

Deprecoder states of ``cov_tpd_abort``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make tpd-timing`` runs ``tpd_timing`` (``cov_tpd_abort`` without deadlines) and the two
abort cases with the monitor ``cov/tpd_timing.sv``. An input start moves by up to 160
cycles with earlier reads, so after a timing change of the deprecoder the offsets in
``cov/make_cases.py`` are placed again until the deadlines stay put.

====  ========  ===========================================================
Slot  Deadline  State at the deadline (cycles after the slot's input start)
====  ========  ===========================================================
0     2,139     input, early PRBs being stored
1     3,400     input, last PRBs being stored
2     3,550     first pass of the first transform
3     3,592     drain between two passes
4     3,618     after the last pass, before the readout
5     3,900     readout of the first transform
6     4,102     next transform picked, before its first pass
7     4,148     second pass of the second transform
8     5,000     readout of the third transform, an item waiting
9     5,323     chunk head waiting in the readout of the last transform
====  ========  ===========================================================

Accuracy and robustness
-----------------------

``make accuracy`` runs the integer and double models side by side at 16 layers by 64
antennas (``dv/model/cm_accuracy.py``) and fails on a miss, crash, time limit or missing
figure.

* SINR. Each trial draws one PRB's channel (i.i.d. Rayleigh, correlated arrays or
  co-located UEs) at -5 to 30 dB in 5 dB steps. Every layer that is not dropped must be
  within 0.3 dB of double MMSE, on the set's whitened channel and loading and on the
  estimate in memory. ``make accuracy-sinr`` draws 200 channels per kind and SNR, needs
  10 between 27 and 30 dB of condition at each SNR and does not judge those past 30 dB.
* BER. A slot carries all five modulations on 16 layers at -12, -9, -2.5, 3.5 and 9 dB
  against its base SNR, and a zero LLR counts as half an error. A point whose double BER
  exceeds 1e-3 passes when ``|E_int - E_double| + 2 s <= 0.05 E_double`` with at least
  400 errors, ``s`` taking PRBs as independent, and gets up to four slots to decide.
  ``make accuracy-ber`` runs 273-PRB slots at base SNRs of -10, -6, -4, -2, 0, 1, 2 and
  3 dB on Rayleigh channels, and 6 dB higher on correlated arrays.
* ``top_fault_prod`` has antennas 6, 23, 40 and 57 dead, 12 and 45 clipping on 30% of
  samples, and a 20 dB burst on symbol 5 of every fourth PRB, with no health mask. The
  BER rule applies with 10% against the double model given the faults.
* MMSE-IRC. ``make accuracy-irc`` compares the integer model with a double IRC model of
  the same estimator on the same records (``dv/model/cm_irc_accuracy.py``). SINR trials
  draw layers, interference rank, power, ``K_max`` and ``gamma``, 500 per SNR and channel
  kind, and those with a layer Gram condition past 30 dB are reported but not judged. BER
  slots carry 4, 8 or 12 layers with all five modulations in six interference cases at
  base SNRs of 0, 4, 8 and 12 dB (6 dB higher on correlated arrays), under the BER rule
  above with up to eight slots and no power burst allowed.

Results
-------

Every LLR and report byte of the full-size runs equals the integer model, and the power
check caught all 69 bursts of ``make robustness``.

==================================================  ====================================================  ===============================================
Figure (target)                                     Measured                                              Target that measured it
==================================================  ====================================================  ===============================================
SINR gap to 25 dB, 3,640 channels (0.3 dB)          0.035 dB (25 dB, co-located)                          ``make accuracy-sinr``
SINR gap at 30 dB, 521 channels (0.3 dB)            0.072 dB (Rayleigh), no layer at 60.2 dB              ``make accuracy-sinr``
Channels judged, at 27 to 30 dB (10 per SNR)        4,161, and 308 (at least 33 per SNR)                  ``make accuracy-sinr``
BER, Rayleigh, 34 points, 19.2 million bits (5%)    1.32% +-1.65% (pi/2-BPSK at 1.04e-3)                  ``make accuracy-ber``
BER, correlated, 23 points, 17.0 million bits (5%)  0.95% +-1.18% (256QAM at 1.23e-3)                     ``make accuracy-ber``
Accuracy slot, SINR and BER (0.3 dB, 5%)            0.003 dB, 0.36% +-0.88% (QPSK), 178,686 cycles        ``make accuracy-slot``
Fault scenario, 273 PRBs (10%)                      1.62% +-0.87% (64QAM), bursts 3.19% +-1.00% at 0.35   ``make robustness``
Fault scenario, 32 PRBs (10%)                       1.17% +-0.88% (256QAM), bursts 2.84% +-2.57%          ``make test`` (``top_fault_prod_short``)
Ten full-load slots (1,900,000 cycles)              1,750,830 cycles, no abort                            ``make ten-slots``
Three 64-PRB slots (133,627 cycles)                 126,531 cycles, no abort                              ``make test`` (``top_back_to_back_prod_short``)
SINR gap, identical columns (0.3 dB)                0.147 dB, guard not fired                             ``make test`` (``top_identical_columns``)
Guard slots, doorbell to completion                 4,288 and 4,469 cycles                                ``make test`` (``top_guard_*_prod``)
Largest abort progress of 23 aborted slots          10,335 of a bound of 27,932 cycles                    ``make test`` (``top_abort_random``)
Reports begun before their LLR responses            0 of 409                                              ``make test``
Zero-fill waits armed to their end                  441 of 448, 453 of 455                                ``make test`` (``top_cov_zf_wait*``)
MMSE-IRC SINR, 7,376 judged trials (0.3 dB)         0.073 dB (30 dB, Rayleigh, 10 layers, ``K_max`` 12)   ``make accuracy-irc-sinr``
MMSE-IRC BER, 184 points, 75.0 million bits (5%)    1.87% +-1.60% (Rayleigh), 1.18% +-1.52% (correlated)  ``make accuracy-irc-ber``
MMSE-IRC benefit, 25 judged points (5%)             0.52% +-0.32%, IRC below MMSE at all 30 points        ``make accuracy-irc-benefit``
MMSE-IRC slot, SINR and BER (0.3 dB, 5%)            0.007 dB, 0.55% +-0.61%, 178,490 cycles               ``make accuracy-irc-slot``
==================================================  ====================================================  ===============================================

Formal proofs
-------------

``make formal`` proves ordering, exclusive ownership, nothing lost or duplicated, and
progress within a bound at 4 layers by 8 antennas. Every property also runs as a
concurrent assertion in each top-level test. The proofs are listed in
``formal/README.rst``, and what they leave out in the known issues.

Cover points
------------

The cover points are cover properties in ``cov/cm_cover.sv``, bound only in the coverage
build, and ``make coverage`` fails when one is not hit (``cov/README.rst``). The first
three are instantiated once per read manager.

=============================  ============================================================  ============================
Property                       Hit when                                                      Reached by
=============================  ============================================================  ============================
``c_interleaved``              a beat of another ID arrives inside an open read burst        every generated case
``c_out_of_order``             a read burst ends while an older one of another ID is open    every generated case
``c_32_outstanding``           32 read bursts are outstanding on one manager                 every generated case (A, B)
``c_write_split_4k``           a write burst starts on the 4 KB boundary where one ended     ``top_bad_header``
``c_write_error_response``     a B response other than OKAY                                  ``top_write_error``
``c_access_after_hard_reset``  a register request in the first cycle after ``rst_n`` rises   every test
``c_access_after_soft_reset``  a register request in the first cycle after a soft reset      ``top_soft_reset_idle``
``c_hard_reset_in_traffic``    ``rst_n`` falls with a write burst half sent and reads open   ``top_hard_reset_mid``
``c_soft_reset_in_traffic``    a soft reset starts with a write burst half sent, reads open  ``top_soft_reset_mid``
``c_cq_full``                  the completion queue is full (``CQ_WAIT``)                    ``top_cq_full``
``c_cq_wrap``                  an entry is posted at the queue base after an earlier one     ``top_cq_full``
``c_completion_out_of_order``  an entry's ring index is below the previous one (not 0)       ``top_cov_completion_order``
``c_descriptor_timeout``       a descriptor read on manager C times out                      ``top_c_timeouts``
=============================  ============================================================  ============================
