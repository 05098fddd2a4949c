Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a fault they showed with a concrete case,
the fix that went into the plan, and the test or run that covers it. A second reading of
the fixed plan found the cases in the second table. Test names are those of the regression
list, and proof names those of the formal proof notes.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Two PRBs of a 16QAM DFT-s-OFDM allocation with aligned exponents 3 and 5 enter the
       IDFT with a 4x gain step, capping SINR near 4.4 dB; a CP-OFDM 16QAM point with an
       unapplied exponent crosses the 2/sqrt(10) boundary.
     - critical
     - The combiner applies the whole exponent with saturation; everything after it is on
       the constellation's absolute scale.
     - ``top_exp_spread``, bit-exact against the integer model
   * - O2
     - Updates at symbols 2 and 11 with a half-slot allocation on symbols 0 to 6: the
       unused update is released at once and the combiner reads the next PRB's W, or
       release runs ahead of commit and the block hangs.
     - major
     - The PRB command carries a used-update mask; only used updates are produced,
       numbered and released, in order, after their last use.
     - ``top_mu_mix``; proofs ``comb_commit`` and ``solve_commit``
   * - O3
     - Identical channel columns at 30 dB: the guard raises the loading but
       mu = 1 - s2 [A^-1]kk reports 20 dB where the true SINR is 0 dB.
     - major
     - mu and SINR come from the full A^-1 and the loading applied to each layer.
     - ``top_identical_columns`` (SINR within 0.3 dB of the double model with the
       applied loading, no confident LLR where the double model erases); guard reruns in
       ``wpath_unit_prod``, ``top_guard_raise_prod`` and ``top_guard_drop_prod``
   * - O4
     - A 12-layer allocation on symbols 0 to 6 and a 4-layer one on 0 to 13 share a PRB;
       a burst on symbol 9 is compared with the power of all 16 layers and missed.
     - minor
     - Expected power counts only the layers with data on the symbol.
     - ``top_fault_scenario``, ``top_burst_high_snr``
   * - L1
     - A deadline abort while the W path is frozen with two sets committed: dropped
       symbols never release their set and the next slot hangs or reads a stale W.
     - critical
     - Abort never drops a header or W set; issued PRBs flow on as erased and each header
       carries its W sequence number.
     - ``top_abort``, ``top_abort_bank_reuse``, ``top_abort_exact``; proofs ``ctl_abort``,
       ``ctl_release`` and ``comb_commit``
   * - L2
     - Identical columns: the guard replaces layer 1 by identity and layer 0 reports
       48 dB while its estimate carries the other UE at full power.
     - critical
     - A failing layer stays in A; the last pass uses a loading proven to clear the floor,
       and the layer's own LLRs are zeroed and flagged.
     - ``top_identical_columns``, ``top_few_antennas``, ``top_guard_drop_prod``;
       dropped-layer flags in ``wpath_unit_prod``
   * - L3
     - SLVERR on one PRB of a 2-PRB DFT-s-OFDM allocation: mu_avg keeps the valid mu and
       every LLR is confident at a true SINR near 0 dB.
     - major
     - An erased PRB enters the store as zeros and the average as mu = 0; a burst on any
       PRB of a data symbol de-weights the whole chunk.
     - ``tpd_unit_small`` (erased PRBs and bursts inside an allocation);
       ``top_tp_read_error`` checks the LLRs and reports bit-exact at the top level
   * - L4
     - A descriptor with 24 well-formed allocations and update symbols (7, 7) or (11, 2)
       is refused whole and the decoder reads stale LLRs.
     - major
     - Only an unreadable descriptor or too many allocations writes nothing; any other
       header fault zero-fills every well-formed allocation for its full count.
     - ``top_hdr_fault``, ``top_bad_header``
   * - L5
     - A block reset with a write burst half sent and 20 reads outstanding: the
       interconnect gives the next burst's beats to the old one and stale R beats land as
       samples.
     - critical
     - ``rst_n`` resets the interfaces and the memory side with the block; a soft reset
       finishes accepted write bursts and drains every R and B before clearing.
     - ``top_soft_reset_mid``, ``top_hard_reset_mid``, ``top_exact_resets``
   * - B1
     - A 40-cycle Cholesky pass cannot be built from 16 pivots of about 13 cycles each,
       which undersized the W latency, look-ahead and H~ buffer.
     - critical
     - Pass latency at most 224 cycles with interleaved matrices for a 128-cycle interval,
       W latency at most 640, an 8-set H~ buffer and 1,280-beat rings.
     - ``wpath_unit_small`` and ``wpath_unit_prod`` (interval 85 and latency 592 cycles
       at full size); ``top_full_load``; ``make synth`` of ``cm_chol``
   * - B2
     - An abort with 40% of the LLRs unissued blocks the next slot for 26,000 cycles of
       zero-fill and the aborts cascade.
     - major
     - Zero-fill runs in the background from a captured context, the bank is released at
       once, and zero-fill gets at least one write beat in four.
     - ``top_abort_partial`` and ``top_abort_exact`` (aborted slot beside clean slots);
       zero-fill share in ``wr_unit_prod``
   * - B3
     - Two readers on each sample ring cost about 3,500 cycles a slot.
     - major
     - Clip counts are taken as beats land and power is summed on the combine path, so
       each ring has one write and one read.
     - ``top_full_load``; ring assertions in the fetch checker
   * - B4
     - Update symbols 1 and 2 leave fewer than two symbols on one side, and the combiner
       waits up to about 64 cycles per PRB.
     - minor
     - Accepted; usual DMRS positions give several symbols on each side.
     - ``top_mu_mix`` with update symbols 1 and 2

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A DFT-s-OFDM layer beside a co-located UE whose pivot fails: the guard raises the
       other layer's loading, the leakage term is lost when only mu reaches the IDFT, and
       the LLRs are about 90 times too confident.
     - major
     - cm_comb passes each PRB's error variance v = mu^2/SINR with mu; cm_tpd forms
       SINR = mu_avg^2 / (avg(v + mu^2) - mu_avg^2), with v = mu = 0 for erased PRBs.
     - ``tpd_unit_small`` checks the chunk SINR and LLR scaling with the error variance;
       ``top_dfts_colocated`` checks the LLRs, the chunk SINR and the report bit-exact at
       full size
   * - R2
     - A masked antenna stuck at full scale sets the common sample exponent and adds
       enough power to flag every PRB-symbol as a burst.
     - major
     - Samples of masked antennas are forced to zero before exponent alignment and the
       power sum.
     - ``top_stuck_antenna``
   * - R3
     - An abort releases the table bank while erased PRBs are still in the pipeline; a
       third queued descriptor is validated into the bank and the erased PRBs read its
       fields.
     - critical
     - The bank is released only after the writer has captured its context, has retired
       every issued PRB, and the deprecoder holds nothing of the bank.
     - ``top_abort_bank_reuse``; proofs ``ctl_release`` and ``ctl_own``
   * - R4
     - At 30 dB SNR with 16 layers of 256QAM a 20 dB burst raises the total power by only
       10%, which the power check cannot separate from data variation.
     - major
     - A second check in the demapper compares the mean squared distance to the nearest
       constellation point with the value predicted from the SINR, and either check flags
       the burst.
     - ``top_burst_high_snr``
   * - R5
     - An allocation listing the same layer twice passes validation and either hangs the
       writer or writes duplicated LLRs.
     - major
     - A layer index repeated in an allocation's own list rejects it (reason 17); it is
       zero-filled for its full count.
     - ``top_rejected`` (reason 17)

Release review
--------------

The release design was read again as a design review would read it. V5 comes from a
proof written in that reading. Each row is fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A stream of slots that start and finish in a lower writer context, or of refused
       slots that keep adding completion entries, holds back another slot's completion
       or report burst for ever (fixed priority at ``wr_done`` and at the write port).
     - major
     - Round-robin completion over the three contexts and round-robin write port with the
       zero-fill credit kept; the bounds are stated in the interface.
     - ``rr_share``, ``done_wait``, ``ctx_order``, ``rpt_order``,
       ``top_order_refused_reports``, ``top_order_completion_cycle``
   * - V2
     - A report is written after its last chunk's B response on the assumption that the
       PRB's sums have landed by then; a held-back sum gives a wrong report byte.
     - major
     - Landed marks per context; a report waits until they cover its last PRB.
     - ``sum_land``, ``a_rpt_after_sums`` in every top-level test, ``wr_unit_small``
   * - V3
     - A loading of 0x8200 on 16 identical columns gives layers 1 to 15 gain 0 and
       all-zero LLRs, and the report does not flag them.
     - minor
     - A layer whose LLR scale can give no nonzero LLR is dropped like a guard drop.
     - ``top_guard_raise_prod``, ``wr_unit_small``, ``a_llr_drop``
   * - V4
     - About 40 reads can pass the end of a non-power-of-two array and return an undefined
       value.
     - minor
     - Every index in range by construction; ``make elab`` fails on such a read.
     - ``make elab``
   * - V5
     - A DFT-s-OFDM chunk split at a 4 KB page is granted one beat short when its second
       burst is granted in the cycle of the first's last push: a stale beat is written
       and the writer takes no more DFT-s-OFDM chunks.
     - critical
     - ``cm_wr_tp`` counts the beats a granted burst still owes before it offers the next.
     - ``wr_tp_drain``, ``wr_unit_small``, ``a_tp_take_beat``

MMSE-IRC review
---------------

The MMSE-IRC addition was reviewed in the same way by a reviewer who had only the
requirements and the plan, and the plan was fixed before the specification was written.
Every test named below is in the regression list and passes.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - gamma = 1, K_max = 12, one QPSK layer at -5 dB per antenna over 64 antennas and
       zero residuals: the expected power loses its noise term (20 instead of 84) and
       every PRB-symbol is flagged as a burst. The same happens on 16-layer PRBs, after a
       residual read error, and with residuals that keep only (12 - L)/12 of the noise.
     - major
     - The noise term is max(N_live, P_res) with P_res = 0 where no residual was read,
       and the interface requires residuals scaled to unbiased noise power.
     - ``top_irc_zero_residual``, ``top_irc_full_layers``, ``top_irc_residual_error``
       and ``top_irc_low_snr`` at -5 dB with the default burst threshold (no burst
       counted, bit-exact), and no burst in the 75 million bits of
       ``make accuracy-irc-ber``
   * - I2
     - A 4-layer allocation on layers 12 to 15, K_max = 12, residuals equal to h_12 at
       30 dB: with the virtual columns first, layer 12's pivot falls 45 dB below its
       diagonal and the guard drops the user layer.
     - major
     - Layers first in ascending index, virtual columns last, with a position-to-layer
       map for W rows and scalars. The collapsed virtual pivot then sits at its loading,
       and the 24-bit reciprocal of the pivot stages keeps the layer's SINR accurate.
     - ``top_irc_residual_equals_layer`` (no layer dropped, bit-exact, dropped virtual
       columns 0 as the model says) and ``top_irc_guard_rerun_prod``. A nonzero drop
       count is reached only by the W path and writer benches (:doc:`known_issues`)
   * - I3
     - 4 layers, K_p = 12, rank-4 interference 30 dB over noise at 30 dB SNR: the
       augmented condition number reaches 46 to 48 dB, and at the base word lengths 19%
       of such matrices break down with 0.49 dB error on the rest.
     - major
     - The MMSE-IRC numerics derive the words for an augmented condition number of 50 dB:
       a 24-bit reciprocal in the pivot stages and a loading clamp of 10 for virtual
       columns, with the other words unchanged.
     - ``make accuracy-irc`` (rank 1 to 4 at 0 to 30 dB, K_max 1 to 12, augmented
       condition up to 65 dB, 0.073 dB worst) and ``make synth`` of ``cm_chol`` at full
       size
   * - I4
     - gamma = 0 with K_max = 4 left set: residuals are still read, an unset
       residual_base rejects the slot, and a decode error flags a fallback on every PRB.
     - minor
     - K_p = 0 when gamma or K_max is zero, and residual_base is validated only when both
       are nonzero.
     - ``top_irc_gamma_zero`` (no residual read, checked by read count, results equal
       to IRC off) and ``ctl_kp`` in ``make formal``
   * - I5
     - The 4-layer build with one layer and K_max = 12 gets 12 virtual columns for 3
       free positions.
     - minor
     - K_p = min(K_max, NL - L_p, 12).
     - ``top_irc_small_room`` in the 4-layer build (``K_p`` 3 and 1 reported) and
       ``ctl_kp`` in ``make formal``

The experiment script of the MMSE-IRC numerics does not reproduce the breakdowns of I3
with the base word widths: none of 300 such matrices reruns the guard, and the largest
SINR error is 0.02 dB, because the noise in the residuals keeps every virtual pivot 30 to
37 dB below its diagonal and well above its loading. The width that the numerics derive
comes from the collapsed columns of I2 instead. In the same experiment the collapsed
virtual column of I2 keeps its pivot above the floor and is not dropped, so the I2 test
must take the dropped count from the model rather than expect a drop.
