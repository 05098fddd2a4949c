RAMs
====

Every array that the units hold as memory goes through one of two wrappers in
``rtl/common``. ``cm_ram_2p`` has one write port and one read port, and a read of the
word being written in the same cycle returns the old data. ``cm_ram_1p`` has one port,
and a write returns no data. Both give read data one cycle after the read and hold it
until the next read.

Inside, the wrapper picks its build from ``WIDTH`` and ``DEPTH``:

* An array of 4,096 bits or less stays in flops.
* A larger two-port array is tiled from the ASAP7 register file macros
  (``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``).
* A larger single-port array is tiled from the ASAP7 single-port macros
  (``fakeram7_256x32``, ``fakeram7_128x64``, ``fakeram7_64x256``, ``fakeram7_256x256``,
  ``fakeram7_2048x39``).

A flop array whose depth is not a power of two still has a read mux over every address.
An address past the last word reads the word that the mux tree reaches when each address
bit that can only lead past the end is ignored (of 28 words, addresses 28 to 31 read
words 24 to 27). Every tool then builds the same read, with no logic beyond the mux of the
real words. Reading zero there costs ``cm_chol`` 53 ps at full size (``make synth
SYN_UNITS=cm_chol``). A write past the last word is dropped. No user addresses past the
end in operation. The flop FIFO ``cm_fifo`` reads zero past its last word instead,
because the folded read slows the proofs of the write arbiter (``rr_share``) from seconds
to past five minutes.

The tile is the macro that gives the least total Liberty area for the array, counting
whole macros in both directions. ``cm_ram_2p`` takes only register files no deeper than
``TILE_DEPTH_MAX`` (default 64, see Pin access below). Rows are selected by the upper
address bits, and the read data of the row that was read last is picked by a one-hot
register. Unused words and bits of the last row and column are left unconnected.

Two-port arrays use register files, not banked single-port macros, because the users
read and write arbitrary words in the same cycle and the wrapper has no way to stall on
a bank conflict. The register file is one read and one write port on the same clock. We
take it to read ahead of the write on a shared edge, which gives the old data that the
wrapper promises. The write mask is tied to all ones.

Pin access
----------

Every macro has its signal pins on M4 at one edge and its supply rails on M4 across its
width. A wire or via on a pin must keep the 0.072 um spacing that M4 owes a wide rail.
Where the rails start closer than that to the pins, a pin beside a rail cannot be
reached without a spacing fault, whatever the placement. We counted such pins from the
platform's LEF files:

.. list-table::
   :header-rows: 1

   * - Macro
     - Gap from the pins to the rails (um)
     - Signal pins within 0.072 um of a rail
   * - ``fakeregfile_32x46``
     - 0.072
     - 0 of 152
   * - ``fakeregfile_64x64``
     - 0.072
     - 0 of 208
   * - ``fakeregfile_128x64``
     - 0.024
     - 131 of 210
   * - ``fakeram7_256x32``
     - 0.024
     - 47 of 75
   * - ``fakeram7_128x64``
     - 0.024
     - 87 of 138
   * - ``fakeram7_64x256``
     - 0.060
     - 262 of 521
   * - ``fakeram7_256x256``
     - 0.024
     - 327 of 523
   * - ``fakeram7_2048x39``
     - 0.024
     - 59 of 92

Only the two smaller register files have every pin clear of the rails. A layout of
``cm_fetch`` with 24 ``fakeregfile_128x64`` macros has 4,388 violations at the fifth
optimization iteration of detailed routing, 3,348 of them M4 spacing at the macros' pin
edges. The same unit with 48 ``fakeregfile_64x64`` macros routes with none (``make
pnr-cm_fetch``). ``cm_ram_2p`` therefore tiles from the 128-word file only where its
``TILE_DEPTH_MAX`` is raised to 128, and no instance does so. The default of 64 costs
macro area at full size: the fetch rings take about 88,000 um2 instead of 53,000, and the
deprecoder symbol stores about 190,800 um2 instead of 114,500.

Simulation models
-----------------

``rtl/common/macros`` holds one model per macro, written from the pin names and timing
arcs of the platform's Liberty files, and listed in ``rtl/common/macros/files.f``.
Simulation and lint read them through ``rtl/common/files.f``. Synthesis skips that list
and takes the macros from their Liberty files as black boxes.

.. list-table::
   :header-rows: 1

   * - Macro
     - Ports
     - Behavior in the model
   * - ``fakeregfile_*``
     - ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``, ``wen_in``,
       ``waddr_in``, ``wdata_in``, ``wmask_in``
     - read registered on ``rclk`` when ``ren_in`` is high, else held; write on
       ``wclk`` of the bits whose mask bit is set; old data on a collision
   * - ``fakeram7_*``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - read registered when ``ce_in`` is high and ``we_in`` low, else held; a write
       makes ``rd_out`` unknown

Arrays at full size
-------------------

The table lists the arrays over 4,096 bits at 16 layers and 64 antennas. All are
two-port.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Words x bits
     - Macro
     - Tiles per instance (rows x columns)
     - Macro area per instance (um2)
   * - Sample reorder rings (``u_fetch.u_mgr_a.u_ring``, ``u_mgr_b.u_ring``)
     - 2
     - 1280 x 512
     - ``fakeregfile_64x64``
     - 20 x 8
     - 36,692
   * - Estimate reorder ring (``u_fetch.u_mgr_c.u_ring``)
     - 1
     - 512 x 512
     - ``fakeregfile_64x64``
     - 8 x 8
     - 14,677
   * - Raw H store (``u_cond.u_est.u_raw_p1``, ``u_raw_p2``)
     - 2
     - 192 x 512
     - ``fakeregfile_64x64``
     - 3 x 8
     - 5,504
   * - Exponent store (``u_cond.u_est.u_exp_p1``, ``u_exp_p2``)
     - 2
     - 24 x 512
     - ``fakeregfile_32x46``
     - 1 x 12
     - 989
   * - Conditioned H banks (``u_cond.u_hbuf``, two copies of 16 banks)
     - 32
     - 32 x 512
     - ``fakeregfile_32x46``
     - 1 x 12
     - 989
   * - Demapper buffer (``u_demap.u_buffer``)
     - 1
     - 32 x 768
     - ``fakeregfile_32x46``
     - 1 x 17
     - 1,401
   * - Deprecoder symbol store banks (``u_tpd``, eight per lane)
     - 104
     - 512 x 48
     - ``fakeregfile_64x64``
     - 8 x 1
     - 1,835
   * - Writer report sums, set part (``u_wr.u_ctx.u_sum.u_ram_sets``)
     - 1
     - 72 x 286
     - ``fakeregfile_32x46``
     - 3 x 7
     - 1,731
   * - Writer report sums, antenna flags (``u_wr.u_ctx.u_sum.u_ram_flags``)
     - 1
     - 72 x 192
     - ``fakeregfile_32x46``
     - 3 x 5
     - 1,236

This comes to 1,725 macros and about 327,900 um2 of macro area. At 4 layers and 8 antennas
the conditioning arrays fit in flops, while the rings, the demapper buffer and the
symbol stores use macros.
