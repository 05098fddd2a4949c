Test plan
=========

We verify Cantaloupe-MIMO at the top level with one SystemVerilog testbench, ``tb_top``,
that surrounds ``cm_top`` with models of the devices it meets: the shared memory with its
three read subordinates and one write subordinate, the front end and channel estimator
(whose output arrives as the memory image of the case), the LDPC-side reader and the host.
Each test is one case file in the format below, either written by hand in
``dv/tests/cases`` or written into the build folder by the case generator in
``dv/model``. Expected values come from the interface specification or from the Python
models, never from the design.

Testbench
---------

* ``tb_top`` takes ``LAYERS``, ``ANTENNAS``, ``PRBS`` and ``ALLOCS`` as parameters and
  refuses a case whose ``P`` record differs. The clock period is 2.5 ns. The host holds
  ``rst_n`` low for the first 16 cycles.
* The cycle count of the testbench starts at zero at time zero. ``F LATE`` cycles and the
  watchdog (``C MAXCYCLES``, default 2,000,000) use it. The block's own cycle counter
  runs about 16 cycles behind, and ``H CYCLE`` prints the exact offset as
  ``MEASURE cycle_counter_offset``, so deadlines in descriptors can be placed.
* Each read subordinate accepts any number of bursts, gives each a latency drawn from
  ``C LAT`` (default 150 to 400 cycles), returns beats of different IDs interleaved and
  out of order, keeps beats of one ID in order, and leaves random gaps in ``rvalid``.
  ``arready`` is high on 75% of cycles. ``F SLVERR``, ``F DECERR`` and ``F HANG`` apply to
  every burst whose byte range covers the address. A hung burst never returns, and its ID
  stays busy until a hard reset.
* The write subordinate raises ``wready`` on ``C WREADY`` percent of cycles (default 90)
  and ``awready`` on ``C AWREADY`` percent (default 70). B responses follow after
  ``C BLAT`` cycles (default 2 to 40), in order per ID. A burst covering an
  ``F WSLVERR`` address gets SLVERR.
* The memory is sparse, so unwritten bytes read as zero. Data of a read beat is taken when
  the beat is presented, so an ``F LATE`` group is seen only by reads that return after it.
* The scoreboard counts every byte written with its strobe set. A byte must be written as
  many times as ``E W`` ranges cover it, which is once unless ranges overlap on purpose
  (a completion queue that wraps). A write outside every range is reported at once. The
  first 60 mismatches are printed with address, expected and seen, and all are counted.
* A hard reset drops every outstanding read and write in the memory model. Both resets
  clear the scoreboard's counts, a hard reset when ``rst_n`` falls and a soft reset when
  ``STATUS.READY`` returns, so ``E W`` describes the run after the last reset. Writes
  outside every range are caught in every run.
* ``cm_axi_sva`` is bound into ``cm_top``. It checks that valid and payload hold until
  ready, that bursts are INCR at full width, aligned on reads and inside one 4 KB page,
  that W beats match ``awlen + 1`` with ``wlast`` on the last, that no W beat precedes its
  address, that AXI4-Lite responses are OKAY and come after their requests, and that no
  valid or ready output is high while ``rst_n`` is low. The checkers of every unit in
  ``dv/sva`` are bound in the same build.
* The reset checks of ``cm_axi_sva`` and of the unit checkers start at the second clock
  edge of the run. A random two-state start can hold the block's synchronized reset
  asserted from time zero, and the simulator then gives its registers no reset edge, so
  they take their reset values only at the first clock edge (seen with start states 3
  and 12). Every later edge in reset is checked, including the first edge of each hard
  reset.
* ``cm_slot_sva`` watches the ports from ``tb_top`` in every top-level test (below,
  Slot checks at the ports). It is instantiated in the testbench rather than bound into
  ``cm_top``, so a random start state of the block never reaches it.
* ``TEST PASSED`` is printed only when the host reached ``H END``, the watchdog did not
  fire, every ``E`` record held and no write burst was left in flight. A failed assertion
  of any bound checker makes the simulator exit nonzero, which fails the test as well.
* ``E M <address> <bytes> <masks>`` compares each byte under its own mask byte, for
  fields of which only some bits are known, such as the flags of a report in an aborted
  slot.
* Each failing ``E B``, ``E M`` or ``E T`` record is also printed with its first 32
  expected and seen bytes. ``+error_limit=N`` raises the number of messages printed.

Host records
~~~~~~~~~~~~

The host runs the ``H`` records in order.

.. list-table::
   :header-rows: 1

   * - Record
     - Action
   * - ``H W``, ``H R``
     - register write, and read checked under the mask; every response must be OKAY
   * - ``H WS <offset> <data> <strobe>``
     - register write with a byte strobe
   * - ``H RW <offset> <data> <expected> <mask>``
     - a write and a read of one offset issued in the same cycle; the read must return
       the old value
   * - ``H WAIT_CQ <count>``
     - waits for ``irq``, then polls ``CQ_TAIL`` every 32 cycles until it reaches the
       count. Each new entry must already be in memory, and ``CQ_HEAD`` is written after
       the entries are taken. ``IRQ_STATUS`` is checked but left set, so the program
       checks the W1C behaviour itself
   * - ``H DELAY <cycles>``
     - waits
   * - ``H SOFT_RESET``
     - writes ``CTRL`` with ``SOFT_RESET`` and the current ``ENABLE``, polls ``STATUS`` and
       ``CTRL`` back to back until ``READY`` is set and ``SOFT_RESET`` is clear, then at
       once reads ``RING_HEAD``, ``RING_TAIL``, ``CQ_HEAD``, ``CQ_TAIL``, ``IRQ_STATUS``,
       ``SLOTS_DONE`` (all zero) and ``CTRL.ENABLE``
   * - ``H HARD_RESET``
     - holds ``rst_n`` low for 16 cycles; in the cycle after it rises a read of ``ID`` and
       a write of ``CQ_HEAD`` are both presented and must complete normally
   * - ``H CYCLE``
     - reads ``CYCLE_LO`` twice, 37 cycles apart, and ``CYCLE_HI`` between them; the
       counter must advance with the testbench cycle count and ``CYCLE_HI`` must read zero
   * - ``H END``
     - ends the program

``H WS``, ``H RW`` and ``H CYCLE`` extend the case format for the hand-written cases.
The same access in the first cycle after ``rst_n`` rises is also made at the start of
every test.

Measured figures
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - ``cycles``
     - from the first ``RING_HEAD`` write since the last reset to the B response of the
       last completion entry taken; compared with ``E CYCLES``
   * - ``sample_rate_a``, ``sample_rate_b``
     - R beats per cycle on managers A and B over the same window
   * - ``write_rate``
     - W beats per cycle over the same window
   * - ``bytes_written``, ``write_error_responses``
     - totals of the run
   * - ``peak_outstanding_a``, ``_b``, ``_c``
     - most read bursts outstanding at once on each manager
   * - ``soft_reset_reads_in_flight``, ``soft_reset_write_beats_sent``
     - reads outstanding and beats already sent of the open write burst when a soft reset
       starts (``hard_reset_`` likewise)

Slot checks at the ports
~~~~~~~~~~~~~~~~~~~~~~~~

``cm_slot_sva`` follows every slot from its descriptor read to its completion entry using
the register port, the descriptor reads of manager C and the write manager alone. A slot
opens when the read of ring entry ``RING_BASE + (i mod RING_SIZE) x 1,024`` is issued,
with ``i`` counted from the last reset. Its allocation table is decoded from the
testbench memory, not from the block, and the allocation classes follow the Validation
section of the interface. The completion entry of a slot is recognized by the ring index
in its bytes 4 and 5, wherever its strobes place it in the beat.

LLR write uniqueness:

* The slot must write the LLR range ``[LLR base, LLR base + L)`` of every allocation
  that is not malformed, and the 128-byte report of every allocation whose report address
  is 64-byte aligned. A refused slot (allocation count above ``ALLOCS``, or an ``F``
  fault on the bytes of its descriptor read) must write none. Where allocations of one
  slot overlap, a byte is expected once per allocation.
* Each byte taken with its strobe set goes to the oldest open slot that expects it and has
  not yet written it. A byte that an open slot expects but none can take is a repeat
  (``llr_once``), and so is a byte of a slot whose completion entry has been written.
* When the last beat of the completion entry is taken, every expected byte of its slot
  must have been written exactly once, and the status must be 2 or 3 exactly when the
  table says refused (``llr_complete``). Every burst that carried a byte of the slot must
  have had its B response before the entry's address was taken
  (``entry_after_responses``).
* A report's first byte must come after every LLR byte of its allocation, because the
  report is written after the allocation's last LLR write has been issued
  (``report_after_llrs``).
* The checker also counts the reports begun while a write into their allocation's LLR
  range still waits for its B response (``MEASURE
  slot_check_reports_before_llr_responses``). The interface does not forbid this, so the
  count is printed, not checked. It is zero for all 409 reports of the small-size
  top-level cases in ``make test``.
* A soft reset abandons the open slots without a check, and a hard reset forgets every
  slot.

Abort progress (``abort_progress``): a slot is aborted when the block's cycle counter
reaches its deadline while it is open, or when it opens with its deadline passed. The
counter is taken from the host's ``CYCLE_LO`` reads where there are any, and otherwise as
the cycles since ``rst_n`` rose; an error of a few cycles does not matter against the
bound. From the abort to the last beat of the slot's completion entry the checker counts
the cycles in which the write port stalls neither an address nor a data beat and the
completion queue has room. The count must stay within

  ``ABORT_SETTLE_CYCLES + R + ABORT_RING_BEATS + ABORT_W_LATENCY +
  ABORT_PRB_CYCLES x min(P, ABORT_RING_BEATS / ABORT_PRB_BEATS) + B +
  ABORT_BEAT_CYCLES x F``

with the checker's parameters and the case's settings below.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Where it comes from
   * - ``R``
     - ``C LAT`` upper limit, plus ``RD_TIMEOUT`` if the case hangs a burst
     - PRBs issued before the abort flow on until their reads end or time out
       (interface, Read errors; architecture, Samples)
   * - ``ABORT_RING_BEATS``
     - 2,560
     - the two 1,280-beat sample rings (architecture, RAMs) hold every issued PRB whose
       samples have not been combined, and the combiner takes one beat a cycle
   * - ``ABORT_W_LATENCY``
     - 640
     - W latency budget (architecture, Budgets)
   * - ``ABORT_PRB_CYCLES``, ``ABORT_PRB_BEATS``
     - 256, 49
     - two W sets per PRB at the 128-cycle interval; the rings hold at most 52 PRBs,
       because a PRB-symbol is 49 items. ``P`` is the number of PRBs that the slot's
       allocations cover
   * - ``B``
     - ``C BLAT`` upper limit
     - the last B response before the completion entry
   * - ``ABORT_BEAT_CYCLES``
     - 6
     - zero-fill gets at least one write beat in four (interface, Order where requests
       meet), and the writer must sustain 32 beats in the 48 cycles of a PRB-symbol
       (architecture, LLR writes), so 1.5 cycles a beat
   * - ``F``
     - per slot
     - ``ceil(L / beat) + 1`` for every allocation with LLRs (a zero-fill context starts
       at a chunk boundary), plus the beats of every report and of the completion entry
   * - ``ABORT_SETTLE_CYCLES``
     - 64
     - the counter compare and the address handshakes of the last bursts

Each aborted slot prints ``MEASURE abort_progress`` with the count, the cycles in all and
the bound, and a ``REPORT`` line with the header, flags and forced-zero count of each of
its reports. The bound assumes what the interface and budgets state; it is checked in
every top-level test whose deadlines fall. Over the 23 aborted slots of the small-size
cases in ``make test``, the largest count is 10,335 cycles against a bound of 27,932
(``top_abort_random``, whose slot waited 51,733 cycles in all behind a write port ready
on 20% of cycles).

Hand-written tests
------------------

These cases use the small parameter set (4 layers, 8 antennas, 6 PRBs, 24 allocations)
and need no channel model, because every expected byte follows from the interface
specification. The descriptor ring is at 0x10000 and the completion queue at 0x20000,
eight entries each unless stated.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Covers
   * - ``top_regs``
     - reset value of every register, ``ID`` and ``PARAM``, RW fields and the bits that
       read as zero, RO registers ignoring writes, W1C on a clear bit, byte strobes
       (including strobe zero), unmapped offsets, a read and a write in one cycle,
       ``CYCLE_LO`` and ``CYCLE_HI``, ring head writes that would overfill ignored
     - Registers, Order where requests meet (register port)
   * - ``top_hard_reset_regs``
     - every register returns to its reset value; access in the first cycle after each
       of two hard resets
     - Resets; L5
   * - ``top_soft_reset_idle``
     - configuration kept, indices, counters and ``IRQ_STATUS`` cleared, after an idle
       block and after a completed slot; the ring restarts at index 0; two soft resets in
       a row; first access after each
     - Resets; L5
   * - ``top_cq_refused``
     - allocation count 25 (status 3), SLVERR on the descriptor read (status 2), an
       empty slot (status 0); nothing written but the three entries
     - Validation, Completion queue, Read errors
   * - ``top_malformed``
     - ten malformed allocations, one per rule; a report each with reason 1 to 5 and the
       slot's health mask, no LLR write, completion flag 5
     - Validation
   * - ``top_bad_header``
     - five slots with invalid headers: update symbols equal (24 allocations) and out of
       order, update count 3 and 0, update symbol 14; every well-formed allocation
       zero-filled exactly once over stale memory, including a range across a 4 KB
       boundary; reports with reason 22, a malformed allocation keeps reason 3; status 4
     - L4
   * - ``top_rejected``
     - a layer listed twice (reason 17, twice), pi/2-BPSK with two layers (18),
       transform precoding with two layers (19); zero-fill for the full count, per-layer
       zero counts, completion flag 4
     - Validation; second review case 5
   * - ``top_cq_full``
     - a two-entry queue with three slots: ``STATUS.CQ_WAIT`` while full, the third entry
       after ``CQ_HEAD`` moves, written over entry 0
     - Order where requests meet (completion queue full)
   * - ``top_conflict_zero_input``
     - a layer taken on an overlapping PRB (reason 16) beside two admitted allocations
       whose samples, estimates and noise variances are all zero; counts exact, no hang
     - Validation; invariant 4 (bad input)
   * - ``top_soft_reset_mid``
     - soft reset during the first reads and again with a zero-fill burst half sent and
       about 20 reads outstanding, then the slot runs clean; every range written exactly
       once after the last reset, nothing outside, rejected range zero
     - L5, Resets
   * - ``top_hard_reset_mid``
     - the same with hard resets, registers programmed again after each
     - L5, Resets
   * - ``top_write_error``
     - SLVERR on one zero-fill burst; the completion entry counts exactly one error and
       sets flag 2
     - Write errors
   * - ``top_late_estimate``
     - arbitrary samples and estimates, half of the estimate records written late with
       ``F LATE``; counts exact, no hang
     - invariant 4 (bad input), estimator model
   * - ``top_stuck_antenna``
     - antenna 3 in the health mask with every sample at 0x7FFF + j0x7FFF and exponent
       15, the others zero, over a well-conditioned estimate; no PRB-symbol flagged by
       the power check. With the antenna left out of the mask and ``CLIP_THRESH`` at
       0xFFFF, all 78 PRB-symbols are flagged, so the case discriminates
     - second review case 2
   * - ``top_noise_extremes``
     - noise variance code 0 on three PRBs (every antenna floored and flagged in the
       report) and 0xFFFF on the other three (every LLR within +-2 of zero); arbitrary
       samples and estimates, exact counts
     - corner case "noise variance of zero or full scale", invariant 4
   * - ``top_abort_bank_reuse``
     - deadline abort of the first of three queued slots with PRBs in flight, the write
       port at 30% and an estimate read failing; the third slot uses other layers and
       addresses; exact counts in all three, reason 32 with the aborted flag set and the
       zero-filled flag clear in the first slot's reports, ``SLOTS_ABORTED`` 1. Deadlines
       from 700 to 6,000 cycles also passed, before the flags were checked
     - L1, B2, second review case 3, corner case "abort while the write port stalls and
       an estimate read fails"

Generated tests
---------------

The generator writes the whole case, memory image, host program and expectations
included.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
     - Covers
   * - ``top_qpsk_one``
     - ``qpsk_one``
     - first QPSK allocation from doorbell to LLRs, report and completion
     - build order step 1
   * - ``top_hdr_fault``
     - ``hdr_fault``
     - invalid headers and every validation class beside admitted allocations
     - L4, Validation
   * - ``top_rd_errors``
     - ``rd_errors``
     - SLVERR on samples, exponents and estimates, a hung sample burst with
       ``RD_TIMEOUT`` lowered; erased PRBs zero, exact LLR counts
     - Read errors, invariant 1
   * - ``top_mu_mix``
     - ``mu_mix``
     - MU-MIMO mix of all modulations, half-slot bitmaps, two updates at symbols 1 and 2
       and at 2 and 11
     - O2, B4
   * - ``top_exp_spread``
     - ``exp_spread``
     - PRB gains spread over many exponent steps, 16QAM and above and DFT-s-OFDM
     - O1
   * - ``top_abort``
     - ``abort``
     - deadline abort with the write port at 50% and an estimate read failing, then a
       normal slot; every byte written exactly once, zero-filled flag clear in the
       aborted slot's reports
     - L1, B2, corner case "abort while the write port stalls"
   * - ``top_back_to_back``
     - ``back_to_back``
     - ten slots rung at once, random allocations, one and two updates
     - Targets (ten slots)
   * - ``top_fault_scenario``
     - ``fault_scenario``
     - dead, junk and clipping antennas, a 20 dB burst on every fourth PRB
     - Robustness target, O4
   * - ``top_corners``
     - ``corners``
     - the corner cases of the requirements at the small size
     - Corner cases, O3, L2
   * - ``top_full_load``
     - ``full_load_prod``
     - production size, 16 layers on 273 PRBs, ``E CYCLES 190000``
     - Throughput target, B1, B3
   * - ``top_identical_columns``
     - ``identical_columns``
     - two layers with identical columns at 30 dB beside two clean layers, exact LLRs and
       reports; generation fails if a SINR misses the double model by 0.3 dB or more, or
       if an LLR is confident where the double model erases; largest SINR gap 0.147 dB;
       the guard did not fire
     - O3, L2
   * - ``top_few_antennas``
     - ``few_antennas``
     - three health-masked and two dead antennas leave three live antennas for four layers
       on every PRB and none on PRB 4; exact LLRs, dead-antenna and health fields
     - corner case "fewer live antennas than layers", L2
   * - ``top_burst_high_snr``
     - ``burst_high_snr``
     - production size, 8 PRBs, 16 layers of 256QAM at 30 dB, a 20 dB burst on symbol 5
       of PRBs 0 and 4; exact LLRs and reports; both bursts found by the distance check
       alone
     - second review case 4 (R4), O4
   * - ``top_back_to_back_prod_short``
     - ``back_to_back_prod_short``
     - three production slots of 64 PRBs and 16 layers rung at once, deadlines one scaled
       slot period apart, exact LLRs, no abort; 126,445 cycles for the three slots, limit
       133,627
     - Targets (back-to-back slots)
   * - ``top_exact_resets``
     - ``exact_resets``
     - a soft and then a hard reset while the writes of a 256QAM slot are under way, then
       one clean run checked byte for byte
     - L5, Resets
   * - ``top_abort_exact``
     - ``abort_exact``
     - three slots rung at once, the second with a deadline already passed; exact LLRs of
       the first and third, the second all zero with reason 32 and the aborted flag alone
       in its reports
     - L1, B2, second review case 3
   * - ``top_abort_partial``
     - ``abort_partial``
     - deadline while a 256QAM slot is writing, then a normal slot; every LLR byte of the
       aborted slot between zero and the model's value, reason 32 with the aborted flag
       set and the zero-filled flag clear, exact second slot; about 44,000 of the 59,904
       aborted-slot bytes carried model values
     - L1, B2, Deadline
   * - ``top_fault_prod_short``
     - ``fault_prod_short``
     - the fault scenario of the requirements at production size on 32 PRBs (below);
       exact LLRs, reports and counts
     - Robustness target
   * - ``top_tp_two_allocs``
     - ``tp_two_allocs``
     - two transform-precoded allocations at the small size, store writes arriving while a
       transform runs, exact LLRs and reports
     - DFT-s-OFDM path, store ownership
   * - ``top_dfts_long_prod``
     - ``dfts_long_prod``
     - production size, a 270-PRB 16QAM transform-precoded allocation beside 16-layer
       MU-MIMO on all 273 PRBs, exact LLRs and reports, completion within 190,000 cycles
       of the doorbell
     - Targets (full-load slot, DFT-s-OFDM tail), corner case "270 PRBs"
   * - ``top_dfts_sizes_prod``
     - ``dfts_sizes_prod``
     - production size, a 1-PRB pi/2-BPSK and a 270-PRB 16QAM transform-precoded
       allocation beside 16-layer MU-MIMO, exact LLRs, reports and completion
     - corner case "1 and 270 PRBs"
   * - ``top_tp_read_error``
     - ``tp_read_error``
     - SLVERR on one PRB of a 2-PRB transform-precoded 16QAM allocation and a 30 dB burst
       on another symbol; erased PRB entered as zeros, de-weighted chunk, report counts
     - L3
   * - ``top_dfts_colocated``
     - ``dfts_colocated``
     - production size, a transform-precoded layer beside a co-located UE with identical
       equal-gain columns at 40 dB, so the pivot guard raises the loading; chunk SINR
       within 0.3 dB of the double model, exact LLRs
     - second review case 1 (R1)

The following generated cases check the allocation count against ``ALLOCS``, the
report counts of transform-precoded allocations and SINR above 48.2 dB.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
     - Covers
   * - ``top_allocs_fill``
     - ``allocs_fill``
     - ``ALLOCS`` = 4: ``PARAM0`` and ``PARAM1``, a slot of four allocations (one of them
       transform-precoded) and then an ordinary slot, exact LLRs, reports and completion
       entries. Each ring entry has SLVERR on its first byte past ``64 + ALLOCS x 32``, so a
       longer descriptor read refuses the slot with status 2
     - Descriptor ring, Validation
   * - ``top_allocs_exceed``
     - ``allocs_exceed``
     - ``ALLOCS`` = 4: allocation counts 5 and 36 (whose low five bits are 4) refused with
       status 3 and nothing written but the completion entry, each followed by an ordinary
       slot; the same guard on the descriptor read
     - Validation, Completion queue
   * - ``top_tp_power_count``
     - ``tp_power_count``
     - a 25 dB burst on symbol 5 of three of the four PRBs of a transform-precoded 16QAM
       allocation; power-check count 3 from one de-weighted chunk, exact LLRs and reports
     - Report (power-check count)
   * - ``top_tp_abort_counts``
     - ``tp_abort_counts``
     - three slots as in ``abort_exact``, with two transform-precoded allocations in the
       aborted slot; their power-check, erased and distance counts zero, flags word 0x1
       (the aborted flag alone), exact LLRs and reports in the other two slots
     - L1, Report
   * - ``top_sinr_limit_prod``
     - ``sinr_limit_prod``
     - production size: one layer alone on two PRBs at 30 dB over 64 antennas, a
       transform-precoded layer likewise, and 16 layers on two more PRBs; mean SINR and
       chunk SINR above 48.2 dB and within 0.3 dB of the double model, exact LLRs and
       reports
     - SINR format

The following generated cases take the Cholesky pivot guard through both reruns at
production size. Each has four 4-layer allocations (QPSK, 16QAM, 64QAM and 256QAM) on
PRBs 0 and 1, so 16 layers share each PRB. Every layer's estimate is the same value on
every antenna at exponent 0, the noise code is 0x1c00 on every antenna, ``NOISE_FLOOR``
is 1, ``DEAD_THRESH`` is 0x100 and no antenna is in the health mask. The estimate
whitens to ``dexp`` 7 on every layer and the first pass uses the regularization floor
(256) as its loading.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Estimate (I = Q)
     - ``A00``
     - Passes
     - Loading of the result pass
     - Dropped layers
   * - ``top_guard_raise_prod``
     - ``guard_raise_prod``
     - 20311
     - 206,227,997
     - 2
     - 0x100 on layer 0, 0x8200 on layers 1 to 15
     - none
   * - ``top_guard_drop_prod``
     - ``guard_drop_prod``
     - 22354
     - 249,806,208
     - 3
     - 0x81000 on every layer
     - layer 15 (mask 0x8000)

Both cases check every LLR, report and completion byte against the integer model. In
``top_guard_drop_prod`` this covers the dropped-layer flag of the 256QAM allocation's
report, its forced-zero count of 2,496 for layer 15 (12 subcarriers, 8 bits, 13 symbols
and 2 PRBs), the zero LLRs of that layer and the dropped flag of the completion entry. Both
start from a random two-state state of ``cm_top``. The slots took 4,288 cycles
(``top_guard_raise_prod``) and 4,469 cycles (``top_guard_drop_prod``) from doorbell to
completion.

The following generated cases stress the paths that the other cases touch least. Both
checkers of ``cm_slot_sva`` run in them as in every top-level case.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
     - Covers
   * - ``top_abort_random``
     - ``abort_random``
     - five slots rung at once with ``wready`` on 20% of cycles; three of them, two
       adjacent, get deadlines drawn at random from 1 to half the cycles their own beats
       need at that rate, so each is aborted for certain, before it starts or with PRBs in
       flight; one aborted slot holds ``ALLOCS`` single-PRB allocations. Aborted slots:
       every LLR byte between zero and the model's value, report header, a reason code
       between 0 and 32 (the interface allows 0 or 32), the zero-filled flag clear and
       the count; the other two slots exact; ``SLOTS_ABORTED`` 3
     - L1, B2, Deadline, corner case "abort while the write port stalls"
   * - ``top_abort_random_hang``
     - ``abort_random_hang``
     - ``abort_random`` with ``RD_TIMEOUT`` at 0x800 and a sample burst that never returns
       in the first aborted slot (PRB 0, symbol 0) and in the last exact slot (PRB 4,
       symbol 5), whose PRB 4 is then erased; the same checks, with PRB 4 of that slot
       zero and counted
     - L1, Read errors, corner case "abort while ... an estimate read fails"
   * - ``top_allocs_limit``
     - ``allocs_limit``
     - two slots of ``ALLOCS`` allocations of one layer on one PRB each, every fifth
       transform-precoded, the first with one or two data symbols per allocation and
       updates at symbols 1 and 2; ``wready`` and ``awready`` always high and B responses
       within a cycle, so an allocation's last B response comes as early as the port
       allows; exact LLRs, reports and completion entries
     - Allocation tables, Report (sums before the last B response)
   * - ``top_regs_during_slot``
     - ``regs_during_slot``
     - while the first slot runs: writes to every read-only register, a doorbell past the
       ring size (ignored), thresholds rewritten with their own values, ``IRQ_ENABLE``
       toggled, ``ENABLE`` cleared with two more doorbells and ``RING_BASE`` moved; no
       descriptor taken while ``ENABLE`` is clear, ``IRQ_STATUS`` cleared by W1C, the two
       later slots read from the moved ring (the old ring's entries point outside every
       range); all three slots exact
     - Registers, Order where requests meet (doorbells)
   * - ``top_reset_zero_fill``
     - ``reset_zero_fill``
     - with ``wready`` on 20% of cycles, a slot aborted at its start is zero-filling while
       the next slot runs, and ``STATUS`` shows BUSY and ZFILL; then a soft reset. The
       same again on a second ring, then a hard reset. Both runs write inside the ranges of
       the clean slot that follows, which is checked byte for byte
     - L5, Resets, B2
   * - ``top_abort_cq_full``
     - ``abort_cq_full``
     - four slots into a two-entry completion queue that the host leaves full for 60,000
       cycles; the second slot is aborted at its start and its zero-fill, with ``wready``
       on 30% of cycles, outlasts the two small slots after it, so its entry waits with
       ``CQ_WAIT`` behind theirs; ``CQ_TAIL`` 2 while full, each queue position written
       twice, exact LLRs of the other slots, zero LLRs, reason 32 and the aborted flag
       alone in the aborted one
     - Order where requests meet (completion queue full), L1

The following cases run three of the above from other random start states of
``cm_top``, which also change the simulator's seed and so the memory model's latencies.
``dv/run_tests.py --seed N`` does the same for any selection of tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Start state
   * - ``top_regs_seed12``
     - ``regs.txt``
     - 12
   * - ``top_abort_random_seed3``
     - ``abort_random``
     - 3
   * - ``top_allocs_limit_seed12``
     - ``allocs_limit``
     - 12

The following generated cases run the reduced build at 2 layers, 8 antennas, 6 PRBs and
4 allocations (``LAYERS`` may be any even number). They read ``PARAM0`` and ``PARAM1`` and
check every LLR, report and completion byte against the integer model.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
     - Covers
   * - ``top_two_layers_qpsk``
     - ``two_layers_qpsk``
     - QPSK at 6 dB: both layers in reversed list order on PRBs 0 to 2, layer 0 alone on
       PRBs 3 to 5
     - Parameters, build order step 1
   * - ``top_two_layers_mixed``
     - ``two_layers_mixed``
     - two slots. The first fills ``ALLOCS`` with a two-layer 16QAM allocation, 256QAM and
       64QAM single layers sharing PRBs 2 and 3, and a transform-precoded pi/2-BPSK
       allocation on every second symbol, over two channel updates. The second has a
       two-layer 64QAM allocation and a CP-OFDM pi/2-BPSK layer beside a QPSK layer on
       odd symbols
     - Parameters, Validation, DFT-s-OFDM path

Whether a test passes is kept in ``dv/tests.list`` (``must`` or ``xfail``), and every
``xfail`` test is in :doc:`known_issues` with its reason.

Corner-case scenarios
~~~~~~~~~~~~~~~~~~~~~

These scenarios are written and use the generator's usual host program unless stated.
Where a scenario compares the integer model with the double model, the generator runs
the comparison and refuses to write the case if the bound is missed, so the test fails
instead of passing on weaker expectations.

* ``identical_columns``. The double model is given the integer set's whitened channel
  and the loading that the pivot guard applied. Every layer that is not dropped must be
  within 0.3 dB of it on every W set. An LLR byte whose double-model value is at most 4
  (one natural-log unit) must not exceed 32 in magnitude. Every pivot of a loaded Gram
  matrix is at least its loading, so identical columns at 30 dB do not trip the guard.
  The drop flags are checked as the model gives them.
* ``few_antennas``. The generator checks that the live antenna count of every PRB is
  below the layer count and that PRB 4 has none.
* ``guard_raise_prod`` and ``guard_drop_prod``. The generator checks that the estimate
  record holds the stated mantissa, exponent and noise code, and runs the integer W path
  on every PRB. Generation fails unless each W set has ``dexp`` 7 on every layer, the
  stated ``A00``, the first-pass loading 256, and the pass count, final loading and drop
  mask of the table above. It also requires that the report statistics flag exactly the
  dropped layers, that every LLR of a dropped layer is zero and counted as forced zero,
  that no other layer has a forced zero, and that the live layers beside a dropped one
  carry some nonzero LLR.
* In ``guard_raise_prod`` the raised loading leaves layers 1 to 15 with a gain and SINR
  code of 0, so their LLRs are zero by the model and only layer 0 carries nonzero LLRs.
  The raised loading is seen at the ports through those SINR and gain fields of the
  reports.
* ``burst_high_snr``. The generator takes the power and distance decisions of every
  PRB-symbol with the integer model's steps. Each burst must be flagged, every live layer
  of it de-weighted, and no clean PRB-symbol flagged.
* ``back_to_back_prod``. Slot ``k`` has the deadline ``1000 + (k + 1) P`` with
  ``P = 200,000 N / 273`` for ``N`` PRBs a slot, and ``E CYCLES`` is
  ``190,000 N / 273`` per slot. The short form has three slots of 64 PRBs and runs in
  about a minute and a half. The full form, ten slots of 273 PRBs, is ``top_ten_slots``
  in ``make ten-slots`` (below).
* ``exact_resets``. The host rings, waits 4,000 cycles, soft-resets, rings again, waits
  4,000 cycles, hard-resets, programs every register and rings a third time. The
  expectations are those of one clean run.
* ``abort_exact``. The second slot has the deadline 1, so it is aborted as soon as it
  starts and no PRB of it is issued. Its reports are checked whole, and the flags word
  must be 0x1, the aborted flag alone, because the zero-filled flag marks only
  allocations zero-filled at validation (interface, Report). The completion entries are
  checked for count only, because the early abort makes their order free.
* ``abort_partial``. The deadline is the absolute cycle 6,000, while the first slot's
  LLR writes are under way. The case format has no record for "this value or zero", so
  each byte of the aborted slot is checked with ``E T`` against half its model value with
  half its magnitude as tolerance, which admits zero, the value and the bytes between.
* Aborts with PRBs in flight (``abort``, ``abort_partial``, ``abort_random`` and
  ``cov_tpd_abort``). The erased, noise-floor, burst and dropped flags of an aborted
  allocation depend on which PRBs reached the writer, so the flags are checked with
  ``E M``: aborted set and zero-filled clear where the reason code is known to be 32,
  and zero-filled clear where a report may have been written before the deadline with
  reason 0.

Cases from the coverage generator
---------------------------------

``cov/make_cases.py`` writes the ``cov_*`` cases into ``dv/tests/cases`` from the case
generator and the integer model, and they are committed with it. They run in ``make
test`` as ``top_cov_*`` and in ``make coverage``. The following were added to reach
checks and states that the other cases leave out.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Covers
   * - ``top_cov_zf_wait``
     - two slots whose deadlines have passed when they start zero-fill behind the chunks
       and reports of the slots ahead of them (one with 24 allocations), with both ready
       signals always high and B responses within a cycle, so the zero-fill checks of
       ``cm_formal_zfwait_sva`` stay armed; exact LLRs and reports of the running slots,
       zero LLRs, reason 32 and the aborted flag alone in the aborted ones
     - Order where requests meet (write port), B2, ``zf_grant``
   * - ``top_cov_zf_wait_gaps``
     - the same with both ready signals at 90%, so the W FIFO fills and the push check is
       armed as well
     - the same
   * - ``top_cov_tpd_head_abort``
     - a deadline while a chunk head of the deprecoder's readout waits behind a write port
       ready one cycle in ten, then a clean slot; every LLR of the aborted slot its model
       value or zero, the clean slot exact
     - L1, DFT-s-OFDM path
   * - ``top_cov_tp_limits``
     - at 69 PRBs, a 7-PRB transform-precoded allocation rejected for its size (reason
       20), four 64-PRB and three 5-PRB ones admitted (271 PRBs), and a last 5-PRB one
       rejected for the store capacity (reason 21); every LLR and report exact
     - Validation
   * - ``top_cov_abort_flags``
     - rejected (reasons 16 to 19), header-zero-filled (22) and malformed allocations in
       three aborted slots, one with PRBs in flight; reason, zero-filled and malformed
       flags and counts of their reports, zero LLRs, status 1 and completion flags 0x31
       in every entry. The aborted flag of these reports is not checked (below)
     - Report, L1

Zero-fill checks at the write port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks of ``cm_formal_zfwait_sva`` assume a port that is ready at least one cycle
in four and answers within four cycles, and each is disarmed for the rest of a wait in
which the port does not. In ``top_cov_zf_wait`` 441 of 448 zero-fill waits stay armed to
their end, the longest 41 cycles, and in ``top_cov_zf_wait_gaps`` 453 of 455, the
longest 49 cycles, with push waits of up to 3 cycles. We planted limits in a copy of the
checker, never in the product, and ran both cases against it:

.. list-table::
   :header-rows: 1

   * - Limit planted in the copy
     - Result
   * - zero-fill wait (``a_zf_wait_bound``) at 40 cycles
     - ``top_cov_zf_wait`` fails twice
   * - zero-fill wait at 1 cycle
     - ``top_cov_zf_wait`` fails in 10,958 cycles, and ``top_abort_partial`` in 497
   * - push wait (``a_zf_push_gap``) at 3 cycles
     - ``top_cov_zf_wait_gaps`` fails 11 times, ``top_cov_zf_wait`` passes
   * - grant wait (``a_zf_grant_gap``) at 1 cycle
     - both pass

The grant check counts cycles in which a source requests, nothing is pushed and no
grant is made. No such cycle occurred in either case, in ``top_abort_partial`` or with
both ready signals at 75%, armed or not, so the grant bound holds with a wait of zero and
no limit planted at the ports can make it fail.

Deprecoder states of ``cov_tpd_abort``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make tpd-timing`` runs ``tpd_timing`` (the slots of ``cov_tpd_abort`` without
deadlines), ``cov_tpd_abort`` and ``cov_tpd_head_abort`` with a monitor bound into
``cm_tpd`` (``cov/tpd_timing.sv``) and prints, per slot, the passes, readouts and head
waits counted from the start of its input, and the state at every deadline. The
deprecoder's steps follow the start of the input by the same number of cycles in every
slot, but the start moves by up to 160 cycles with the reads of the slots before, so the
deadlines of ``cov_tpd_abort`` are taken from the starts in its own run. When the
deprecoder's timing changes, the offsets in ``cov/make_cases.py`` are placed again from
the ``tpd_timing`` output and the starts from the ``cov_tpd_abort`` output, until the
deadlines stay put. In the simulator of ``make test`` the ten deadlines land as follows.

.. list-table::
   :header-rows: 1

   * - Slot
     - Deadline after the input start (cycles)
     - State
   * - 0
     - 2,139
     - input, early PRBs being stored
   * - 1
     - 3,889
     - input, last PRBs being stored
   * - 2
     - 4,053
     - first pass of the first transform
   * - 3
     - 4,095
     - drain between two passes
   * - 4
     - 4,120
     - after the last pass, before the readout
   * - 5
     - 4,439
     - readout of the first transform
   * - 6
     - 4,730
     - next transform picked, before its first pass
   * - 7
     - 4,784
     - second pass of the second transform
   * - 8
     - 5,639
     - readout of the third transform, a chunk head about to wait
   * - 9
     - 6,424
     - chunk head waiting in the readout of the last transform

Aborted allocations that were not admitted
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface does not say whether the report of a rejected allocation, or of one of a
slot with an invalid header, has the aborted flag when its slot is aborted.
``top_cov_abort_flags`` leaves that bit unchecked and the slot checker prints every
flags word. The block writes 0x3 (aborted and zero-filled) for every rejected and
header-zero-filled allocation, in the slot aborted with PRBs in flight as in the two
aborted when they start, and 0x4 (malformed alone) for every malformed allocation.

Accuracy and robustness at full size
------------------------------------

The accuracy targets are measured at 16 layers by 64 antennas by the harness in
``dv/model/cm_accuracy.py``, which runs the integer and the double model side by side on
the same inputs. The regression runs a short form of each sweep, and ``make accuracy``
runs the long form outside CI. ``make robustness`` and ``make ten-slots`` run full-size
top-level cases listed in ``dv/signoff.list``. Every one of these targets prints its
figures as ``MEASURE`` lines and fails on a miss, a crash, a wall-clock limit or a missing
figure. ``make -k accuracy`` runs all three parts even when one misses.

SINR sweep
~~~~~~~~~~

* Each trial draws the channel of one PRB at an input SNR from -5 to 30 dB in 5 dB
  steps, with the noise variance of each antenna spread by up to a factor of two, writes
  it as an estimate record and runs the integer W path on it.
* The channel kinds are i.i.d. Rayleigh, Kronecker-correlated arrays with ``rho_rx``
  drawn from 0.5 to 0.95 and ``rho_tx`` from 0.3 to 0.95, and co-located UEs whose first
  two columns differ by a closeness drawn on a log scale from 0.025 to 1. The last two
  spread the Gram condition number of the whitened channel from about 10 dB to past
  30 dB.
* Every layer that is not dropped is compared in dB with double MMSE on the set's own
  whitened channel and applied loading, as the solve numerics define it, and with double
  MMSE on the estimate as written to memory with unit loading. Both gaps must stay below
  0.3 dB. A SINR at the 32-bit ceiling and a dropped layer are misses.
* Channels whose condition number is past 30 dB are counted and their largest gap is
  printed, but they are not judged.
* ``make accuracy-sinr`` draws 200 channels per kind and SNR and requires at least 10
  channels between 27 and 30 dB at every SNR. ``model_accuracy_prod`` draws 6 per kind
  at each SNR from -5 to 25 dB, and ``model_sinr_30db_prod`` the same at 30 dB.

BER sweep
~~~~~~~~~

* A BER slot carries 16 layers on every PRB: six single-layer pi/2-BPSK allocations, a
  QPSK allocation of four layers, and 16QAM, 64QAM and 256QAM allocations of two layers
  each. The groups are received at -12, -9, -2.5, 3.5 and 9 dB against the base SNR, so
  all five modulations sit near the same BER in one slot.
* Both models run the whole slot from the same memory image, and the BER is taken from
  the LLR signs, with a zero LLR counted as half an error.
* A point (base SNR and modulation) is judged when the double model's BER exceeds 1e-3.
  It passes when ``|E_int - E_double| + 2 s <= 0.05 E_double`` with at least 400 errors
  in ``E_double``. Here ``s`` bounds the standard deviation of the relative difference.
  It is the root of the sum over PRBs of the squared difference of the two error counts
  in the PRB, with the Poisson spread of ``E_double`` added. The bits of a PRB share one
  W, so PRBs and not bits are taken as independent. Because the
  two models see the same bits and noise, the bound is resolved with far fewer errors
  than two independent counts would need.
* A judged point that is neither passed nor failed at that confidence gets another slot,
  up to four, and is a miss if it is still open.
* ``make accuracy-ber`` runs 273-PRB slots at base SNRs of -10, -6, -4, -2, 0, 1, 2 and
  3 dB on i.i.d. Rayleigh channels, and at the same bases raised by 6 dB on correlated
  arrays (``rho_rx`` 0.7, ``rho_tx`` 0.5), which need about 4 dB more for the same BER.
* ``model_accuracy_prod`` runs 16-PRB slots at -4 dB, where every modulation is judged.
  It also checks that the rule fails a planted 10% excess of integer errors and that a
  SINR read with the wrong fraction width misses the SINR bound.

Full-size top-level cases
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``top_accuracy_prod`` (``make accuracy-slot``) is the base 0 dB slot of the BER sweep
  on 273 PRBs. Generation fails unless every W set is within 0.3 dB of double MMSE and
  every modulation meets the BER rule above. The testbench then checks every LLR and
  report byte, so the BER of the block's LLRs is the integer model's.
* ``top_fault_prod`` (``make robustness``) is the fault scenario of the requirements on
  273 PRBs. Antennas 6, 23, 40 and 57 are dead (zero estimate, noise only), antennas 12
  and 45 clip on 30% of their sample components, and symbol 5 of every fourth PRB carries
  a burst 20 dB over the noise. No antenna is in the health mask, so the block must find
  every fault itself. Four allocations of four layers carry QPSK, 16QAM, 64QAM and
  256QAM with the BER slot's power offsets at base 0 dB.
* Generation of the fault case fails unless the integer model flags exactly the clipping
  and dead antennas on every PRB, flags every burst PRB-symbol and no other, de-weights
  every live layer of each burst, and counts in each allocation's report every burst that
  the power check caught. The double model is given the faulty antennas and the burst
  power. The BER of each allocation, and that of the burst PRB-symbols pooled, must meet
  the rule above with 10% in place of 5%.
* ``top_fault_prod_short`` runs the same checks on 32 PRBs at base -3 dB in the
  regression.
* ``top_ten_slots`` (``make ten-slots``) is ``back_to_back_prod`` with ten slots of 273
  PRBs. A missed deadline aborts its slot, which fails the LLR, report and
  ``SLOTS_ABORTED`` checks, and ``E CYCLES`` is 1,900,000.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Target that measured it
   * - Largest per-layer SINR gap to double MMSE, -5 to 25 dB, condition up to 30 dB
     - 0.3 dB
     - 0.035 dB (25 dB, co-located), both comparisons, 3,640 channels
     - ``make accuracy-sinr``
   * - The same at 30 dB
     - 0.3 dB
     - 0.072 dB (i.i.d. Rayleigh), 521 channels, no layer at the SINR ceiling of 60.2 dB
     - ``make accuracy-sinr``
   * - Channels judged, and those between 27 and 30 dB
     - 10 per SNR near 30 dB (sweep rule)
     - 4,161, and 308 (at least 33 per SNR)
     - ``make accuracy-sinr``
   * - Largest relative BER difference to double max-log where BER > 1e-3, five
       modulations, i.i.d. Rayleigh, 34 judged points, 19.2 million bits
     - 5%
     - 1.32% +-1.65% (pi/2-BPSK at a BER of 1.04e-3)
     - ``make accuracy-ber``
   * - The same on correlated arrays, 23 judged points, 17.0 million bits
     - 5%
     - 0.95% +-1.18% (256QAM at a BER of 1.23e-3)
     - ``make accuracy-ber``
   * - Full-size accuracy slot: largest SINR gap over 273 W sets, largest BER difference
     - 0.3 dB, 5%
     - 0.003 dB, 0.36% +-0.88% (QPSK at a BER of 6.6e-3); every LLR and report byte
       of the block equal to the integer model, 178,536 cycles
     - ``make accuracy-slot``
   * - Fault scenario, 273 PRBs: largest allocation BER difference, burst PRB-symbols
     - 10%
     - 1.62% +-0.87% (64QAM), 3.19% +-1.00% at a BER of 0.35; 69 bursts, all caught
       by the power check; every LLR and report byte equal to the integer model
     - ``make robustness``
   * - Fault scenario, 32 PRBs: the same
     - 10%
     - 1.17% +-0.88% (256QAM), 2.84% +-2.57%
     - ``make test`` (``top_fault_prod_short``)
   * - Ten back-to-back full-load slots, doorbell to last completion
     - 1,900,000 cycles, no abort
     - 1,750,744 cycles, no abort
     - ``make ten-slots``

Formal proofs
-------------

``make formal`` runs the proofs at 4 layers by 8 antennas, and each property also runs as
a concurrent assertion in every top-level test. ``formal/README.rst`` gives each proof's
assumptions, engine, depth and run time, and what it leaves out.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Proofs
     - Concurrent assertions
   * - Ordering: the combiner reads only committed W sets, and the solver writes only the
       free set
     - ``comb_commit``, ``solve_commit``
     - ``cm_formal_comb_sva``, ``cm_formal_solve_sva``
   * - Exclusive ownership of the table banks and the H~ buffer entries, from allocation
       through the Gram array and the solver to the free
     - ``ctl_own``, ``hbuf_own``, ``gram_own``, ``chol_frame``, ``chol_order``,
       ``solve_frame``, ``solve_retire``, ``solve_own``
     - the control checker, ``cm_formal_hbuf_sva``, ``cm_formal_gram_sva``,
       ``a_kind_order``, ``cm_formal_chol_order_sva``, ``cm_formal_solve_retire_sva``,
       ``cm_formal_solve_hbuf_sva``
   * - Nothing lost or duplicated: each chunk issued once at base + (j N + n) x chunk,
       its bytes strobed exactly, and each unwritten LLR byte of an allocation
       zero-filled exactly once and inside the allocation
     - ``wr_chunk``, ``wr_burst``, ``zf_addr`` (``wr_chunk_addr`` undecided)
     - ``cm_formal_chunk_sva``, ``cm_formal_chunk_addr_sva``, ``cm_formal_burst_sva``,
       ``cm_formal_zfaddr_sva``
   * - Progress within a bound, with the write port ready one cycle in four: abort within
       three cycles of the deadline, no command of an aborted bank, release after the
       writer's acknowledgement, a zero-fill burst granted within 2,560 cycles and
       pushed within 192, at most 5 S cycles of the zero-fill unit's own per
       allocation, at most 47 of the report writer's own per report and 25 waiting for
       its sums, a report burst passed by no chunk burst, the abort mapped in the writer
       and acknowledged in the next cycle, a response at least once in 33 cycles while a
       pushed burst waits, ``wr_done`` offered within 26 cycles of a finished aborted
       slot, 14 cycles of the completion queue's own to the entry's request, and a
       completion entry granted within 896 cycles
     - ``ctl_deadline``, ``ctl_abort``, ``ctl_release``, ``zf_mark``, ``zf_push``,
       ``zf_grant``, ``zf_share``, ``zf_steps``, ``rpt_steps``, ``sum_grant``,
       ``rpt_share``, ``abort_chain``, ``abort_ack``, ``b_drain``, ``done_wait``,
       ``cqe_entry``, ``cqe_share``
     - ``cm_formal_deadline_sva``, the control checker, ``cm_formal_ctl_sva``,
       ``cm_formal_alloc_sva``, ``cm_formal_zfwait_sva``, ``a_zf_share``,
       ``cm_formal_zfaddr_sva``, ``cm_formal_rpt_sva``, ``cm_formal_sum_sva``,
       ``cm_formal_rpt_share_sva``, ``cm_formal_ctx_sva``, ``cm_formal_bresp_sva``,
       ``cm_formal_cq_sva``, ``cm_formal_cqe_sva``

The bound from a deadline to the completion entry is composed from these proofs in the
formal proofs' notes. Three of its quantities are not bounded by a proof: the completion
entries of other slots that pass a report burst, the chunk bursts that a slot issued
before its abort and that still wait for the write port after its zero-fill, and the
other slots' completions that the writer's fixed priority lets go first while slots keep
starting. Staging once per PRB and symbol and the DFT-s-OFDM chunk addresses are proved
(``ctl_order``, ``wr_stage``, ``wr_tp_addr``), but the path from a PRB command to the
staging buffer is not. The LDPC-side reader checks every LLR byte of every allocation in
every top-level test.

Cover points
------------

The cover points are cover properties in ``cov/cm_cover.sv``, bound in the coverage
build only, and ``make coverage`` fails when one is not hit (``cov/README.rst``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is hit
   * - Read beats of two IDs interleaved, completion out of order
     - every generated test (memory model)
   * - 32 bursts outstanding on one read manager
     - every generated test (``peak_outstanding_a`` and ``_b`` reach 32)
   * - Write burst crossing a 4 KB boundary split by the block
     - ``top_bad_header``
   * - Write response other than OKAY
     - ``top_write_error``
   * - Completion queue full and wrap
     - ``top_cq_full``
   * - Completions out of slot order
     - ``top_cov_completion_order`` (a refused slot completes before the zero-filling slot
       ahead of it)
   * - Access in the first cycle after each reset
     - every test, ``top_hard_reset_regs``, ``top_soft_reset_idle``
   * - Reset with a write burst half sent and reads outstanding
     - ``top_soft_reset_mid``, ``top_hard_reset_mid`` (11 beats sent, 21 and 33 reads
       outstanding at the second reset)

Design review findings
----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Tests
   * - O1 exponent step inside a DFT-s-OFDM allocation
     - ``top_exp_spread``
   * - O2 release of an unused update
     - ``top_mu_mix``; ``comb_commit``
   * - O3 SINR from the full inverse
     - ``top_identical_columns``, ``top_guard_raise_prod``, ``top_guard_drop_prod``
   * - O4 expected power counts layers with data on the symbol
     - ``top_fault_scenario``, ``top_burst_high_snr``
   * - L1 abort never drops a header or W set
     - ``top_abort``, ``top_abort_bank_reuse``, ``top_abort_exact``,
       ``top_abort_random``, ``top_abort_random_hang``, ``top_abort_cq_full``; the
       proofs ``ctl_abort`` and ``ctl_release``
   * - L2 failing layer stays in A
     - ``top_identical_columns``, ``top_guard_drop_prod``
   * - L3 erased PRB inside a DFT-s-OFDM allocation
     - ``top_tp_read_error``, ``top_dfts_colocated``
   * - L4 invalid header zero-fills
     - ``top_bad_header``, ``top_hdr_fault``
   * - L5 reset with traffic in flight
     - ``top_soft_reset_mid``, ``top_hard_reset_mid``, ``top_hard_reset_regs``,
       ``top_soft_reset_idle``, ``top_reset_zero_fill``
   * - B1 Cholesky pass latency
     - ``top_full_load`` cycle count; the unit testbench of ``cm_chol``
   * - B2 zero-fill in the background
     - ``top_abort``, ``top_abort_bank_reuse``, ``top_abort_random``,
       ``top_reset_zero_fill``; the abort progress bound of ``cm_slot_sva``
   * - B3 one read per sample ring
     - ``top_full_load`` cycle count
   * - B4 update symbols 1 and 2
     - ``top_mu_mix``, with its measured cycles
