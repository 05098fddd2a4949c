cm_wr design notes
==================

``cm_wr`` turns the two LLR streams into codeword-ordered writes, zero-fills what was
never delivered, writes one report per allocation and the completion entries, all on
the one AXI4 write manager. We keep the unit split into small modules around one write
arbiter, so every source offers whole bursts and the arbiter never waits for data.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cm_wr_stage``
     - two PRB-symbol buffers in flops (12 REs x ``LAYERS`` x 8 bytes each), written from
       ``dm_llr``, with the header and side item of each staged symbol
   * - ``cm_wr_chunk``
     - the CP-OFDM chunk writer, which connects ``cm_wr_sched`` to ``cm_wr_img``
   * - ``cm_wr_sched``
     - picks the CP-OFDM allocations of a staged symbol, computes chunk addresses in a
       four-stage pipeline and packs each chunk into an image
   * - ``cm_wr_pack``
     - combinational gather of one chunk: layer selection, RE records, alignment
   * - ``cm_wr_img``
     - four chunk images in flops, each with its burst planner, offered as one write
       source
   * - ``cm_wr_tp``
     - DFT-s-OFDM chunk packer with a six-beat FIFO
   * - ``cm_wr_zf``
     - background zero-fill from the slot contexts
   * - ``cm_wr_rpt``
     - report builder with a shared serial divider
   * - ``cm_wr_burst``
     - burst planner and beat sequencer used by every source
   * - ``cm_wr_axi``
     - arbiter, AW register, W FIFO and the response tracker
   * - ``cm_wr_cqe``
     - completion entry source
   * - ``cm_wr_ctx``
     - three slot contexts: start, bank map, abort capture, chunk and response tallies,
       completion
   * - ``cm_wr_alloc``
     - one allocation of a context: table copy, issue progress, report counters
   * - ``cm_wr_sum``
     - report sums of every context in two two-port RAMs, with their record intake and
       the landed marks

Normal operation
----------------

A staged symbol becomes one job. The scheduler walks the allocations of the header's
``alloc_map`` that are admitted, not transform precoded and have data on the symbol, one
per cycle and lowest index first. For each it computes the data-symbol index ``j`` (a
popcount of the bitmap below the symbol), then ``j N + p - p0``, the byte offset and the
address, one step per stage. In the fourth stage ``cm_wr_pack`` builds the chunk image:

* the four list layers are selected per subcarrier,
* their ``Qm`` valid bytes are packed into a 32-byte RE record,
* the records are concatenated at the record length ``nu Qm``,
* and the result is shifted by the address offset inside the first beat.

On the first data symbol of an erased PRB the walk also takes every transform-precoded
allocation of the header. Such an allocation gets no chunk, only an event that adds the
PRB to its erased count, because its own chunks come later from ``dt_llr`` and carry no
PRB.

The image (384 bytes plus one beat) goes into one of four slots, each with its own burst
planner. The planner splits at 4 KB and sets strobes on the first and last beat only.
The next slot's bursts are offered as soon as the previous slot's last burst has been
granted, so single-beat chunks go out back to back. The staging buffer is released when
the job's last chunk has its image, and the PRB is retired after its last symbol's job.
``dm_llr_ready`` is high while the buffer that the next symbol fills is free, also for a
head, and it comes from a flop of its own.

DFT-s-OFDM chunks arrive whole on ``dt_llr``, through a two-entry input queue in flops
(``u_dt_slice``), so that ``dt_llr_ready`` comes from the queue's count and the side
counts reach the report counters from a flop. The head is looked up in the table, the
address ``base + j 12 N Qm`` is formed in two cycles, and the items are compacted to
``8 Qm`` bytes and appended to a window that emits one beat per cycle into the FIFO. A
burst (at most four beats) is offered only when all its beats are in the FIFO, beyond
the beats that the granted burst has not yet handed over (``owed_q``). The arbiter may
grant the next burst in the cycle in which the previous one pushes its last beat, and that
beat still counts in the FIFO then, so without ``owed_q`` a burst could be granted one
beat short and take a stale beat. With six places the FIFO can hold the next
four-beat burst while the last beats of the granted one are still owed, so at 256QAM,
where every item is one beat, the bursts of a chunk reach the write port back to back.
The writer's production bench measures 0.89 beats a cycle within a chunk with ``wready``
high 90% of cycles (``make test``, ``wr_unit_prod``), and fails below the rate that the
deprecoding tail assumes (architecture notes, Deprecoding). The next chunk's head is
taken when the previous chunk has left the FIFO. The FIFO and the W FIFO
are kept under 4,096 bits so that synthesis builds them from flops.

Write port
----------

The arbiter grants whole bursts. On a grant the AW register is loaded and the source
pushes the burst's beats into a six-beat W FIFO, one per cycle. A beat leaves the FIFO
only when the AW of its burst has been accepted. Every burst uses ID 0, so the B
responses return in order and a 32-entry FIFO of burst tags (source, context,
allocation) attributes each response.

Completion entries, reports, CP-OFDM chunks and DFT-s-OFDM chunks are served
round-robin at burst granularity. A pointer names the source with the highest priority,
and on every grant to one of the four it moves to the source after the one granted.
Zero-fill is served when none of the four requests. A credit counter adds the beats
granted to other sources while zero-fill has work, and at three or more the next grant
goes to zero-fill. The credit is cleared by a zero-fill grant and in every cycle in which
zero-fill has no work (no request and no allocation left to fill). Zero-fill bursts are
at most 16 beats.

Every source holds its request until it is granted, so the bounds of the interface
specification follow from these rules:

* A waiting source of the four moves up one place on every grant to another of the four,
  so each of the other three is granted at most once before it.
* A zero-fill grant clears the credit, and the credit reaches three only after at least
  one other grant. Two zero-fill grants therefore never follow each other while one of
  the four waits. With three other grants ahead of the waiting burst there are at most
  four zero-fill grants, one before each of them and one after the last, so at most
  seven grants pass it.
* Each other grant adds at least one beat to the credit, so a waiting zero-fill burst is
  passed by at most three grants. It is the fourth burst or earlier, which keeps the
  share of one write beat in four (design review, B2).

Live LLR traffic at full load comes from one source at a time (CP-OFDM chunks, or
DFT-s-OFDM chunks on a DFT-s-OFDM slot), so the rotation costs the live slot nothing
there. A report or completion entry can wait behind up to seven bursts, as bounded
above. ``make test TESTS="top_full_load top_dfts_long_prod top_back_to_back_prod_short"``
measures 178,357, 188,115 and 126,531 cycles.

Slot contexts and reports
-------------------------

``ctl_slot`` takes a free context and copies the slot record and every allocation record
into it, so nothing after the start reads a bank that may be released. The zero-fill
engine and the report builder need the records after an abort releases the bank.
``ctl_slot_ready`` is low while all three contexts are in use. Each context keeps, per
allocation, in flops:

* the allocation record (synthesis keeps only the fields that are read),
* issue progress: PRBs fully issued and data symbols issued of the next PRB (CP-OFDM),
  and a mask of issued data symbols (DFT-s-OFDM),
* counters of saturated and forced-zero LLRs per layer, power and distance bursts, erased
  PRBs and write errors, and the DFT-s-OFDM distance tally per data symbol,
* a zero-fill pending bit and a report done bit.

These counters stay in flops because the chunk scheduler, the DFT-s-OFDM packer, the
zero-fill engine and the response tracker can all update one allocation in the same
cycle, and none of them can wait. The forced-zero total of a report is the sum of the
four layer counts.

The counts of a chunk (saturated and forced-zero LLRs, power and distance flags, erased
PRB) and of a DFT-s-OFDM walk are registered in the context and added in the cycle after
the issue. Without that register the path from the scheduler's staging buffer select
through the staged side item into a counter meets the clock with no time to spare. Issue
progress and the count of chunks in flight follow the issue itself, and a report reads the
counters only after the chunk's B response, so the extra cycle is never seen.

The report sums (four SINR and four gain sums, the W set count, the dropped-layer flags,
the clip, dead-energy and noise-floor ORs and the MMSE-IRC fields below, 556 bits) are
updated only by ``sol_rpt`` and ``cond_rpt``, which can wait. They sit in ``3 x ALLOCS``
words, one per context and allocation, split into two ``cm_ram_2p`` that are always
accessed together: the set sums with the K_p, fallback and dropped-column fields (312
bits) and the antenna flag ORs with the residual power sum and its set count (244
bits). At 4 allocations each is under the memory
limit and built from flops. A record is registered where it enters, together with the
mask of allocations that it hits, and the mask is walked one allocation per cycle. Each
step reads the word, and in the next cycle adds the set's scalars in list order (or ORs
the flags) and writes it back. A new record is taken only when the walk and the update
stage are empty, and a walk visits distinct allocations, so a read never meets a write of
the same word and the stage needs no forwarding. A bit per word marks it as not written
since its slot started, and such a word reads as zero. The bit is taken with the read, so
its select stays off the path into the RAM's write data. Sol and cond records take turns.
Only the stream that holds the turn sees ready, and the turn passes to the other stream
when that one waits and the holder has nothing, so neither ready depends on the other
stream's valid.
The OR of the dropped-layer flags of each context is kept in a flop for the completion
flags.

A report is built when the allocation is complete (or malformed), no chunk of the context
is between the scheduler and the arbiter, and every LLR and zero-fill burst of the context
has its B response. The last condition makes the write error count final. The count of
chunks in flight takes a CP-OFDM chunk and a DFT-s-OFDM head of the same context in one
cycle as two. The builder reads the allocation's sums word when no record is being walked
(record intake waits for that read), runs nine restoring dividers in parallel for 43
cycles, assembles the 128 bytes and writes them as one or two bursts. Eight of them divide
by the W set count and the ninth divides the residual power sum by its own set count. The
sums of a set are written one cycle per allocation hit, plus a few cycles, after the
records ahead of it. Ordering alone would make the report start after its sets are summed,
because the allocation's chunks on the set's PRB are combined only after the set's commit,
then demapped, staged, written and answered, which takes far longer. We do not rely on
that margin. The sums RAM keeps, per context, a landed mark for update 0, update 1 and the
antenna records. A mark is one more than the PRB of the last record of its kind whose
update has been written. Records of a slot come in PRB order, and the sets of one PRB in
update order, so a mark at ``p0 + N`` means that every record of that kind on the
allocation's PRBs has landed. Erased sets count as landed although they add nothing. Each
allocation registers ``sums_landed`` when the marks of the updates it uses and the antenna
mark reach ``p0 + N``, and an admitted allocation that was not aborted is ready for its
report only with that bit. The marks return to zero when the context starts a slot. An
aborted context takes no more records, so its reports do not wait on the marks.

The ready term is tested when the builder takes a report and again at the grant of its
first burst, because the slot can start LLR writes or be aborted in the 47 cycles of the
sums read and the divider. The builder holds the request of the first burst low until
the report is ready again. The request is gated by a flop, so that the ready terms stay
off the arbiter's path. It holds the report's ready term of the last cycle, cleared when
an LLR or zero-fill burst of the slot was granted or a chunk of the slot was formed in
that cycle, since a ready term falls only after those events, the slot's abort or the
report's own done event. The abort is caught by comparing the slot's abort state with
the one the image was built for. While the report waits it gives way to any other ready
report: it clears the burst planner, returns to the pick and builds the other report,
and takes the first one again when it is next in order. A report built before its slot's
abort is built again, because the abort changes its flags, reason and forced-zero
counts. An allocation whose report address is not 64-byte aligned is malformed and gets
no report. The builder goes from the pick straight to its done step, which sets the
allocation's report done bit without a write.

The builder takes the ready reports of the oldest slot first, and within a slot the
lowest allocation index. The contexts keep their start order in a 3 x 3 matrix
(``ctx_older``) that is written when a slot starts. A younger slot never passes a ready
report, and an older context cannot start a new slot before all its reports are written,
so a ready report waits for at most the ``2 x ALLOCS`` reports of the two older slots and
the ``ALLOCS - 1`` of its own slot with a lower index. A report that gives way is not
written then, so it passes a ready report only when it is taken again and written. A
rotation over the contexts would have the same bound, but it interleaves the reports of
two finishing slots and holds back the first slot's completion and the release of its
table bank.

The context presents ``wr_done`` when its last PRB is retired (or the slot is empty or
aborted), every report is written, no zero-fill is pending, no record of the context is
being walked and every B response is in. Complete contexts are offered round-robin. A
pointer moves past the context that was taken, and a context offered while
``wr_done_ready`` is low stays offered until it is taken. A context that becomes
complete can be passed by the one already offered, after which the pointer is at most
one context away from it, so at most two contexts pass it. That is the completion bound
of the interface specification.
Completion entries are written as their own source, and ``wr_cqe_done`` pulses one
cycle after the entry's B response.

MMSE-IRC report fields
----------------------

The writer takes the MMSE-IRC fields from the two record streams that already feed the
report sums. The PRB's flag report on ``cond_rpt`` carries its header, with ``K_p``
(``CM_HDR_KP_LO``), the fallback bit and the erase bit, and ``cond_rpt_pa`` with the
residual power ``pa`` of update 0 in [31:0] and of update 1 in [63:32]. The W set report
adds ``sol_rpt_vdrop``, the virtual columns that the pivot guard dropped in the set.

.. list-table::
   :header-rows: 1

   * - Sums field
     - Bits
     - Updated by
     - Update for each allocation hit
   * - largest ``~K_p``
     - 4
     - ``cond_rpt``, PRB not erased
     - maximum with ``~K_p``
   * - PRBs fallen back
     - 9
     - ``cond_rpt``, fallback bit set, PRB not erased
     - plus one
   * - residual power sum
     - 42
     - ``cond_rpt``, ``K_p > 0``, no fallback, PRB not erased
     - plus ``pa`` of each update that the allocation uses
   * - residual power sets
     - 10
     - as the residual power sum
     - plus the number of updates that the allocation uses
   * - dropped virtual columns
     - 13
     - ``sol_rpt``, set not erased and used by the allocation
     - plus ``sol_rpt_vdrop``

The complement of ``K_p`` is kept so that a word that was never written (zero) holds
no ``K_p``, and the report shows 0 for it. Every ``K_p`` is at most 12, so its complement
is never zero. The report gets:

* 0x04 [12] and [13] when the fallback and dropped-column counts are nonzero,
* 0x04 [19:16] the smallest ``K_p`` (the complement of the field, or 0),
* 0x30 [31:16] and 0x34 [31:16] the low and high halves of the truncated mean of ``pa``,
  which is 0 with no set counted,
* 0x38 [31:16] the fallback count and 0x3C [31:16] the dropped-column count.

The counts cannot pass 65,535 (at most 273 PRBs and 546 sets of 12 columns), so the
saturation of the interface specification never applies. A context sets bit 6 of
``wr_done_flags`` (``CM_CF_FALLBACK``) when one of its allocations counts a fallback,
and ``cm_ctl_cq`` ORs the writer's flags into the completion entry unchanged.

We count the fallbacks and the residual power from ``cond_rpt`` because ``pa`` arrives
only there, once per PRB for both updates. The updates that an allocation uses come from
``cm_wr_alloc`` (the same ``use0`` and ``use1`` that select its W sets). A set that is
counted here is therefore the same set that ``sol_rpt`` counts in the means, because the
W set's erase tag and the flag report's erase bit come from the same PRB head in
``cm_cond``. The ``K_p`` and fallback fields of the W set record are not used. The sum
of the two ``pa`` values is formed when the record is taken, so the walk only selects one
of four values for each allocation and the update stage adds it as it adds a SINR.

With MMSE-IRC off every PRB has ``K_p = 0`` and no fallback and every set drops no
virtual column, so every field is zero whatever ``pa`` holds.

Abort and zero-fill
-------------------

When ``ctl_abort`` of a live context's bank is high, the context is marked aborted in
that cycle and ``wr_abort_ack`` pulses in the next. From the same cycle the scheduler
and the DFT-s-OFDM head check drop the bank's items, so the captured progress is final.
Chunks already past the first scheduler stage are still written. The admitted
allocations without a report get a zero-fill pending bit.

The zero-fill engine takes pending allocations in index order. A rejected allocation is
one range of its whole count. An aborted CP-OFDM allocation gives, per data symbol, the
range from its first unissued chunk (PRBs done, plus one where that symbol of the next
PRB was issued) to the end of the symbol. An aborted DFT-s-OFDM allocation gives each
unissued chunk. Each range adds its bytes to the forced-zero count.

Soft reset
----------

Under ``ctl_quiesce`` the arbiter grants nothing. A granted burst already has all its
data, so the W FIFO drains and the tracker collects the B responses. ``wr_idle`` is high
when the AW register, the push path, the W FIFO and the tracker are empty.
``ctl_clear`` returns every register to its reset value.

Rules decided here
------------------

* ``dm_llr_zero`` and ``dt_llr_zero`` count LLR bytes forced to zero. On a PRB with the
  erase bit the unit counts ``12 Qm`` per layer and chunk instead of ``dm_llr_zero``.
* With an odd PRB count a DFT-s-OFDM chunk has ``ceil(12 N / 8)`` data items and the last
  carries four REs.
* A PRB that reaches the scheduler after the capture is dropped without counting it as
  erased, whatever erased it. Its bytes are counted as forced to zero by the zero-fill.
* A report counts the write errors of its allocation's LLR and zero-fill writes. The
  report's own response counts only in the completion entry.
* EXOKAY counts as a write error, as every response other than OKAY does.
* A W set is credited to an allocation when the set's owner table gives it the
  allocation's first list layer and one of the allocation's data symbols selects the
  set's update. Which sets a report counts is given in the interface specification
  (Report).
* Every report of an aborted slot has the aborted flag, except that of a malformed
  allocation. Reason 32 replaces the reason of admitted allocations only. A report
  written before the abort is not rewritten, and one built before it whose first burst
  has not been granted is built again.
* ``wr_done_flags`` bit 3 is the OR of the dropped-layer flags, bit 4 is set when the
  slot has an allocation zero-filled at validation, bit 5 when it has a malformed one and
  bit 6 when a PRB of one of its allocations fell back.
* ``sol_rpt`` and ``cond_rpt`` are taken one record at a time and matched to a context by
  bank and slot number when they are taken. ``sol_rpt_ready`` and ``cond_rpt_ready`` are
  low while the allocations of the previous record are updated (one cycle per allocation
  hit, plus two) and while the report builder reads a sums word. Items of aborted or
  unknown slots are dropped.
* A DFT-s-OFDM allocation counts PRB-symbols flagged by the power check (0x10) from the
  CP-OFDM demapper's side items, as a CP-OFDM allocation does. The scheduler walks it on
  each staged symbol with the power flag, and the power flag of its chunks is not used.
* A read indexed by a context, allocation, source, data-symbol or beat number returns a
  defined value for every value of its index. The table it reads is padded with zero
  entries up to the power of two that the index can name, and the W FIFO output is
  forced to zero for a pointer past its six entries. The DFT-s-OFDM symbol mask of the
  zero-fill engine is padded with ones instead, so a symbol past the thirteenth is
  skipped. No reachable state reads a padded entry, and ``make elab`` checks both builds
  for index reads that can pass the end of their array.

Verification
------------

The unit testbench (``dv/unit/wr``) acts as ``cm_ctl``, the demappers, ``cm_solve``,
``cm_cond`` and the memory. It builds table banks from allocation records, sends LLR
bytes that are a fixed function of (slot, allocation, data symbol, PRB, subcarrier,
layer position, bit), and answers writes with random ``awready``, 90% ``wready``,
random B latency and injected SLVERR. Expected addresses and values come from the
memory layouts of the interface specification. The scoreboard checks that every LLR
byte is written exactly once with the right value, that no other byte is written, every
report field and every completion entry. For an aborted slot each data symbol of each
allocation must read as delivered chunks followed by zero-filled ones.

The slots run back to back and cover every layer count and modulation, mixed
allocations on one PRB, two data-symbol bitmaps, rejected and malformed allocations, an
invalid slot header, an abort in mid-slot with the write port stalled and the next slot
running beside the zero-fill, a second abort while the first zero-fill runs (production
size), DFT-s-OFDM chunks (odd and even PRB counts), erased PRBs, write errors, and a soft
and a hard reset in mid-slot, each followed by a slot that starts in the first cycle
after the reset. A watchdog bounds the run.

The last slot at the small size has four DFT-s-OFDM allocations of one PRB and BPSK,
each with a 12-byte chunk that starts 2 bytes into the last beat of a 4 KB page, and
the bench holds each side item back for 8 cycles. Each chunk then has two one-beat
bursts, and the second one's beat is packed only on the side item's flush, after the
first burst has pushed its beat. The chunk bytes must read back as sent, and the
writer's checker asserts that the write port never takes a DFT-s-OFDM beat from an empty
FIFO (``a_tp_take_beat``). Without ``owed_q`` this slot writes a stale beat, the check
fires and the run ends on the watchdog.

Two of every three slots run with MMSE-IRC on. The bench draws ``K_p`` (up to the free
layers of the PRB), the fallback bit, ``pa`` of both updates (one in eight at
``2^32 - 1``, so that the 42-bit sum is needed) and ``sol_rpt_vdrop`` from a hash of slot,
PRB and update, so these draws take nothing from the random stream of a seed. Slots
with MMSE-IRC off send random ``pa`` as well, which the writer must not count. Half of the
erased PRBs have ``K_p = 0`` and the rest fall back, so a ``K_p`` or fallback taken from
an erased PRB changes a report. The bench predicts the flags, the smallest ``K_p``, the
mean residual power, the fallback and dropped-column counts and completion flag 6 on its
own from what it sent, and it fails if no report has a nonzero value in any one of the
four fields.

Two slots at each size cover the report sums:

* In the gain-0 slot one layer has gain 0, SINR 0 and the dropped flag on every W set,
  and its LLRs arrive as zeros counted as forced to zero, as ``cm_solve`` sends a layer
  whose gain is zero. Besides the usual prediction from what the bench sent, the report
  must show that layer dropped, with zero mean gain, SINR and saturation, and with all
  ``L / nu`` of its LLRs forced to zero. The bench fails if no report carries the layer.
* The held-back slot sends the W sets and antenna record of its last PRB only after
  every write of that PRB has its B response, plus 200 cycles. A report of an
  allocation on that PRB that is written before the records have been taken fails the
  bench, and the means must include the late sets.

Six slots at each size cover when a report is written, and whether:

* In three slots allocation 0 has one layer on PRBs 0 to ``n0 - 1`` (``n0`` from 1 to a
  third of the PRBs, at most 64) and one data symbol, and allocations 1 and 2 have one
  layer each on PRB ``n0``. The bench sends PRB ``n0`` only once every LLR byte of
  allocation 0 is written and answered, so that its report is ready, and answers the
  bursts of these slots 1 to 120 cycles after their last beat. The writes of PRB ``n0``
  then often wait for B when the report has been built.
* In one slot allocation 0 is malformed only by a report address 4 to 60 bytes into its
  64-byte line (reason 5), beside an admitted allocation. Its report bytes are not
  registered, so any write there fails the bench.
* In two aborted slots, one aborted before its first PRB and one after it, allocation 0
  is admitted (2 PRBs, 13 data symbols) and allocations 1 to 3 are malformed, each of a
  class drawn from N = 0, nu = 0, modulation 6, an empty or full bitmap and an
  unaligned LLR base. Their reports must have flags 0x4.

At the address of every report's first burst the bench counts the LLR and zero-fill
bursts of the report's slot that still wait for B, and fails if there is one, except for
a malformed allocation. It also fails if no built report ever waited at its first burst.
With the report's request not held at the grant, every one of the six writer tests
fails this check.

The power, erased and distance counts of a DFT-s-OFDM allocation are predicted from the
flags of the PRB-symbols that the bench sent before the abort, and from the chunks it
sent. Where the abort overtakes PRBs that are still staged, the bench can't know which of
them the scheduler saw, so the count must lie between the PRBs retired before the abort
and those sent before it. A further aborted slot at each size raises the abort only once
every PRB sent has retired, so its counts are checked exactly. ``tb_wr_allocs4`` builds the
unit with ``ALLOCS`` = 4 and runs the first four allocations of each small slot.

Slots with one data symbol per PRB and one allocation per layer follow slots whose
reports are still being built, so that report reads of the sums RAM wait on record walks.
The bench counts the cycles in which a report read waits and fails if there are none
(with ``ALLOCS`` of 6 or more). There are four such slots at the small size, because
with the oldest slot's reports first the overlap of a slot's reports with the next
slot's walks is short.

The bound checker ``cm_wr_sva`` holds the AXI handshake rules, burst shape, 4 KB
boundaries, beat counts against ``awlen``, write data behind its address, the
``dm_llr`` framing, one retire per PRB head, the abort acknowledge, issue-once of every
chunk, each context's count of chunks in flight against its own tally, the zero-fill
share, and the report sums intake (a record hits one context, the walk and a report
never read the sums RAM in the same cycle, and a report read is granted within
``ALLOCS + 2`` cycles). It also holds the ordering bounds:

* ``a_rr_once`` and ``a_rr_bound``: a waiting completion entry, report or chunk burst is
  passed by each other rotating source at most once and by at most seven grants.
* ``a_done_bound``: a complete context is passed by at most two completions.
* ``a_rpt_bound``: a ready report is passed by at most ``3 x ALLOCS - 1`` reports, each
  counted when it is written after being taken while the ready report waited.
* ``a_rpt_grant_ready``, ``a_rpt_grant_aborted``, ``a_rpt_grant_aligned`` and
  ``a_rpt_grant_flag``: the first burst of a report is granted only while the report is
  ready, built for its slot's present abort state, at a 64-byte-aligned report address,
  and with the aborted flag only for an admitted or zero-filled allocation.
* ``a_rpt_after_sums``: when the report of an admitted allocation that was not aborted
  reads the sums RAM, the sets of every update it uses and the antenna record of its last
  PRB have been taken. The checker keeps its own marks from the ``sol_rpt`` and
  ``cond_rpt`` handshakes, so it does not read the design's marks.
* ``a_landed_rise``: the design's marks never fall while a context keeps its slot.

For a proof at the unit level, the marks are ``u_sum.landed_q`` (three 9-bit fields per
context: update 0, update 1, antenna records) and the condition of each allocation is
``sums_landed_q`` in ``cm_wr_alloc``. The report-ready term is
``complete && llr_quiet && sums_landed_q``. A fixed-priority arbiter in place of the
rotation trips ``a_rr_once`` and ``a_rr_bound`` in the unit bench at both sizes.

.. list-table:: Measured at the production size (seed 1, both AXI ready signals 90%)
   :header-rows: 1

   * - Case
     - Cycles per PRB-symbol
     - Write beats per PRB-symbol
   * - 16 layers of 256QAM (four 4-layer allocations)
     - 26.2
     - 23.4
   * - 16 single-layer allocations, mixed modulations
     - 31.8
     - 25.1

Synthesis at the slow corner with the 2,500 ps clock (``make synth SYN_UNITS=cm_wr
SYN_PARAMS=...``, see ``syn/README.rst``) gives the figures below. The full size is
measured on commit abce495 under the port budgets of ``syn/budgets.tsv``. The small sizes
are measured on commit ee69130 with 500 ps port delays. That RTL has the registered chunk
counts and the registered fresh flag of the sums RAM, and lacks the narrower table input
of the contexts, the split sums RAM, the DFT-s-OFDM input slice and the registered
readies. Slack is the tool's layout estimate.

.. list-table::
   :header-rows: 1

   * - Size
     - Cells
     - Registers
     - Slack (ps)
   * - 16 layers, 64 antennas, 273 PRBs, 24 allocations
     - 494,530
     - 95,586
     - +13
   * - 4 layers, 8 antennas, 6 PRBs, 24 allocations
     - 346,933
     - 64,894
     - +14
   * - 4 layers, 8 antennas, 6 PRBs, 4 allocations
     - 161,650
     - 32,413
     - 0

With the report sums in flops the unit would be 797,006 cells at full size and miss the
clock by 9 ps on ``sol_rpt_sinr``. At both small sizes the latest path runs from the
update stage of the sums RAM into its write data, through a 42-bit SINR sum that synthesis
builds as a ripple-carry chain, which is enough to meet the clock. At full size the latest
path by the layout estimate runs from the walk register of the sums intake to
``sol_rpt_ready`` against its output budget, and the latest internal paths run into a
per-allocation counter from the registered chunk counts and from the DFT-s-OFDM input
slice, each with about 50 ps to spare. The two sums RAMs are 39 register-file macros of 32
words by 46 bits there.

The contexts are the largest block. Each of the ``3 x ALLOCS`` allocations keeps its table
record (the fields that are read, about 190 bits), 205 bits of counters and the 117-bit
DFT-s-OFDM distance tally in flops. The two small builds differ by 60 such allocations,
185,283 cells and 32,481 registers, so at 24 allocations the per-allocation state and the
logic that selects it are over half of the cells and half of the registers. The staging
buffers (24,576 bits at production) and the four chunk images (14,336 bits) are the other
large blocks.

Layout
------

We lay out the unit whole at 4 layers, 8 antennas, 6 PRBs and 4 allocations, the least
size that is linted and tested (``PNR_SIZE_cm_wr`` in ``pnr/pnr.mk``). Its modules then
have no borders of their own, so a path such as the DFT-s-OFDM side counts into a report
counter is timed in one piece, and only the unit's ports carry budgets
(``syn/budgets.tsv``). The figures are in the layout notes (``pnr/README.rst``,
Results).

At 4 allocations the two sums RAMs are built from flops. At 24 allocations they are 39
register-file macros, whose clock pins pull the clock tree's latency at every flop to
440 to 495 ps. With the sums in macros at the layout size, hold at the ports of the
contexts misses by up to 326 ps, which hold repair cannot close, so a layout at 24
allocations needs input minimum delays that allow for that latency.
