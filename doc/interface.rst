Interface specification
=======================

Cantaloupe-MIMO is controlled through an AXI4-Lite register port and moves all data
through shared memory with three AXI4 read managers and one AXI4 write manager. Numeric
formats inside the block are in :doc:`numerics`.

All multi-byte fields in memory are little endian. Addresses are byte addresses of
``CM_ADDR_W`` = 40 bits.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Production
     - Small (formal and most random tests)
     - Meaning
   * - ``LAYERS``
     - 16
     - 4
     - layers detected per PRB, even
   * - ``ANTENNAS``
     - 64
     - 8
     - receive antennas, a multiple of 4, at least 8
   * - ``PRBS``
     - 273
     - 6
     - PRBs of the carrier
   * - ``ALLOCS``
     - 24
     - 24
     - allocations per slot descriptor, 1 to 24

The AXI data width is ``DW`` = 8 x ``ANTENNAS`` bits, so one beat is ``ANTENNAS`` bytes
and one RE of all antennas is four beats.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset, also the AXI reset of all four interfaces
   * - ``s_axil_*``
     - in/out
     - 12-bit address, 32-bit data
     - AXI4-Lite subordinate: ``awaddr awprot awvalid awready wdata wstrb wvalid wready
       bresp bvalid bready araddr arprot arvalid arready rdata rresp rvalid rready``
   * - ``m_axi_a_*``
     - in/out
     - ``DW`` data, 5-bit ID
     - read manager A (samples of even PRB-symbols): ``arid araddr arlen arsize arburst
       arvalid arready rid rdata rresp rlast rvalid rready``
   * - ``m_axi_b_*``
     - in/out
     - ``DW`` data, 5-bit ID
     - read manager B (samples of odd PRB-symbols), same signals as A
   * - ``m_axi_c_*``
     - in/out
     - ``DW`` data, 5-bit ID
     - read manager C (descriptors, health masks, estimate records), same signals as A
   * - ``m_axi_w_*``
     - in/out
     - ``DW`` data, 4-bit ID
     - write manager (LLRs, reports, completion entries): ``awid awaddr awlen awsize
       awburst awvalid awready wdata wstrb wlast wvalid wready bid bresp bvalid bready``
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` nonzero

A burst is issued in the first cycle in which its address is presented (``arvalid`` or
``awvalid`` high). Every read burst is INCR with ``arsize`` equal to the full data width,
at most 256 beats, aligned to the beat, and never crosses a 4 KB boundary. Each read
manager keeps up to 32 bursts outstanding. Read data may return in any ID order and may
interleave beats of different IDs. Write bursts are INCR, full width, never cross 4 KB,
and use byte strobes on partial beats. Write data follows the order of the write
addresses, and the first beat of a burst is offered (``wvalid``) in the cycle after its
AW handshake at the earliest.

Registers
---------

All registers are 32 bits wide. Writes with a strobe other than ``4'hF`` write only the
strobed bytes. Reads of unmapped offsets return zero with OKAY; writes to them are
ignored with OKAY. ``RO`` fields ignore writes. ``W1C`` bits clear where a one is
written.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x434D0100
     - block identifier and version
   * - 0x004
     - ``PARAM0``
     - RO
     - build
     - [7:0] ``LAYERS``, [15:8] ``ANTENNAS``, [31:16] ``PRBS``
   * - 0x008
     - ``PARAM1``
     - RO
     - build
     - [7:0] ``ALLOCS``
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: take descriptors from the ring. [1] ``SOFT_RESET``: write 1 to
       start a soft reset; reads 1 until the reset is done, then clears itself
   * - 0x014
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``READY``: not in soft reset. [1] ``BUSY``: a slot is between its start and
       its completion entry. [2] ``ZFILL``: set from a slot's abort until the writer
       reports the slot's last write response, before its completion entry. [3]
       ``CQ_WAIT``: a completion waits for queue space
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CQ``: a completion entry was written
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] ``CQ``
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - descriptor ring base [31:0]; bits [9:0] read as zero
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] base [39:32]
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 1
     - [8:0] entries, a power of two from 1 to 256
   * - 0x02C
     - ``RING_HEAD``
     - RW
     - 0
     - [15:0] producer index, written by software (the doorbell)
   * - 0x030
     - ``RING_TAIL``
     - RO
     - 0
     - [15:0] consumer index: descriptors taken by the block; advances on the last beat
       of the descriptor read
   * - 0x040
     - ``CQ_BASE_LO``
     - RW
     - 0
     - completion queue base [31:0]; bits [4:0] read as zero
   * - 0x044
     - ``CQ_BASE_HI``
     - RW
     - 0
     - [7:0] base [39:32]
   * - 0x048
     - ``CQ_SIZE``
     - RW
     - 1
     - [8:0] entries, a power of two from 1 to 256
   * - 0x04C
     - ``CQ_HEAD``
     - RW
     - 0
     - [15:0] consumer index, written by software
   * - 0x050
     - ``CQ_TAIL``
     - RO
     - 0
     - [15:0] producer index: entries written by the block
   * - 0x060
     - ``CLIP_THRESH``
     - RW
     - 0x0010
     - [15:0] clipped mantissas of one antenna on one PRB at which the antenna is masked
       on that PRB. A clipped mantissa is an I or Q value of -32768 or 32767 on any sample
       the block reads for the PRB
   * - 0x064
     - ``DEAD_THRESH``
     - RW
     - 0x00000100
     - [31:0] UQ16.16 whitened estimate energy of one antenna below which it is masked
       as dead on that PRB
   * - 0x068
     - ``BURST_THRESH``
     - RW
     - 0x2000
     - [15:0] UQ4.12 ratio of received to expected power of a PRB-symbol above which it
       is flagged as an interference burst
   * - 0x06C
     - ``NOISE_FLOOR``
     - RW
     - 0x0001
     - [15:0] noise variance code; a smaller noise variance is raised to it and flagged
   * - 0x070
     - ``RD_TIMEOUT``
     - RW
     - 0x1000
     - [15:0] read timeout in cycles, counted from the cycle before a burst is issued.
       The block checks one burst per cycle, so a burst times out in a cycle from
       ``RD_TIMEOUT`` to ``RD_TIMEOUT + 31`` cycles after that, unless its last beat was
       accepted in an earlier cycle. 0 disables the timeout
   * - 0x074
     - ``EVM_THRESH``
     - RW
     - 0x4000
     - [15:0] UQ4.12 ratio of measured to predicted decision distance of a PRB-symbol
       above which it is flagged as a burst
   * - 0x078
     - ``CYCLE_LO``
     - RO
     - 0
     - free-running cycle counter [31:0]; a read also captures [63:32]
   * - 0x07C
     - ``CYCLE_HI``
     - RO
     - 0
     - counter [63:32] as captured by the last read of ``CYCLE_LO``
   * - 0x080
     - ``SLOTS_DONE``
     - RO
     - 0
     - completion entries written
   * - 0x084
     - ``SLOTS_ABORTED``
     - RO
     - 0
     - slots aborted at their deadline
   * - 0x088
     - ``LAST_DURATION``
     - RO
     - 0
     - cycles from the start of the last completed slot to the cycle after the B
       response of its completion entry

At most four slots can be between their start and their completion entry.
Further descriptors wait in the ring.

Reserved register bits read as zero. ``RING_SIZE`` and ``CQ_SIZE`` must be written with
a power of two; other values are stored, but the entry positions are then undefined.

Ring indices are free-running 16-bit counters. Entry ``i`` of a ring of ``N`` entries
is at ``base + (i mod N) x stride``. The ring is empty when head equals tail and full
when head minus tail equals ``N``. A ``RING_HEAD`` write that would make head minus tail
exceed ``RING_SIZE`` is ignored.

Slot inputs in memory
---------------------

Each slot names its own buffers in its descriptor. ``NP`` is ``PRBS``, ``NA`` is
``ANTENNAS`` and ``NL`` is ``LAYERS``.

Received samples
~~~~~~~~~~~~~~~~

A sample is a 16-bit signed I mantissa followed by a 16-bit signed Q mantissa. The value
is ``(I + jQ) x 2^e``, with ``e`` taken from the exponent plane. The samples of symbol
``l`` (0 to 13), PRB ``p``, subcarrier ``s`` (0 to 11) and antenna ``a`` are at

  ``sample_base + ((l x NP + p) x 12 + s) x 4 NA + 4 a``

so one RE is four beats and one PRB-symbol is 48 beats at ``48 x NA`` bytes. Only
the symbols in the union of the data-symbol bitmaps of the allocations on a PRB are read.
``sample_base`` must be 64-byte aligned.

Exponent plane
~~~~~~~~~~~~~~

One beat of ``NA`` bytes per PRB-symbol, at ``exponent_base + (l x NP + p) x NA``, so
``exponent_base`` must be aligned to the beat. The 4-bit unsigned exponent of antenna
``a`` is in byte ``a / 2``, in bits [3:0] for even ``a`` and [7:4] for odd ``a``. Bytes
``NA/2`` and above are ignored.

Estimate record
~~~~~~~~~~~~~~~

One record per channel update ``u`` (0 or 1) and PRB ``p``, at
``estimate_base + (u x NP + p) x R`` with ``R = (4 NL + NL/2 + 2) x NA`` bytes
(74 beats in production). ``estimate_base`` must be aligned to the beat.

.. list-table::
   :header-rows: 1

   * - Offset in record
     - Size
     - Content
   * - ``(k x NA + a) x 4``
     - 4
     - H of layer ``k``, antenna ``a``: 16-bit I, 16-bit Q mantissa
   * - ``4 NL NA + (k x NA + a) / 2``
     - nibble
     - exponent of layer ``k``, antenna ``a``, bits [3:0] for even ``a``, else [7:4]
   * - ``4 NL NA + NL NA / 2 + 2 a``
     - 2
     - noise variance code of antenna ``a``

The noise variance code holds a 5-bit exponent ``E`` in [15:11] and an 11-bit mantissa
``M`` in [10:0]. The variance is ``M x 4^E`` in squared sample units at exponent zero.
A code below ``NOISE_FLOOR`` (``M x 4^E`` compared as values) is raised to
``NOISE_FLOOR``, and the antenna is flagged in the report. The record is read whole for
every used update of every processed PRB.

Health mask
~~~~~~~~~~~

Eight bytes at ``health_address`` (8-byte aligned), read once per slot. Bit ``a`` set
means antenna ``a`` is faulty and is masked on every PRB of the slot.

Descriptor ring
---------------

A descriptor is a ring entry of 1,024 bytes, of which the block reads the first
``64 + ALLOCS x 32`` bytes. The header is sixteen 32-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - slot id, returned in reports and the completion entry
   * - 0
     - [23:16]
     - allocation count, 0 to ``ALLOCS``
   * - 0
     - [27:24]
     - update count, 1 or 2
   * - 1
     - [3:0], [11:8]
     - update symbols ``s0`` and ``s1`` (``s1`` is ignored with one update)
   * - 2, 3
     - [31:0]
     - deadline, absolute value of the cycle counter [63:0]; zero means none
   * - 4, 5
     - [39:0]
     - ``sample_base``
   * - 6, 7
     - [39:0]
     - ``exponent_base``
   * - 8, 9
     - [39:0]
     - ``estimate_base``
   * - 10, 11
     - [39:0]
     - ``health_address``
   * - 12 to 14
     -
     - MMSE-IRC fields (``residual_base``, ``K_max``, ``gamma``), see MMSE-IRC below
   * - 15
     -
     - reserved, ignored

Symbol ``l`` uses update 0 when the slot has one update or when ``2 l <= s0 + s1``, and
update 1 otherwise. The used updates of a PRB are those that the symbols read on it
select.

Allocation record ``i`` is eight words at byte ``64 + 32 i``. The layouts do not change
with ``ALLOCS``. The allocation-count field of the header, the allocation index of a
report and the allocation count of a completion entry keep their widths in every build.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [8:0]
     - first PRB ``p0``
   * - 0
     - [24:16]
     - PRB count ``N``, at least 1
   * - 1
     - [15:0]
     - layer indices, four 4-bit fields in list order, [3:0] first
   * - 1
     - [18:16]
     - layer count ``nu``, 1 to 4
   * - 1
     - [22:20]
     - modulation: 0 pi/2-BPSK, 1 QPSK, 2 16QAM, 3 64QAM, 4 256QAM
   * - 1
     - [24]
     - transform precoding (DFT-s-OFDM)
   * - 2
     - [13:0]
     - data-symbol bitmap, bit ``l`` for symbol ``l``
   * - 3
     -
     - reserved
   * - 4, 5
     - [39:0]
     - LLR base, 64-byte aligned
   * - 6, 7
     - [39:0]
     - report address, 64-byte aligned

With modulation order ``Qm`` (1, 2, 4, 6, 8) and ``S`` data symbols, the LLR count of an
allocation is ``L = 12 x N x nu x Qm x S`` bytes.

Validation
~~~~~~~~~~

Validation reads the descriptor and sorts each allocation into one of three classes.

* An admitted allocation is processed and written.
* A malformed allocation has a field outside its legal encoding: ``p0 + N`` above
  ``PRBS`` or ``N`` zero, ``nu`` 0 or above 4, a layer index at or above ``LAYERS``,
  modulation above 4, a bitmap that is empty or has 14 symbols, an LLR base or report
  address not 64-byte aligned, or ``LLR base + L`` above 2^40. Its LLR count is zero,
  nothing is written but its report, which gives the reason.
* A rejected allocation is well formed but conflicts. It is zero-filled for its full
  count ``L`` and flagged. The conflicts are a layer index that appears twice in its own
  list, a layer index that an earlier admitted allocation uses on an overlapping PRB,
  pi/2-BPSK or transform precoding with ``nu`` above 1, transform precoding with ``N``
  not of the form ``2^a 3^b 5^c``, and transform-precoded allocations beyond 273 PRBs in
  total in the slot (the store holds 3,276 subcarriers). Conflicts are resolved in
  descriptor order, so the later allocation is rejected.

The whole slot is refused, with no LLR and no report written, when the descriptor read
fails or the allocation count is above ``ALLOCS``. The completion entry gives the
reason. Any other header fault (update count not 1 or 2, an update symbol above 13, or
``s0 >= s1`` with two updates) rejects the slot, but every well-formed allocation in it
is zero-filled for its full count and flagged, and every allocation gets its report.
An allocation with several faults reports the lowest of its malformed codes, else 22 when
the header is invalid, else the lowest of its rejected codes (Reason codes, under Report).

Because layer indices are distinct on overlapping PRBs, no PRB carries more than
``LAYERS`` layers.

Output in memory
----------------

LLRs
~~~~

LLRs are 8-bit two's complement values, saturated to [-127, 127], in units of 1/4 of a
natural-log likelihood ratio. A positive LLR favours bit 0. An allocation's codeword is
written frequency first, then time, with layers interleaved per RE, in the order of
*NR; Physical channels and modulation*, sections 6.3.1.3 (layer mapping) and 6.3.1.6
(mapping to virtual resource blocks). The LLRs of data symbol ``j`` (0 to ``S - 1``,
counting the allocation's data symbols in ascending order) and PRB ``p`` form one chunk
of ``12 nu Qm`` bytes at

  ``LLR base + (j x N + (p - p0)) x 12 nu Qm``

ordered by subcarrier, then layer in list order, then bit. With transform precoding the
chunk of data symbol ``j`` is ``12 N Qm`` bytes at ``LLR base + j x 12 N Qm``, in
time-sample order after the IDFT. Every byte of ``[LLR base, LLR base + L)`` is written
exactly once per slot. A byte written as zero because of rejection, erasure, a dropped
layer or an abort counts as forced to zero in the report.

Report
~~~~~~

Each allocation of a slot that is not refused gets one 128-byte report at its report
address. A malformed allocation has no LLR writes, and its report waits for none. For
every other allocation, the report's first write burst is issued only when all of these
hold:

* Every LLR write of the allocation, zero-fill included, has been issued.
* Every LLR and zero-fill write of its slot that has been issued, for any allocation of
  the slot, has its B response, and no LLR chunk that the writer has formed for the slot
  is waiting to be issued. A chunk is formed when its PRB-symbol reaches the writer,
  which the ports do not show.
* For an admitted allocation that was not aborted, the W sets and antenna measurements
  of the allocation's last PRB have been added to its report.

The second condition covers the whole slot, so the report of a finished allocation can
wait for writes of other allocations. In an aborted slot it can be held back by the
zero-fill writes of the other allocations of the slot.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
   * - 0x00
     - [15:0] slot id, [20:16] allocation index, [31:24] reason code
   * - 0x04
     - flags: [0] aborted, [1] zero-filled, [2] malformed, [3] erased PRBs, [7:4] dropped
       layers in list order, [8] noise floor applied, [9] write error, [10] power burst,
       [11] distance burst
   * - 0x08
     - LLR count ``L``
   * - 0x0C
     - LLRs forced to zero
   * - 0x10
     - PRB-symbols flagged by the power check
   * - 0x14
     - erased PRBs
   * - 0x18
     - write responses other than OKAY on this allocation's writes
   * - 0x1C
     - PRB-symbols with data of this allocation on which the distance check fired on any
       layer
   * - 0x20 + 4i
     - layer ``i`` (list order) mean SINR, UQ20.12 linear
   * - 0x30 + 4i
     - layer ``i`` mean gain mu, UQ0.16 in [15:0]
   * - 0x40 + 4i
     - layer ``i`` saturated LLRs
   * - 0x50 + 4i
     - layer ``i`` LLRs forced to zero
   * - 0x60
     - health mask of the slot as read, all 64 bits (zero when the read failed)
   * - 0x68
     - OR over the allocation's PRBs of the clip flags, 64 bits
   * - 0x70
     - OR over the allocation's PRBs of the dead-energy flags, 64 bits
   * - 0x78
     - OR over the allocation's PRBs of the noise-floor flags, 64 bits

A layer is dropped in a W set when the Cholesky pivot guard drops it or when its LLR
multiplier and shift turn every demapper input into a zero LLR, which includes every
layer with gain code 0 (the substitution numerics, "Dropped layers"). Flag ``4 + i`` is
set when layer ``i`` is dropped in any W set that the allocation used, and the completion
entry's dropped-layer flag is the OR of these flags over the slot's allocations. In a
CP-OFDM allocation every LLR of a dropped layer in that set is zero and counts as forced to
zero. A transform-precoded allocation takes its LLRs from the chunk demapper, whose scale
comes from the SINR over all its PRBs, so there the drop sets only the flag. The SINR and
gain of a dropped layer enter the means as computed, whatever the cause of the drop.

The block forms one W set per PRB and used update. An allocation uses the sets of its
PRBs whose update at least one of its own data symbols selects. Means are taken over
those sets, erased sets excluded, and truncated; with no such set they are zero. Unused
layer fields are zero. A zero-filled allocation counts ``L / nu`` forced-zero LLRs on
each of its layers.

A report's fields, flags and reason code included, are taken when the block builds the
report, before its first write burst is issued. A report whose slot is aborted after it
was built, but before its first burst has been granted to the write port, is built
again. The grant comes a few cycles before the burst is issued. The write-response count
and flag 9 cover the responses that arrived before the last build; the completion entry
counts them all. An allocation whose report address is not 64-byte aligned gets no report, and the
completion entry's malformed flag covers it. The health mask is read for every slot that
is not refused.

For a transform-precoded allocation, 0x10 counts its PRB-symbols with data that the power
check flagged, as for a CP-OFDM allocation. A burst on one data symbol that hits several
of the allocation's PRBs therefore counts once for each of them, although it de-weights a
single chunk. 0x1C counts its PRB-symbols with data on which the CP-OFDM demapper's check
fired on any layer of the shared PRB-symbol, and a chunk whose own check fired counts all
``N`` PRB-symbols of its data symbol. Flag 11 is set when 0x1C is nonzero.

In an aborted slot, every report built after the abort has the aborted flag (bit 0),
except that of a malformed allocation, which has nothing to abort. A report whose first
burst was granted before the abort keeps its own code and has the aborted flag clear. An admitted allocation whose
report is built after the abort has reason code 32 and the zero-filled flag (bit 1)
clear, also when the abort came before any of its LLRs were written and every byte of it
was zero-filled. The zero-filled flag marks only allocations zero-filled at validation,
which are the rejected allocations and those of a slot with an invalid header (reason
codes 16 to 22). When their report is built after the abort, they keep their own reason
code and the zero-filled flag beside the aborted flag.

.. list-table:: Reason codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - admitted
   * - 1 to 5
     - malformed: PRB range, layer count or index, modulation, bitmap, address
   * - 16
     - rejected: layer index taken on an overlapping PRB
   * - 17
     - rejected: layer index repeated in the allocation's own list
   * - 18, 19
     - rejected: pi/2-BPSK or transform precoding with more than one layer
   * - 20, 21
     - rejected: transform-precoding size, store capacity
   * - 22
     - zero-filled because the slot header was invalid
   * - 32
     - admitted, with the report built after the slot was aborted at the deadline

Completion queue
~~~~~~~~~~~~~~~~

Each slot taken from the ring produces one 32-byte entry at
``CQ base + (CQ_TAIL mod CQ_SIZE) x 32``, unless a soft reset abandons it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
   * - 0x00
     - [15:0] slot id, [23:16] status, [28:24] allocation count
   * - 0x04
     - [15:0] descriptor ring index
   * - 0x08
     - flags: [0] aborted, [1] erased PRBs, [2] write error, [3] dropped layer, [4]
       allocations zero-filled at validation, [5] malformed allocations
   * - 0x0C
     - write responses other than OKAY
   * - 0x10
     - erased PRBs of the slot, each counted once
   * - 0x14
     - cycle counter [31:0] when the block requested the descriptor read, three or more
       cycles before the read is issued and more while manager C is busy
   * - 0x18
     - cycle counter [31:0] when the writer reported the slot's last write response
   * - 0x1C
     - reserved, zero

For status 2 the slot id and allocation count fields hold no meaning. Status is 0
done, 1 aborted at the deadline, 2 descriptor read failed, 3 allocation
count above ``ALLOCS``, 4 invalid header (allocations zero-filled). An aborted slot
with an invalid header reports 1. The allocation-count field holds the low five bits of
the descriptor's count. A completion entry whose own write fails still advances
``CQ_TAIL``. The entry is written only after every LLR and report write of its slot has
its B response. ``CQ_TAIL`` advances and ``IRQ_STATUS.CQ`` is set only after the entry's
own B response.

MMSE-IRC
--------

With MMSE-IRC on, each PRB and used update gets up to 12 extra columns that describe the
interference seen on the DMRS, and the W of the PRB's layers rejects that interference
instead of treating it as white noise. The channel estimator writes the DMRS residuals
beside its estimates, and software enables the feature per slot with ``K_max`` and
``gamma``. The arithmetic is in :doc:`numerics/irc`.

Descriptor fields
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 12, 13
     - [39:0]
     - ``residual_base``
     - base of the residual records, 64-byte aligned
   * - 14
     - [3:0]
     - ``K_max``
     - largest number of interference columns on any PRB, 0 to 12
   * - 14
     - [15:4]
     - reserved
     - ignored
   * - 14
     - [31:16]
     - ``gamma``
     - weight ``G 2^-12`` of the residual covariance (UQ4.12, 0 to 16 - 2^-12)

MMSE-IRC is on for a slot when ``gamma`` and ``K_max`` are both nonzero. Only then are
the fields validated: a ``K_max`` above 12 or a ``residual_base`` with any of bits [5:0]
set is an invalid header field, with the same effect as the other header faults (every
well-formed allocation zero-filled and flagged with reason code 22, completion status 4).
When either field is zero, ``residual_base`` is ignored and no residual is read. The
settings belong to the slot, so consecutive slots may use different ones.

Interference columns per PRB
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each PRB the block uses

  ``K_p = min(K_max, NL - L_p, 12)``

interference columns, where ``L_p`` is the number of layers of the admitted allocations on
the PRB. ``K_p`` is 0 for every PRB when MMSE-IRC is off, and a PRB with ``NL`` layers has
``K_p = 0``. A PRB with ``K_p = 0`` is processed exactly as with MMSE-IRC off and reads no
residual record.

Residual record
~~~~~~~~~~~~~~~

One record per used update ``u`` and PRB ``p`` with ``K_p > 0``, at

  ``residual_base + (u x NP + p) x 49 NA``

so one record is 49 beats. It holds the residuals ``e_s = y_s - H x_s`` of the 12 DMRS
REs (``s`` = 0 to 11) of the DMRS symbol from which update ``u`` was estimated, in the
sample format.

.. list-table::
   :header-rows: 1

   * - Offset in record
     - Size
     - Content
   * - ``a / 2``
     - nibble
     - exponent ``e_a`` of antenna ``a``, bits [3:0] for even ``a``, else [7:4] (bytes
       ``NA/2`` to ``NA - 1`` are ignored)
   * - ``NA + (s x NA + a) x 4``
     - 4
     - residual of RE ``s``, antenna ``a``: 16-bit I, 16-bit Q mantissa, value
       ``(I + jQ) 2^e_a``

The residuals are in the units of the samples and of the noise variance codes, so the
block whitens them with the noise codes of the same update's estimate record. The block
reads the record on manager C immediately after the estimate record of the same PRB and
update, as part of that PRB's reads.

The estimator must scale the residuals so that their noise power is unbiased. Where no
interference is present, the expected value of ``(1/12) x sum over s of |e_s,a|^2`` must
equal the noise variance ``M x 4^E`` of antenna ``a`` in the same update's record, for
every antenna. An estimator that fits ``P`` parameters per antenna to the 12 REs leaves
only ``(12 - P) / 12`` of the noise power in its raw residuals, and must multiply them by
``sqrt(12 / (12 - P))`` before writing them. Residuals that are too small make the block
underestimate the interference, and they do not lower the expected power of the power
check below the base rule.

Processing
~~~~~~~~~~

With ``K_p > 0``, each W set of the PRB is formed from the PRB's layers and ``K_p``
virtual columns built from the whitened residuals, with the layers first in ascending
index and the virtual columns last. The W rows, gains, SINR, error variances, unbias
factors and LLR multipliers of the PRB's layers keep their formats and meaning, and reach
the combiner and the report in the layers' own positions. Virtual columns never produce
LLRs. A virtual column that the pivot guard drops flags no layer.

With ``K_p > 0``, the scalars of a layer outside the PRB's layer mask are written as zero,
as for an erased set. With ``K_p = 0`` every value is as with MMSE-IRC off.

Transform-precoded allocations are processed in the same way. Their PRBs' gains enter
the average as they come out of the IRC set.

Power check
~~~~~~~~~~~

On a PRB with ``K_p > 0`` the noise term of the expected power is
``max(N_live, P_res)`` instead of the live antenna count ``N_live``, where ``P_res`` is
the whitened residual power ``(1/12) x sum over s and live antennas of |e_s,a|^2 /
sigma_a^2`` of the symbol's update. ``P_res`` is zero where no residual was read, so the
term never falls below that of the base rule. Interference that is present on the DMRS
raises the expected power and is not flagged as a burst, while interference that appears
only on a data symbol still is.

Residual read errors
~~~~~~~~~~~~~~~~~~~~

SLVERR, DECERR or a timeout on a read of a residual record makes its PRB fall back to
plain MMSE. Every W set of that PRB is formed with ``K_p = 0`` and ``P_res = 0``, so its
LLRs equal those with MMSE-IRC off. The PRB is not erased and no LLR is forced to zero
because of it. The fallback is counted in the report and flagged in the completion entry.
A read error on the estimate record or the samples of the PRB still erases it, and an
erased PRB is not counted as fallen back. Deadline abort, soft reset and hard reset
treat residual reads like the other reads of the PRB.

Report fields
~~~~~~~~~~~~~

The report keeps its 128 bytes and every field described above. The MMSE-IRC fields use
bits that are zero with MMSE-IRC off: the upper halves of the four gain words and bits
12, 13 and 16 to 19 of the flags word. They are present whatever the allocation's layer count, and the
rule that unused layer fields are zero applies to bits [15:0] of the gain words only.

.. list-table::
   :header-rows: 1

   * - Offset, bits
     - Field
   * - 0x04 [12]
     - at least one PRB fell back (0x38 [31:16] nonzero)
   * - 0x04 [13]
     - at least one virtual column was dropped (0x3C [31:16] nonzero)
   * - 0x04 [19:16]
     - smallest ``K_p`` over the PRBs of the sets counted below
   * - 0x30 [31:16], 0x34 [31:16]
     - mean whitened residual power per live antenna and RE, UQ16.16 noise units, bits
       [15:0] in 0x30 and [31:16] in 0x34
   * - 0x38 [31:16]
     - PRBs of the allocation that fell back, saturated at 65,535
   * - 0x3C [31:16]
     - virtual columns dropped by the pivot guard, summed over the sets counted below,
       saturated at 65,535

The smallest ``K_p`` and the dropped-column count are taken over the W sets that the
allocation used, erased sets excluded, with ``K_p`` as computed from the descriptor (a
PRB that fell back keeps its ``K_p`` here). The residual power of one set is
``floor(256 x P_res / N_live)`` in UQ16.16 (``P_res`` in units of ``2^-8`` noise units,
as the MMSE-IRC numerics form it), zero when ``N_live`` is zero, saturated at
``2^32 - 1``. Its mean is taken over the allocation's unerased sets that read a residual
without error, truncated, and is zero with no such set. Such a set counts also when all
its virtual columns are zero after the scale, so that it is formed without any. With
MMSE-IRC off every field in the table is zero.

The completion entry sets flag 0x08 [6] when any PRB of the slot fell back.

Order where requests meet
-------------------------

* Doorbells. ``RING_HEAD`` may be written at any time. Descriptors are taken in ring
  order whenever ``ENABLE`` is set and a table bank is free, which can be while the
  previous slot runs. A slot starts when the block requests its descriptor read (the
  stamp at 0x14 of its completion entry).
* Slots. Slots are processed in ring order. A slot's PRBs enter the datapath only after
  the previous slot's last PRB has. Completion entries are posted in completion order, so
  an aborted slot that is still zero-filling can complete after its successor.
* Completion order. A slot is complete when every LLR, zero-fill and report write of the
  slot has its B response. Complete slots are handed to the completion queue round-robin
  over the writer's three slot contexts. The completion entry of a complete slot is
  therefore passed by at most two completion entries of other admitted slots whose last B
  response came later. A refused slot's entry is queued in the cycle its descriptor read
  ends and is not counted in this bound.
* Completion queue full. A completed slot waits with ``STATUS.CQ_WAIT`` set until
  ``CQ_HEAD`` leaves room. Processing of later slots goes on, and their completions queue
  behind it in order.
* Write port. The write manager grants whole bursts. Completion entries, reports,
  CP-OFDM chunks and DFT-s-OFDM chunks are served round-robin, and a source that has been
  granted has the lowest priority of the four for the next grant. Zero-fill is granted
  when none of the four requests. It is also granted ahead of them once they have been
  granted three or more write beats since its last grant, counting only beats granted
  while zero-fill had writes left to issue. The count restarts at every zero-fill grant
  and whenever zero-fill has no write left to issue. A burst offered by one of the four
  sources is therefore granted before more than one burst of each other of the four and
  more than four zero-fill bursts are granted, so at most seven grants pass it. A
  zero-fill burst is passed by at most three grants, which gives zero-fill at least one
  write beat in four.
* Reports. A report is ready when the conditions under Report hold. Ready reports are
  built one at a time, those of the oldest slot first and lowest allocation index first
  within a slot. A report that is not ready holds back no other report, so ready reports
  of a younger slot can be written while a report of an aborted slot is held back by the
  zero-fill writes of its slot. A ready report is passed only by reports of the at most
  two slots in the writer that started before its own and by reports of its own slot
  with a lower index, so by at most ``3 x ALLOCS - 1`` reports in all.
* Overlapping output ranges. If software gives two allocations overlapping LLR ranges or
  report addresses, the order of the writes to the shared bytes is free.
* Register port. A read and a write that arrive in the same cycle are both accepted; the
  read returns the value before the write.
* Deadline. The deadline is compared from the time the slot's PRBs may enter the
  datapath, after the previous slot's last PRB has, until the writer reports the slot's
  last write response. When the cycle counter reaches it in that time, the slot is
  aborted, and a deadline that has passed by then aborts the slot at once. No more reads
  of its PRBs are issued, PRBs in flight are erased and not counted as erased PRBs,
  every unwritten LLR byte of every allocation is written as zero, reports built after
  the abort are flagged as under Report, and the completion status is 1. Bytes written
  before the abort keep their values. A refused slot is never aborted. A slot with no
  allocations whose deadline has passed completes with status 0 or 1 (4 or 1 with an
  invalid header).
* Read errors. SLVERR or DECERR on any beat of a read burst, or a timeout of the burst,
  erases the PRB it belongs to. All LLRs of the CP-OFDM allocations' chunks on that PRB
  are written as zero and counted. A transform-precoded allocation transforms an erased
  PRB as zero samples with zero gain. Only a data symbol erased on every one of its PRBs
  is written as zero and counted. An error on a descriptor read refuses the slot; an
  error on the health-mask read treats every antenna as healthy and sets the erased flag
  of no PRB (it is counted in the completion flags as bit 1).
* Write errors. A B response other than OKAY is counted in the report of the allocation
  whose write it answers and in the completion entry. Nothing is retried.

Resets
------

``rst_n`` is the reset of the whole block and of its four AXI interfaces. While it is
low, no ``valid`` or ``ready`` output is high. Every register returns to its reset value
and all processing state is cleared. An access in the first cycle after ``rst_n`` rises
is accepted normally. The block synchronizes the reset with two flops and passes it
through one more flop in each unit. The register port's ready outputs therefore stay low
until the third rising edge of ``clk`` at which ``rst_n`` is sampled high and can rise
just after it, so such an access completes at the fourth edge. No other ``valid`` or
``ready`` output rises earlier. The interconnect and memory must be reset with it.

A soft reset (``CTRL.SOFT_RESET``) resets the block alone while the system runs.
``STATUS.READY`` drops, the block stops taking descriptors and issuing read or write
addresses, sends the data beats of every write burst whose address was issued (with
``wstrb`` zero where it has no data), accepts every outstanding R and B beat, and then
clears all processing state. A read that never returns keeps the block in soft reset, and
only ``rst_n`` recovers it. Slots in flight are abandoned without completion entries.
Configuration registers (``CTRL.ENABLE``, bases, sizes, thresholds, ``IRQ_ENABLE``) keep
their values. ``RING_HEAD``, ``RING_TAIL``, ``CQ_HEAD``, ``CQ_TAIL``, ``IRQ_STATUS``, the
slot counters and ``LAST_DURATION`` return to zero when the reset clears the processing
state at its end. Until then they keep their values, except that a descriptor read or
completion entry write already issued still counts when it ends, a deadline can still
abort a slot, and ``IRQ_STATUS`` can still be cleared. Writes to ``RING_HEAD`` and
``CQ_HEAD`` are ignored until the reset is done. The cycle counter keeps running.
``STATUS.READY`` and the clearing of ``CTRL.SOFT_RESET`` show that the block accepts
doorbells again. The register port stays live throughout.
