Fetch unit
==========

``cm_fetch`` turns each PRB command into AXI4 reads on the three read managers, lands the
returning beats in reorder rings and sends the PRB out again on two framed streams,
``fet_smp`` (exponents and samples) and ``fet_est`` (estimate records). Manager C also
serves the descriptor and health-mask reads of ``cm_ctl``. Constants are in
``rtl/include/cm_fetch.vh``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cm_fetch``
     - wiring of the modules below
   * - ``cm_fetch_ctx``
     - PRB contexts, per-PRB completion counts, erase and abort flags
   * - ``cm_fetch_plan``
     - walks the accepted PRBs in order and computes one job per PRB-symbol (to A or B)
       and one per used update (to C)
   * - ``cm_fetch_mgr``
     - one per manager; a splitter, a read port and a ring, with the descriptor bursts
       ahead of the job bursts on manager C
   * - ``cm_fetch_split``
     - one per manager; reserves ring space for a job and cuts it into bursts
   * - ``cm_fetch_rdm``
     - one per manager; ID free list, tracker entries, AR register, R input stage,
       timeout scan
   * - ``cm_fetch_drd``
     - descriptor reads on manager C, returned in order on ``fet_drd``
   * - ``cm_fetch_ring``
     - ``cm_ram_2p`` with reservation pointer, read pointer and free count
   * - ``cm_fetch_clip``
     - full-scale mantissa counters per PRB context and antenna
   * - ``cm_fetch_smp_out``, ``cm_fetch_est_out``
     - the in-order readers of the rings and the two stream emitters

PRB contexts
------------

An accepted command takes one of eight contexts, in order. The context holds the header,
the number of jobs not yet issued (``popcount(sym_map) + popcount(upd_mask)``) and, per
manager, the number of bursts outstanding. A context is complete when both counts are
zero. It is freed when both emitters have sent the PRB, so ``ctl_cmd_ready`` is low only
when eight PRBs are between the command port and the end of the slower stream. A command
with ``CM_HDR_ERASE`` already set issues no reads and leaves as erased.

Jobs and bursts
---------------

PRB-symbols are numbered in issue order across PRBs and slots, starting from zero after
reset or ``ctl_clear``. Even ones go to manager A and odd ones to B. A PRB-symbol job is
the exponent beat followed by the 48 sample beats and reserves 49 consecutive ring slots
(exponent first). An estimate job is one record of ``4 NL + NL/2 + 2`` beats and reserves
that many slots of the estimate ring. A job waits until its ring has the space, so the
rings fill as far ahead as the consumer allows.

The splitter cuts each contiguous part of a job into bursts of
``min(beats left, beats to the 4 KB page, 256)``. It takes two cycles per burst, which is
far above the rate needed (about three bursts per 49 beats). Descriptor bursts are
arbitrated ahead of estimate bursts at every burst boundary.

With MMSE-IRC, a PRB whose header has ``kp`` nonzero reads a residual record of 49 beats
after each estimate record, at ``residual_base + (u NP + p) x 49 NA``. The planner puts
the residual address in the same estimate job, so the job has a second range and reserves
``4 NL + NL/2 + 2 + 49`` consecutive slots of the estimate ring (123 at full size). The
splitter issues the second range after the first, with the same page rule, and tags its
bursts with the residual kind (``CM_FET_K_RES``, which reuses the exponent code because
manager C carries no exponent beats). A PRB with ``kp`` zero reads no residual.

Trackers and IDs
----------------

Each manager has 32 tracker entries, one per ID. A burst takes the lowest free ID when it
enters the AR register, and the entry records the context, the kind of beat, the ring slot
of the next beat and the issue time. Each returning beat is looked up by ``rid``, written
to the slot that the entry names, and the slot pointer of the entry advances, so any ID
order and any interleaving land correctly. ``rready`` is always high after reset, because
every beat has its slot reserved before its burst is issued. The ID is freed by the last
beat.

Timeout rule
------------

A scan checks one tracker entry per cycle. The issue time of an entry is stamped in the
cycle in which its burst is loaded into the AR register, the cycle before its ``arvalid``,
and the scan marks the entry timed out once ``ctl_cfg_rd_timeout`` cycles have passed
since the stamp. The window that this gives at the ports is under ``RD_TIMEOUT`` in the
interface specification (Registers). When the last beat of a burst reaches the
tracker in the cycle in which the scan would expire its entry, the last beat wins and the
burst does not count as timed out. A timed-out entry counts as finished for its PRB at
once, and the PRB is erased with ``CM_HDR_RDERR``. The entry and its ID stay busy until
the last beat arrives, and every late beat is dropped before the ring. A beat with an
error response marks its PRB in the same way (interface specification, Order where
requests meet) and still lands.

A residual burst is the exception. SLVERR, DECERR or a timeout on it sets the context's
fallback flag instead of erasing the PRB, and the head carries ``CM_HDR_FALLBACK``. The
flag is dropped from the head when the PRB is erased for any other reason, so a PRB is
never both erased and fallen back. The abort, skip and reservation rules treat residual
bursts like estimate bursts.

Ring reservation
----------------

Each ring keeps a reservation pointer, an in-order read pointer and a free count. The
free count drops by the job size at reservation and rises by one for every beat that the
reader takes, so space is freed behind the reader and a slot is never written before it
has been read. A skipped or timed-out job keeps its reservation. The reader reads its
slots as usual and the emitter sends zeros, so the reader never has to skip.

The rings are tiled by ``cm_ram_2p``, which picks the register file of least area. The
parameter ``RING_TILE_DEPTH_MAX`` (default 64) caps the depth of that register file. The
128-word file would take half the macros, but not every pin of ``fakeregfile_128x64`` can
be reached without an M4 spacing fault (RAMs, Pin access). At the small size each sample
ring takes 20 ``fakeregfile_64x64`` macros and the estimate ring 8.

Head emission rule
------------------

Each emitter walks the contexts in order. It sends a PRB's head only when the context is
complete, then all items of the PRB from the ring, one per cycle while the consumer is
ready. The samples of consecutive PRB-symbols alternate between rings A and B. The first
emitter to send a PRB's head freezes its erase, abort and read-error flags, so both heads
of a PRB are identical. On an erased PRB every item after the head carries zero data and
the clip mask is zero. On a PRB that fell back, the residual beats are sent as zeros and
the estimate beats as read. The residual record of an update follows its estimate record
in the ring, so the emitter sends the two back to back, one beat per cycle while
``fet_est_ready`` is high. The estimate emitter waits three cycles after completion before the
head, to let the clip counters take the last beat.

Clip counting
-------------

Each landed sample beat (not exponent beats) holds ``NA/4`` antennas, chosen by the beat's
position in the RE. Every I or Q mantissa equal to 0x7FFF or 0x8000 adds one to the
counter of its antenna and context, for the beats of both sample managers in the same
cycle. A counter needs 9 bits (13 symbols, 12 subcarriers, two mantissas). Antenna ``a``
is flagged in ``fet_est_clip`` when its count is at or above ``ctl_cfg_clip_thresh``.

Abort, quiesce and clear
------------------------

While ``ctl_abort`` is high for a PRB's bank, no further burst of that PRB is issued (a
burst still waiting for an ID is dropped), its returning beats are dropped before the
ring, the PRB's flags get ``CM_HDR_ABORT``, and it leaves as erased once its outstanding
bursts have finished or timed out. A PRB whose head has already been sent is not changed.
The abort of a PRB holds once it is set: if ``ctl_abort`` falls before the PRB has left,
the PRB still issues no burst, drops its beats and leaves aborted. Under ``ctl_quiesce``
no new AR is presented, every R beat is still accepted, and ``fet_idle`` rises when no
tracker entry is busy. ``ctl_clear`` returns all state to reset.

Rules this unit adds to the contract
------------------------------------

* ``ctl_tab`` and the header width enter as parameters ``TAB_W`` and ``HDR_W`` with the
  defaults of ``cm_tab.vh`` and ``cm_defs.vh``.
* The exponent item carries the exponent beat's low ``4 NA`` bits, the rest zero.
* A descriptor read of zero bytes returns one beat. A descriptor burst that times out is
  completed with zero beats and ``fet_drd_err``. Descriptor bursts of one request are
  issued one at a time.
* The clip mask of an erased PRB is zero.
* A command that arrives with ``CM_HDR_ERASE`` set issues no reads.
* Any nonzero ``kp`` starts the residual reads. The unit does not check ``kp`` against 12
  or the free room, which ``cm_ctl`` guarantees.
* ``CM_HDR_FALLBACK`` of an incoming command is ignored, and the heads carry the unit's
  own value.

Verification
------------

The unit testbench (``dv/unit/fetch``) runs at the small size (``tb_fetch_small``), at
the size that is laid out (``tb_fetch_layout``, the small size with
``RING_TILE_DEPTH_MAX`` at 64) and at the production size (``tb_fetch_prod``). Each
manager has its own responder with a latency of 150 to 400 cycles, random ``arready``,
out-of-order and interleaved IDs, ``rvalid`` gaps, and SLVERR, DECERR and hung bursts (a
hung burst returns after the timeout plus 300 to 1,500 cycles). Memory words are a hash
of their address, so the expected items come from the layouts of the interface
specification. The bench checks every item of both streams, the heads and their flags,
the clip masks, the manager of every PRB-symbol, 4 KB splits, ID reuse, reads under abort
or erase, descriptor reads, quiesce to idle and a clear in mid-traffic. The checker
``dv/sva/cm_fetch_sva.sv`` is bound in both benches.

After the random traffic, four directed phases drive cases that random traffic seldom
meets:

* Timeout edge. With a timeout of 600 cycles, the last beat of every PRB burst is held
  until 8 cycles before to 40 cycles after the burst's deadline. A last beat that lands
  at least 32 cycles after the deadline erases its PRB, one that lands before it does
  not, and in between either outcome is accepted. At small seeds 1 to 40 each run puts
  56 to 89 last beats into the 32-cycle window.
* Clip count of the last beat. A PRB with one data symbol is read from a region in which
  no sample is at full scale except the last sample beat, whose burst returns after every
  other beat of the PRB. The clip threshold is 2, so only that beat sets the clip flags,
  and the estimate head must carry them.
* Last beat on the expiry. With a timeout of 600 cycles and the streams always ready, a
  PRB of two data symbols is read at fixed addresses, so the burst with its final sample
  beat always gets the same manager and ID, and that burst returns last. A first PRB
  gives the head latency after such a last beat. In a second PRB the burst never returns
  in time, and its head less that latency gives the cycle in which a last beat would meet
  the expiry of the entry (598 to 629 cycles after the AR at small seeds 1 to 12). The
  scan visits an entry every 32 cycles, so a later burst on that entry whose AR comes a
  whole number of rounds later meets its expiry in the cycle shifted by as much. Its last
  beat is taken in that cycle, and the PRB must be clean, and in a further PRB one cycle
  later, and that PRB must be erased. If both the beat and the expiry were taken, the
  PRB's outstanding count would drop twice and the unit would stall, which the bench's
  progress watchdog reports.
* Residual faults alone. Two slots with MMSE-IRC on, in which random faults hit only
  residual bursts (three in ten), so PRBs fall back rather than being erased.
* Abort released early. Both streams and every ``arready`` are held while a full slot of
  commands is taken. The abort rises in the cycle in which the managers take their
  waiting ARs and falls 20 to 60 cycles later, before any PRB has left. Every PRB of the
  slot must leave aborted, and none of its ARs may be first presented after the cycle in
  which the abort rose.

A read is counted as issued under an abort when its AR is first presented in any cycle
after the one in which ``ctl_abort`` rose.

Each slot of the random phases runs with MMSE-IRC on with a chance of one half, and the
full-load slot always does. In such a slot four PRBs in five get a ``kp`` from 1 to 12 and
the rest get zero (every PRB of the full-load slot gets one), and the residual base sits
just below a 16 MB boundary. Residual bursts 3, 13 and 23 fail with SLVERR, DECERR and a
hang, counted among the residual bursts issued while faults are on. The bench expects ``CM_HDR_FALLBACK`` exactly when a residual burst failed and the
PRB is not erased (either outcome inside the scan window), checks every residual beat
against memory or zero, and fails on any idle cycle inside a PRB's estimate items while
the stream is always ready. The timeout-edge phase issues no descriptor reads, because an
unaimed descriptor burst can expire behind the residual traffic of manager C under the
600-cycle timeout, and the descriptor checker expects it to complete.

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Small
     - Production
   * - Seeds run, all passing
     - 1 to 12 with every directed phase, and 1 to 40, each also from a random start
       state, with every directed phase but the last-beat case
     - 1 with every directed phase, from a random start state (``fetch_unit_prod``), and
       2 to 10 without the directed phases
   * - Last beats that land in the scan window after their deadline, per run
     - 56 to 89
     - 219
   * - Most bursts outstanding on manager A
     - 32
     - 32
   * - Full-load sample stream, items per cycle with the consumer always ready
     - 1.000
     - 1.000
   * - Quiesce to ``fet_idle`` (the long cases wait for a hung burst to come back)
     - 419 to 5,496 cycles
     - 506 cycles
   * - Residual bursts, PRBs that fell back, estimate-to-residual joins with the stream
       always ready (seed 1, with MMSE-IRC in the bench)
     - 73, 6, 12 (``fetch_unit_small``)
     - 163, 9, 16 (``fetch_unit_prod``)
   * - Seeds run with MMSE-IRC in the bench, all passing
     - 1 to 40, and 1 to 10 from a random start state at the small and the laid-out size
       (29 to 96 residual bursts and 2 to 10 fallbacks a run)
     - 1 to 5 from a random start state (138 to 213 residual bursts, 9 to 13 fallbacks)
   * - Idle cycles inside a PRB's estimate items with the stream always ready
     - 0
     - 0

The line and branch coverage of ``rtl/fetch`` in the top-level coverage build is in the
coverage notes.

Synthesized alone at the production size by ``make synth`` under the port budgets, the
unit is 96,560 cells (21,489 registers) with 384 ``fakeregfile_64x64`` macros and meets
2,500 ps with 6 ps to spare (synthesis notes, Results per unit). At the small size its rings take 48 such
macros, 20 for each sample ring and 8 for the estimate ring.

Four faults, each applied to a copy of the RTL, show what the directed phases reach. Each
is caught at small seeds 1 and 2 (seed 2 from a random start state). Without the directed
phases, the first, third and fourth pass the bench at small seed 1. The second is caught
there by the random traffic too, and by the clip case at every seed run.

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
   * - the expiry of an entry does not give way to its last beat
       (``cm_fetch_rdm``)
     - timeout edge, progress watchdog
   * - the estimate head goes without waiting for the clip counts (``cm_fetch_est_out``)
     - clip count of the last beat, clip mask check
   * - the skip condition of a context loses its held abort (``cm_fetch_ctx``)
     - abort released early, reads after the abort rose
   * - the skip condition loses the live ``ctl_abort`` term (``cm_fetch_ctx``)
     - abort released early, reads under abort

These faults have been run without the last-beat case only.

Six faults in the residual path, each applied to a copy of the RTL, are all caught by
``fetch_unit_small`` at seed 1: a residual error that erases the PRB, a residual timeout
that erases it, a fallback flag kept on an erased PRB, residual beats of a fallen-back PRB
sent as read, the first residual beat taken for an estimate beat, and a residual stride of
48 beats. They were run by hand and are not rows of the mutant list.

A shorter wait of one or two cycles before the estimate head is no fault. The counts of
a beat that arrives on the tracker output in cycle T are final in cycle T + 2 and their
flags in T + 3, and the head with a wait of one cycle takes them in T + 3.
