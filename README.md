# Cantaloupe-MIMO

Cantaloupe-MIMO is a 5G NR uplink multi-user MIMO detector for 64 receive antennas and
16 layers on a 273-PRB carrier. It computes an MMSE equalizer per PRB on systolic Gram,
Cholesky and substitution arrays, combines every data symbol on a 256-MAC array, and
writes 8-bit max-log LLRs (pi/2-BPSK to 256QAM) in codeword order to shared memory. It is
written in Verilog-2005 for one 400 MHz clock on ASAP7.

```
            AXI4-Lite                 rd C (estimates, masks, descriptors)
               |                         |
            cm_ctl --PRB commands--> cm_fetch <-- rd A, rd B (samples, exponents)
               |                      |    \
               |                      v     v
               |                    cm_cond (masks, whitening, alignment, equilibration)
               |            samples /          \ H~ sets
               |                   v            v
               |              cm_comb <--W-- cm_solve <-- cm_chol <-- cm_gram
               |                     |     \
               |                     v      v
               |               cm_demap   cm_tpd --> cm_demap_tp
               |                     \     /
               +---reports, CQ---->  cm_wr --> wr (LLRs, reports, completion entries)
```

## Features

- AXI4-Lite registers, a descriptor ring with doorbell, and a completion queue with an
  interrupt.
- Three 512-bit AXI4 read managers with 32 bursts outstanding each, 4 KB splitting and
  ID reordering, and one 512-bit AXI4 write manager.
- Up to 24 allocations per slot (the `ALLOCS` parameter, which sizes every
  per-allocation table), each with 1 to 4 layers out of 16, its own modulation,
  data-symbol bitmap and output addresses, validated in hardware.
- Per-PRB MMSE with antenna masking (health mask, clipping, dead channels), noise
  whitening, block floating point, a Cholesky pivot guard, and SINR from the full A^-1
  and the loading actually applied.
- Max-log LLRs for pi/2-BPSK, QPSK, 16QAM, 64QAM and 256QAM, requantized per layer, with
  two interference-burst checks (received power and decision distance).
- DFT-s-OFDM deprecoding for every length 12 x 2^a 3^b 5^c up to 3,240.
- MMSE-IRC: up to 12 virtual columns per PRB built from the estimator's DMRS residuals,
  so that W rejects interference that was seen on the DMRS. It is enabled per slot with
  `K_max` and `gamma`, falls back to plain MMSE per PRB on a residual read error, and
  adds its own report fields.
- Deadline abort with background zero-fill, so every allocation receives exactly its LLR
  count at exactly its addresses on every path.
- A bit-exact integer model and a double-precision model in Python; the RTL matches the
  integer model byte for byte in every generated top-level test.

## Status

Every feature above is in the RTL and tested at the top level, and the known-issues list
holds no data corruption or hang. The faults found in the design reviews and their fixes
are in [doc/design_review.rst](doc/design_review.rst).

Beyond what the interface specifies:

- The expected power of the burst check never saturates, so it follows the whitened
  channel over the whole legal input range (Conditioning numerics, Expected power).
- Every array index is in range by construction, and `make elab` fails on a read that
  can pass the end of its array.
- Every laid-out block (each unit, and for `cm_tpd` each of its five modules) leaves
  reset through a stage flop of its own, so its layout times the release from that flop.
- Every border between laid-out blocks has port budgets that sum to one period
  (`syn/budgets.tsv`, checked by `make synth-budgets`). The writer is laid out whole, so
  only its ports carry budgets.

MMSE-IRC extends the base detector of release 1.0. A PRB with no virtual column is
computed exactly as by the base detector, so every base figure below holds with the
feature on, and the MMSE-IRC rows give the figures of the feature itself.

Missed targets and every other open item are listed, each with its reason, in
[doc/known_issues.rst](doc/known_issues.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/common` leaf modules, `rtl/include` shared constants, `rtl/cm_top.f` file list |
| `dv/` | SystemVerilog testbench (`dv/tb`), bound checkers (`dv/sva`), unit benches (`dv/unit`), Python models (`dv/model`), test cases (`dv/tests`) |
| `doc/` | specification in reStructuredText: interface, architecture, numerics, design review, test plan, known issues |
| `sw/include/` | register header for software |
| `syn/` | constraints and the synthesis make fragment |
| `formal/` | proof harnesses and their make fragment |
| `cov/` | coverage build, exclusions and report |
| `tools/` | everything that names the team's simulation, synthesis, layout and equivalence tools |

## Build and test

```
make lint       # Verilator -Wall and slang at the production, small and two-layer sizes
make elab       # elaboration check: no latch, loop, undriven or multiply driven net
make test       # regression: unit benches, top-level cases and Python model tests
make formal     # SymbiYosys proofs at 4 layers by 8 antennas
make formal-long  # bounded proofs over 5 minutes, kept out of make formal
make mutants    # forty-one deliberate one-line faults, each on a copy of the RTL
make coverage   # line and branch coverage under Verilator, with the test plan's cover points
make eqy        # equivalence proofs of deliberate faults that no test can reach
make synth      # synthesis of every unit at full size, ASAP7 slow corner
make gatesim    # synthesized netlist at the small size: one top-level test, X check, equivalence
make pnr        # synthesis, layout and routed-netlist equivalence per unit or module at reduced sizes
make accuracy   # SINR and BER sweeps at 16 layers by 64 antennas, and one full slot through the RTL
make accuracy-irc  # MMSE-IRC SINR, BER and benefit sweeps at 16 by 64, and one IRC slot through the RTL
make robustness # the fault scenario at 16 layers by 64 antennas through the RTL
make ten-slots  # ten back-to-back full-load slots through the RTL
```

`make lint` also fails on any RTL file that Verible would format differently.
`bash .ci/run` installs the Python packages and runs lint, elab, test, formal, mutants
and coverage, with one job per core and at most one proof per 4 GB of memory. It takes
1,834 s on 8 cores (commit 91901f6). `make synth`,
`make gatesim`, `make pnr`, `make accuracy`, `make accuracy-irc`, `make robustness` and
`make ten-slots` run outside CI. The tools and their versions are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Full-load slot (16 layers, 64 antennas, 273 PRBs, 13 data symbols), doorbell to completion | 190,000 cycles | 178,357 cycles | `make test` (`top_full_load`) |
| Full-load slot whose 270-PRB allocation is transform-precoded | 190,000 cycles | 188,115 cycles | `make test` (`top_dfts_long_prod`) |
| The same slot at 256QAM, with the 270-PRB allocation on PRBs 3 to 272 | 190,000 cycles | 188,529 cycles | `make test` (`top_dfts_full_256_prod`) |
| The same slot at 256QAM, with the 270-PRB allocation on PRBs 0 to 269 | 190,000 cycles | 186,608 cycles | `make test` (`top_dfts_full_256_low_prod`) |
| The slowest of eleven full-load slots with a 270-PRB DFT-s-OFDM allocation at the top of the band (every modulation, 1-PRB transform-precoded allocations beside it, DMRS on symbol 0 or 13, two updates, 24 allocations): DMRS on symbol 0 | 190,000 cycles | 188,649 cycles | `make test` (`top_tail_dmrs0_prod`) |
| MMSE-IRC: full-load slot with IRC on (16 layers on every PRB, so `K_p` = 0) | 190,000 cycles | 178,357 cycles | `make test` (`top_irc_full_load_prod`) |
| MMSE-IRC: 12 layers on every PRB, `K_max` = 4, two updates | 190,000 cycles | 178,333 cycles | `make test` (`top_irc_twelve_layers_prod`) |
| Three back-to-back production slots of 64 PRBs | no missed deadline (190,000 cycles a slot, scaled to 64 PRBs: 133,627) | 126,531 cycles | `make test` (`top_back_to_back_prod_short`) |
| Ten back-to-back full-load slots | no missed deadline | 1,750,830 cycles, no missed deadline, every byte exact | `make ten-slots` |
| W path interval per channel update, full size | 128 cycles | 85 cycles | `make test` (`wpath_unit_prod`) |
| MMSE-IRC: W path interval per update with virtual columns, full size | 128 cycles | 85 cycles | `make test` (`wpath_unit_prod`) |
| W latency, H~ to W committed, empty pipeline, full size | 640 cycles (architecture budget) | 592 cycles | `make test` (`wpath_unit_prod`) |
| MMSE-IRC: W latency and Cholesky pass latency with virtual columns, full size | 640 and 224 cycles (architecture budgets) | 592 and 224 cycles, the same as without | `make test` (`wpath_unit_prod`) |
| DFT-s-OFDM tail, 270 PRBs, 13 symbols, last store write to last output | 11,000 cycles (architecture budget) | 9,842 cycles, and 6,630 for a 3-PRB allocation stored during the transform, from its own last store write | `make test` (`tpd_unit_prod`) |
| DFT-s-OFDM write rate at 256QAM within a chunk, `wready` high 90% of cycles | 0.85 beats a cycle (architecture budget) | 0.89 beats a cycle | `make test` (`wr_unit_prod`) |
| Per-layer SINR against double-precision MMSE, 16 layers by 64 antennas, -5 to 30 dB, condition up to 30 dB | 0.3 dB | 0.072 dB worst over 4,161 channels (Rayleigh, correlated, co-located), no layer saturated | `make accuracy-sinr` (shorter version in `make test`) |
| Uncoded BER against double-precision max-log where BER > 1e-3, pi/2-BPSK to 256QAM, 16 layers by 64 antennas | 5% | 1.32% ± 1.65% worst on Rayleigh channels, 0.95% ± 1.18% on correlated arrays, 36.2 million bits | `make accuracy-ber` (shorter version in `make test`) |
| One accuracy slot through the RTL at full size, bit-exact | BER within 5% | bit-exact, BER within 0.36% ± 0.88% for all five modulations, SINR within 0.003 dB over 273 W sets | `make accuracy-slot` |
| MMSE-IRC: per-layer SINR against the double IRC model, 16 layers by 64 antennas, -5 to 30 dB, interference rank 1 to 4 at 0 to 30 dB, `K_max` 1 to 12, i.i.d. and correlated | 0.3 dB | 0.073 dB worst over 7,376 trials within a 30 dB layer Gram condition (augmented condition up to 65 dB), no guard rerun or drop | `make accuracy-irc-sinr` (shorter version in `make test`) |
| MMSE-IRC: uncoded BER against the double IRC model where BER > 1e-3, pi/2-BPSK to 256QAM, 16 layers by 64 antennas | 5% | 1.87% ± 1.60% worst on Rayleigh channels, 1.18% ± 1.52% on correlated arrays, 184 points, 75.0 million bits, no power burst | `make accuracy-irc-ber` (shorter version in `make test`) |
| MMSE-IRC benefit: 8 layers, two interfering layers 20 dB over noise, `K_max` = 8 | double IRC BER below double MMSE BER, integer IRC within 5% of double IRC | IRC below MMSE at all 30 points (16QAM at 4 dB: MMSE 1.63e-1, IRC 2.22e-2; QPSK: 3.29e-1 and 7.39e-2), integer within 0.52% ± 0.32% | `make accuracy-irc-benefit` |
| MMSE-IRC: the benefit slot through the RTL at full size (`K_p` = 8 on 273 PRBs), bit-exact | BER within 5% of double IRC | bit-exact, so the RTL's BER is the integer model's: within 0.55% ± 0.61%, SINR within 0.007 dB, 178,490 cycles | `make accuracy-irc-slot` |
| Fault scenario at full size (4 dead, 2 clipping, bursts on every fourth PRB), affected layers' BER against the double model with fault knowledge | 10% | 1.62% ± 0.87% worst per allocation, 3.19% ± 1.00% on burst symbols, every dead and clipping antenna flagged, 69 of 69 bursts counted, bit-exact | `make robustness` |
| Line and branch coverage, small size | 90% each | 98.9% and 97.3%, every unit above 90%, every cover point of the test plan hit, 90 runs at the small size and one at 69 PRBs | `make coverage` |
| Formal proofs at 4 layers by 8 antennas: commit ordering, exclusive ownership, LLR count and address uniqueness | proved, a bounded proof stating its depth | proved unit by unit and link by link, except that a PRB command reaches the writer's staging as one head per data symbol (missed, checked in every top-level test) | `make formal` |
| Formal proofs with MMSE-IRC on at 4 layers by 8 antennas: W sets in order with IRC sets, H~ and group-sum copy ownership, one set per used update, fallback never erases, dropped virtual columns within `kv` | proved | 79 of 79 proofs and covers pass; the set count per PRB is proved stage by stage, not end to end (missed) | `make formal` |
| Formal proof at 4 layers by 8 antennas: deadline abort to completion entry within a bound | proved bound | 1,495,186 cycles for the largest slot at this size plus the wait for software, 66,624 more for CP-OFDM chunks in flight and 73,094 more for an open DFT-s-OFDM chunk, composed from unbounded proofs; the scheduler model, the one open DFT-s-OFDM chunk, the shared chunk length and some writer wiring are read from the RTL, not proved (missed) | `make formal` |
| Write-port, completion and report order at 4 layers by 8 antennas | a bound that the specification states | a waiting burst passed by at most 7 grants, a complete slot's entry by at most 2 entries, a ready report by at most 3 x ALLOCS - 1 reports: proved unbounded, and checked at the ports in every top-level test | `make formal` (`rr_share`, `done_wait`, `rpt_order`, `ctx_order`), `make test` |
| Deliberate faults killed or proved equivalent | 30 drawn and 10 on the MMSE-IRC lines, at most 2 waived | 33 killed (M42, the `CQ_WAIT` fault of a review, added to the table by hand and not drawn, among them), 7 proved equivalent, 1 waived (M07, whose fault the noise path of `cm_cond_rx` masks, reason in `dv/mutants/waived.tsv`) | `make mutants` |
| Routed units, no DRC, no negative slack at WC and BC, equivalent | every unit | 15 of 15 blocks on the current RTL at reduced sizes (nine units whole, `cm_tpd` in 5 modules, `cm_wr` and `cm_demap_tp` whole), least setup slack 10.1 ps and hold slack 11.5 ps, every reset tree driven from its block's stage | `make pnr` (`make pnr-<block>`, then `make pnr-table`) |
| Synthesis at 2,500 ps, slow corner, per unit at full size, with border budgets that sum to one period (`syn/budgets.tsv`) | no negative slack | 11 of 11 units meet on the current RTL (commits in `syn/README.rst`), the closest `cm_chol` (+0 ps, high effort), `cm_demap_tp` (+1 ps) and `cm_solve` (+2 ps), and `cm_cond` with +13 ps | `make synth`, `make synth-budgets` |
| Synthesis of the whole design at 4 layers, 8 antennas, 6 PRBs, slow corner | no negative slack | +5 ps on commit e8094f7 | `make gatesim-synth` (the same run as `make synth-top`) |
| Synthesized netlist at the small size, from unknown values | one top-level test passes, every control output known after reset | nine cases pass with the byte ranges, cycles and measures of RTL (each byte written once, the six generated cases equal to the model), no unknown control output at 117,029 edges, on the netlist of commit e8094f7 | `make gatesim-test`, `make gatesim-xcheck` |
| Synthesized units equal to their RTL, small size | every unit | 10 of 11 proved whole on the current RTL (`cm_demap`, `cm_demap_tp`, `cm_solve` and `cm_wr` with their reset named), `cm_tpd` only module by module (all 11 entries proved) after no answer in 1,800 s with 9 GB (missed) | `make gatesim-equiv-units`, `make gatesim-equiv-modules` |

The generated top-level tests compare every LLR and report byte with the integer model and check
that each byte of each allocation is written exactly once, and a checker at the write
port checks every slot's LLR and report bytes against its allocation table. The layout
rows are in [pnr/README.rst](pnr/README.rst), the synthesis figures per
unit in [syn/README.rst](syn/README.rst), and the gate-level checks in
[syn/gatesim.rst](syn/gatesim.rst).
