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
- Up to 24 allocations per slot, each with 1 to 4 layers out of 16, its own modulation,
  data-symbol bitmap and output addresses, validated in hardware.
- Per-PRB MMSE with antenna masking (health mask, clipping, dead channels), noise
  whitening, block floating point, a Cholesky pivot guard, and SINR from the full A^-1
  and the loading actually applied.
- Max-log LLRs for pi/2-BPSK, QPSK, 16QAM, 64QAM and 256QAM, requantized per layer, with
  two interference-burst checks (received power and decision distance).
- DFT-s-OFDM deprecoding for every length 12 x 2^a 3^b 5^c up to 3,240.
- Deadline abort with background zero-fill, so every allocation receives exactly its LLR
  count at exactly its addresses on every path.
- A bit-exact integer model and a double-precision model in Python; the RTL matches the
  integer model byte for byte in every generated top-level test.

Missed targets and open items are listed in [doc/known_issues.rst](doc/known_issues.rst).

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
make lint       # Verilator -Wall and slang at the production and small sizes
make elab       # elaboration check: no latch, loop, undriven or multiply driven net
make test       # regression: unit benches, top-level cases and Python model tests
make formal     # SymbiYosys proofs at 4 layers by 8 antennas
make mutants    # thirty deliberate one-line faults, each on a copy of the RTL
make coverage   # line and branch coverage under Verilator, with the test plan's cover points
make eqy        # equivalence proofs of deliberate faults that no test can reach
make synth      # synthesis of every unit at full size, ASAP7 slow corner
make gatesim    # synthesized netlist at the small size: one top-level test, X check, equivalence
make pnr        # synthesis, layout and routed-netlist equivalence per unit at reduced sizes
```

`bash .ci/run` installs the Python packages and runs lint, elab, test, formal, mutants
and coverage. `make synth`, `make gatesim` and `make pnr` run outside CI. The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Full-load slot (16 layers, 64 antennas, 273 PRBs, 13 data symbols), doorbell to completion | 190,000 cycles | 178,252 cycles | `make test` (`top_full_load`) |
| Three back-to-back production slots of 64 PRBs | 133,627 cycles | 126,373 cycles | `make test` (`top_back_to_back_prod_short`) |
| W path interval per channel update, full size | 128 cycles | 85 cycles | `make test` (`wpath_unit_prod`) |
| W latency, H~ to W committed, empty pipeline, full size | 640 cycles | 560 cycles | `make test` (`wpath_unit_prod`) |
| Per-layer SINR against double-precision MMSE, -5 to 30 dB, condition up to 30 dB | 0.3 dB | within the bound at every tested point, both sizes | `make test` (`model_tests`) |
| Uncoded BER against double-precision max-log where BER > 1e-3 | 5% | within the bound at -5 to 15 dB, QPSK to 64QAM | `make test` (`model_tests`) |
| Full-load slot whose 270-PRB allocation is transform-precoded | 190,000 cycles | 192,275 cycles (missed) | `make test` (`top_dfts_long_prod`) |
| DFT-s-OFDM tail, 270 PRBs, 13 symbols | 16,000 cycles | 12,811 cycles | `make test` (`tpd_unit_prod`) |
| Line and branch coverage, small size | 90% each | 98.5% and 95.9%, every unit above 90% | `make coverage` |
| Deliberate faults killed or proved equivalent | 30, at most 2 waived | 21 killed, 1 equivalent, 2 waived, 6 survive (missed) | `make mutants` |
| Routed units, no DRC, no negative slack at WC and BC, equivalent | every unit | 7 of 10 at reduced sizes | `make pnr` |
| Synthesis at 2,500 ps, slow corner, per unit | no negative slack | `cm_solve` misses by 146 ps and `cm_wr` by 9 ps | `make synth` |

The generated top-level tests compare every LLR and report byte with the integer model and check
that each byte of each allocation is written exactly once. The layout figures are from
RTL before the last Cholesky, solve, deprecoder and writer changes (see
[pnr/README.rst](pnr/README.rst)).
