Control unit (cm_ctl)
=====================

``cm_ctl`` owns the register port, takes descriptors from the ring, validates them into
two allocation-table banks, schedules the live slot's PRBs, watches the deadline and
writes the completion queue. Everything is in flops. The unit is split into one module
per job:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cm_ctl_regs``
     - AXI4-Lite register file, 64-bit cycle counter, interrupt, soft reset sequencing
   * - ``cm_ctl_desc``
     - descriptor and health-mask reads on ``ctl_drd``, header checks, slot record
   * - ``cm_ctl_valid``
     - allocation validation, one record at a time
   * - ``cm_ctl_tab``
     - the two banks, loaded from descriptor beats and validation results
   * - ``cm_ctl_gamma``
     - virtual-column scale ``gm`` and ``gexp`` from the slot's ``gamma``, for the MMSE-IRC
       record
   * - ``cm_ctl_sched``
     - PRB scheduler and the ``ctl_slot`` and ``ctl_cmd`` handshakes
   * - ``cm_ctl_bank``
     - bank lifecycle, deadline compare, abort and release
   * - ``cm_ctl_cq``
     - per-slot bookkeeping from descriptor read to completion entry, queue writer

The parameter ``ALLOCS`` sizes every per-allocation structure: the allocation records of
both banks, the admitted-set side table of validation and the scheduler's copies of the
live slot. The banks keep the 24-record layout on ``ctl_tab``, and the records at
``ALLOCS`` and above are constant zero, so they are never admitted or covered. At 4
layers, 8 antennas and 6 PRBs, synthesis of the unit alone gives 61,498 cells with 24
allocations and 28,427 with 4 (``make synth SYN_UNITS=cm_ctl SYN_PARAMS="LAYERS=4
ANTENNAS=8 PRBS=6 ALLOCS=4"``).

Register port
-------------

Write address and write data are accepted together, in the cycle both are valid and
no B response is stalled. A read is accepted whenever the R channel is free. Ready is a
combinational function of valid, gated by the reset, so an access in the first cycle
after reset is taken at once and nothing is ready while in reset. A read and a write in
one cycle are both accepted and the read returns the value before the write. Reading
``CYCLE_LO`` captures the upper half of the counter into ``CYCLE_HI``.

Descriptor fetch
----------------

The fetch state machine takes a descriptor when ``ENABLE`` is set, the ring is not
empty, no soft reset is running, a bank is free and the bookkeeping entry of the next
slot number is free. It then:

#. reads ``64 + 32 ALLOCS`` bytes (832 at 24 allocations) from
   ``ring base + (tail mod size) x 1024``. The cycle counter is sampled when
   ``cm_fetch`` accepts the request on ``ctl_drd``. Allocation words go straight into
   the bank records as beats arrive and header words into a small header buffer.
   ``RING_TAIL`` advances on the last beat, so software never sees an entry as free
   while it is still being read.
#. refuses the slot if the read ended with an error (status 2) or the allocation count
   is above ``ALLOCS`` (status 3). A refused slot posts its completion entry and frees
   its bank at once. No ``ctl_slot`` is sent.
#. otherwise reads the 8-byte health mask. An error there leaves the mask zero and sets
   completion flag 1.
#. runs validation, writes the slot record and marks the bank ready.

Every slot taken from the ring, refused or not, advances the slot number by one.

Validation
----------

Validation visits all ``ALLOCS`` records in order, six cycles each (load, decode,
products, count, decide, write), so a descriptor with 24 records is validated in 144
cycles. Records at or above the allocation count are written as zero. The conflict check
compares the current record with every admitted record at once: each admitted record
keeps its layer mask and PRB range in a side table, and the ``ALLOCS`` range-and-mask
compares are registered before they are ORed. The admitted transform-precoded PRBs are
summed for the store capacity check and give the store offsets (12 N per admitted
allocation, in admission order). A PRB count of the form 2^a 3^b 5^c is checked against a
512-bit constant table.

The decide stage picks the reason code in the order that the interface specification
gives (Validation). The LLR count uses two small multiplies
(``12 nu Qm`` times ``N S``) and is zero for malformed records. The address rule
``LLR base + L > 2^40`` uses that count.

Scheduler
---------

The scheduler takes the ready bank, writes the base W sequence number into its slot
record, loads per-allocation copies of the range, layer mask and bitmap, and sends
``ctl_slot``. ``empty`` is set when no record is admitted. After the handshake it walks
the PRBs with two three-stage pipelines that run side by side:

* the next-PRB search computes, for every admitted allocation, the smallest PRB at or
  above ``from`` that it covers, then takes the minimum in a 4:1 stage and a stage over
  the groups of four (6:1 at 24 allocations).
* the header build makes the ``ALLOCS`` range compares, then the unions of bitmaps and layer
  masks and the owner of each layer, then the used-update mask.

The header of PRB ``p`` and the search from ``p + 1`` finish together, so ``last`` is
known when the command is presented. A command is issued every five cycles while
``ctl_cmd_ready`` is high. ``wseq`` advances by the number of used updates of every
issued command and carries across slots, including aborted ones.

Lifecycle
---------

Each bank moves through free, fill, ready, live, drain and abort.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - When
   * - free
     - fill
     - the fetch state machine takes a descriptor into it
   * - fill
     - free
     - the slot is refused
   * - fill
     - ready
     - validation and the slot record are written
   * - ready
     - live
     - the scheduler is idle (the previous slot's last command was issued)
   * - live
     - drain
     - the last command is issued, or ``ctl_slot`` of an empty slot is accepted
   * - live, drain
     - free
     - ``wr_done`` of the slot is accepted
   * - live, drain
     - abort
     - the deadline is reached after ``ctl_slot`` was accepted and before ``wr_done`` is
       presented
   * - abort
     - free
     - ``wr_abort_ack`` seen, every issued command retired, ``tpd_bank_busy`` low

``ctl_abort[b]`` is high exactly in the abort state. The deadline compare is split over
two registered halves, so the abort follows the counter by two cycles. A deadline that
passes before the slot goes live aborts it right after its ``ctl_slot`` handshake,
before any command. A command that is presented when the abort rises is withdrawn
without a handshake and does not count as issued.

Each slot taken from the ring holds one of four bookkeeping entries, selected by the
slot number modulo 4, from the descriptor read to the completion entry's B response.
``wr_done_slot`` selects the entry, so completions can arrive in any order. Completed and
refused slots queue their entry numbers in completion order. The queue writer builds the
32-byte entry only when ``CQ_TAIL - CQ_HEAD < CQ_SIZE`` (``STATUS.CQ_WAIT`` is set
while it waits), sends it on ``ctl_cqe`` and waits for ``wr_cqe_done`` before it advances
``CQ_TAIL``, sets ``IRQ_STATUS.CQ``, counts ``SLOTS_DONE`` and loads ``LAST_DURATION``.
Processing goes on while an entry waits, until all four entries are taken.

Completion entry fields that ``cm_ctl`` adds:

* status 1 and flag 0 for a slot aborted at its deadline, which takes precedence over
  status 4.
* flag 1 when the health-mask read failed or ``wr_done_erased`` is nonzero, flag 2
  when ``wr_done_wrerr`` is nonzero, flag 4 for zero-filled and flag 5 for malformed
  allocations. The rest comes from ``wr_done_flags``.
* the allocation count in bits [28:24] holds the low five bits of the descriptor field.
* the second cycle stamp is taken when ``wr_done`` is accepted.

MMSE-IRC
--------

The header buffer of the fetch state machine holds words 0 to 14. MMSE-IRC is on for a
slot when ``K_max`` and ``gamma`` in word 14 are both nonzero, and only then are the
fields checked. A ``K_max`` above 12 or a ``residual_base`` with any of bits [5:0] set
makes the header invalid, with status 4 and reason code 22 as for the other header
faults. With MMSE-IRC off, word 12 to 14 are ignored, so a stale ``residual_base`` does
no harm.

``cm_ctl_tab`` takes its own copy of words 12 to 14 from the descriptor beats, the way it
takes the allocation words, and feeds ``gamma`` to ``cm_ctl_gamma``. That module computes
the scale of the MMSE-IRC numerics (Slot constants) in 12 pipelined cycles:

#. ``x = 3 G`` is registered and enters a ``cm_rsqrt`` instance with ``IN_W = 18``
   (8 cycles).
#. ``t = G s`` is registered, then its leading one ``b`` (16 to 32) is found.
#. ``gm = min(rhu(t, b - 15), 65535)`` is formed as ``((t >> (b - 16)) + 1) >> 1`` and
   registered with ``gexp = b - 39 - floor(f/2)``.

The header words hold still from the last descriptor beat to the slot record write. The
state machine stays in its summary step until 13 cycles have passed since the header
check, so the record never takes a partial result. Validation of 24 records takes 144
cycles, so the wait costs nothing there. It can add a few cycles with small ``ALLOCS``.
The MMSE-IRC record of the bank (``residual_base``, ``K_max``, ``gm``, ``gexp``) is
written together with the slot record, and is all zero when MMSE-IRC is off or the
header is invalid.

The scheduler loads ``K_max`` with the other fields of the live bank. In the stage after
the layer union it registers

  ``kp = min(K_max, LAYERS - popcount(layer_mask), 12)``

so ``kp`` is ready together with the used-update mask and costs the command rate
nothing. ``kp`` is zero whenever ``K_max`` is zero, which covers MMSE-IRC off. The bound
checker recomputes it for every command (``a_cmd_kp_rule``), checks that the fallback bit
of a command is clear, and covers a command whose ``kp`` is cut by the free room. It also
compares every ``gm 2^gexp`` written to a bank with ``sqrt(gamma/12)`` in double precision
(``a_gamma_scale``, relative error below ``2.5e-5``).

The completion flag 6 (a PRB fell back) comes from ``wr_done_flags`` like the writer's
other flags, and ``cm_ctl_cq`` passes it on with them.

Soft reset
----------

Writing ``CTRL.SOFT_RESET`` raises ``ctl_quiesce`` and clears ``STATUS.READY``. No
descriptor is taken, no new slot starts and no new command is built. Writes of
``RING_HEAD`` and ``CQ_HEAD`` are ignored. Once ``fet_idle`` and ``wr_idle`` have been
high for two cycles in a row, ``ctl_clear`` pulses for one cycle. It returns every state
machine, both banks' states, the bookkeeping entries, the slot number and the W sequence
number to zero, and clears ``RING_HEAD``, ``RING_TAIL``, ``CQ_HEAD``, ``CQ_TAIL``,
``IRQ_STATUS``, ``SLOTS_DONE``, ``SLOTS_ABORTED`` and ``LAST_DURATION``. ``SOFT_RESET``
clears in the next cycle. The cycle counter keeps running.

Decisions beyond the interface
------------------------------

* ``ctl_cmd_valid`` may fall without a handshake in the cycle ``ctl_abort`` of the
  command's bank rises.
* ``ctl_abort`` rises only after the slot's ``ctl_slot`` handshake.
* ``RING_TAIL`` advances on the last beat of the descriptor read, not when the read is
  issued.
* The beat width must be at least 8 bytes (``ANTENNAS`` of 8 or more), so the health mask
  lies in one beat.
* A failed completion-entry write (``wr_cqe_err``) still advances ``CQ_TAIL``.
* ``CQ_HEAD`` writes are ignored during a soft reset, like ``RING_HEAD`` writes.
* ``LAST_DURATION`` returns to zero at a soft reset with the slot counters.
