# Srirangam-FTN

Srirangam-FTN is an iterative detection and decoding subsystem for
faster-than-Nyquist QPSK and 8PSK. Two sliding-window max-log BCJR equalizer
engines with a 64-state trellis exchange extrinsic information with a
32-lane layered LDPC decoder, and a frame runs up to 8 outer iterations until
its parity checks are satisfied. The block is hand-written Verilog-2005 for
ASAP7 at 320 MHz, with one clock and a synchronous reset. This is version
1.4.

```
 s_axis_sym  --+                                          +--> m_axis_bits
 s_axis_desc --+--> srg_ingress -- slot RAMs ---+         |
  srg_pilot <-----> (3 slots, snapshots)        |     srg_egress --> m_axis_stat
  (tap estimate)          |                     v         ^
                          |   srg_eq: srg_bcjr_ctl, srg_bmu,
                          |           2 x (srg_acs_fwd, srg_acs_bwd, srg_llr)
                          |                     |         |
                          |   srg_dec: srg_ileave (2 exchange contexts)
                          |            srg_ldpc_sched, srg_ldpc_dp (32 lanes)
                          v                               |
                      srg_loop (ownership, passes, early stop, order)
 s_apb ------------> srg_regs (profiles, control, counters, interrupts)
```

## Features

- QPSK with ISI memory 3: 64 states, 256 branches a step, one trellis step a
  cycle in each of four recursions, 12-bit modulo state metrics.
- Branch metrics from 16 correlation terms and a shared energy table, 9-bit
  costs (7 integer and 2 fraction bits), max-only combining.
- 128-symbol windows with a 16-symbol backward warm-up, a frame split between
  the two engines at a window boundary.
- Quasi-cyclic LDPC codes with lifting sizes 32 to 256, up to 16 by 64
  blocks and 16,384 bits, four resident profiles loaded over APB.
- Layered normalized min-sum with a programmable scale and compressed check
  messages kept per frame across outer iterations.
- A programmable row-column bit interleaver between equalizer and decoder.
- Early stop on a zero syndrome after any LDPC iteration, frames released in
  admission order, abort and flush.
- Profiles snapshotted at admission, descriptor and length checks with a
  status word for every rejected frame.
- Soft interference cancellation of four taps beyond the trellis memory.
  Each ISI profile holds four extra taps, and every equalizer stream removes
  their interference from the sample with soft symbols made from the
  decoder's feedback, one trellis step a cycle. A frame whose extra taps
  are zero, the value after reset, decodes bit for bit as the same frame
  with cancellation left out.
- Pilot-aided tap estimation. A frame whose ISI profile turns estimation on
  carries a preamble of 8 + 16 M pilot samples (M = 1, 2, 4 or 8) ahead of
  its data. The block correlates it with a programmable 16-symbol pilot
  sequence, publishes the estimate of taps 0 to L+4 in read-only registers,
  and can decode the frame with the estimated taps, the extra taps
  included. The estimator takes one sample a cycle with two shared adders
  and no multiplier, and the estimate is written into the frame's own tap
  snapshot, so no memory is added. With estimation off, the value after
  reset, a frame carries no preamble and decodes bit for bit as the same
  frame with estimation left out.
- Compressed exchange storage. Every LLR that passes between the equalizer
  and the decoder is stored as a 5-bit code, a sign and the index of one of
  16 magnitudes, with a constant table for each direction. Values are
  coded where they are produced and expanded where they are used, so every
  unit still computes with 6-bit LLRs, and the exchange contexts take
  163,840 bits. The codes are always on, in both builds, with no register.
- 8PSK reduced-state trellis. An ISI profile whose `MODULATION` field is
  set carries 8PSK frames of S = ceil(N/3) samples, three coded bits a
  symbol on a Gray label. The trellis keeps the last two symbols (the last
  one in the reduced build), so it has the 64 states of the QPSK trellis and
  runs on the same arrays at two cycles a step. The first cycle takes 256
  branches and the second their half-turns, and each state keeps the best
  of its partial and four new candidates by the modulo compare. Taps L to
  L+4 are cancelled with 8PSK soft symbols. Rotated taps of 9 bits are
  computed at the pass start beside the energy table, which keeps 64
  entries in both modulations. The pilot preamble stays QPSK. A frame whose
  profile selects QPSK, the value after reset, decodes bit for bit as in
  release 1.3.

## Using the block

The ports, descriptor and status layouts, registers and every rule seen at
the ports are in [doc/interface.rst](doc/interface.rst). The computation, to
the bit, is in [doc/algorithm.rst](doc/algorithm.rst), and the units, their
hand-offs and memories in [doc/architecture.rst](doc/architecture.rst).
Software includes [sw/srg_regs.h](sw/srg_regs.h).

RTL file lists: `rtl/srg_full.f` (the full size) and `rtl/srg_reduced.f`
(ISI memory 2 with 16 states, 8 decoder lanes, frames up to 2,048 bits, for
the layout flow). Simulation adds the RAM macro models, as in
`rtl/srg_full_sim.f`.

## Building and testing

The tools and which of them runs each step are listed in
[tools/README.rst](tools/README.rst). The test command, which CI runs, is:

```
make lint test elab mutants && make -j2 coverage formal
```

Coverage and the proofs run side by side, because neither needs the other's
results and each leaves cores free while its longest job runs alone. From a
clean clone with an empty `HOME`, `.ci/run` on main took 1,669 s on a quiet
8-core Intel Xeon machine at 2.60 GHz (04:03 UTC on 22 December 2026) and
903 s on an 8-core AMD EPYC machine with 23 GiB (19:32 UTC on the same day).
No run on two cores was made (Known issues, Time of CI).

| Target | What it does |
|---|---|
| `make lint` | The formatter's check of the RTL modules (`make format`), Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` with reasons, then `make sram` |
| `make sram` | SRAM bits of every RAM wrapper in the elaborated full size, one line a memory, against the specification's limit, or of the reduced build with `SRAM_BUILD=reduced` |
| `make test` | Every unit and top-level test, closing with `N passed, N failed` |
| `make elab` | Synthesis lint with chip rules: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | SymbiYosys proofs in `dv/formal`, three tasks at a time on a machine of eight cores or more and two on a smaller one |
| `make coverage` | Line, branch and cover-point coverage from the Verilator runs |
| `make accuracy` | Bit-exact model against the floating-point model |
| `make accuracy-cancel` | The same with interference cancellation on the tap set `ftn050_m3`, and the gain over decoding without the extra taps |
| `make accuracy-estimate` | The same with pilot-aided tap estimation in mode 3 on `ftn050_m3`, the loss against the profile's taps and the loss with a preamble of M = 2 |
| `make accuracy-8psk` | The bit-exact 8PSK model against the floating-point reduced-state model on `ftn080_psk8_m3`, and the floating-point reduced-state receiver against a full-state one |
| `make synth` | Full-size synthesis at the slow corner, with the worst path of each group of `syn/path_groups.txt` |
| `make synth-acs` | The recursions `srg_acs_fwd` and `srg_acs_bwd` synthesized alone at full size with the mode as an input, and the paths of their step |
| `make synth-cancel` | `srg_cancel` synthesized alone at full size with the chip's port budgets |
| `make pnr` | Reduced build through synthesis, place and route, and the equivalence check (`make pnr-synth`, `make pnr-layout`, `make pnr-eq`). It fails on negative setup or hold slack at either corner, an unrouted net or a router fault |
| `make gls-smoke`, `gls-reset`, `gls-short`, `gls-pilot_modes`, `gls-random` | Top-level tests on the synthesized netlist of the reduced build |
| `make gls-xcode_saturated`, `gls-xcode_ties`, `gls-xcode_windows`, `gls-xcode_cancel`, `gls-xcode_pilot`, `gls-xcode_abort` | The exchange code tests on the same netlist, and `make gls-xcode` runs all six |
| `make gls-psk8_shapes`, `gls-psk8_rails` | The 8PSK frame shape and rail tests on the same netlist, and `make gls-psk8` runs both |
| `make gls-known` | The reset test on that netlist from unknown values, failing on any control output that is unknown after reset |

[doc/verification.rst](doc/verification.rst) describes the reference model,
the tests and the proofs, and [doc/design_review.rst](doc/design_review.rst)
the review of the plan.

## Measured results

Every figure below was measured on the RTL in main by the make target
in the last column, except the QPSK accuracy rows, which come from release
1.3. The C model gained the 8PSK mode, and its QPSK results are unchanged,
as the checksums of `make test-model` show. The QPSK cycle counts are those of
release 1.3 plus the one cycle of the longer branch metric pipeline.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| Input rate, throughput case | one sample per 3.2 cycles | one per 3.19992 cycles | `make test-tb-throughput` |
| Equalizer pass, N = 10,240 | at most 4,096 cycles | 3,112 | `make test-tb-throughput` |
| Decoder pass, N = 10,240 (first, middle, final) | at most 4,096 cycles | 2,164, 2,746, 3,651 | `make test-tb-throughput` |
| Last sample to status word | at most 4.8 N = 49,152 cycles | 27,202 (2.66 N) | `make test-tb-throughput` |
| Throughput case with cancellation (`ftn050_m3`) | as above | one per 3.19990 cycles, equalizer pass 3,112, decoder passes 2,164, 2,746, 3,651, status within 27,202 (2.66 N) | `make test-tb-cancel_throughput` |
| Throughput case with an M = 8 preamble (`ftn070_m3`, mode 3) | as above | one per 3.19992 cycles, equalizer pass 3,112, decoder passes 2,164, 2,746, 3,651, status within 27,638 (2.70 N) | `make test-tb-pilot_throughput` |
| Input rate at N = 16,384, 4 by 2 iterations, 12 frames | one sample per 3.2 cycles | one per 3.199997 cycles after the first four frames, with the input stalled 5,521 to 5,522 cycles in every second frame (see Known issues) | `make test-tb-throughput-n16384` |
| 8PSK throughput case (`t10240`, `ftn080_psk8_m3`, 8 frames) | one sample per 6.4 cycles, at most 64 samples behind, equalizer pass at most 0.45 N, decoder pass at most 0.4 N, status within 4.25 N | one per 6.39982 cycles, 0 samples behind, equalizer pass 4,413 (0.43 N), decoder passes 2,164, 2,746, 3,651, status within 35,270 (3.44 N) | `make test-tb-psk8_throughput` |
| Decoder busy share at N = 16,384 | | 96.1 % after the first four frames | `make test-tb-throughput-n16384` |
| Loss of the bit-exact model at FER 1e-2, `t10240`, `ftn080_m3` | at most 0.2 dB | 0.052 dB (95% interval 0.038 to 0.068) | `make accuracy` |
| Loss of the bit-exact model at FER 1e-2, `r05_8192`, `ftn080_m3` | at most 0.2 dB | 0.095 dB (95% interval 0.053 to 0.157) | `make accuracy` |
| Cost of the exchange codes at FER 1e-2, `ftn080_m3`, against the same bit-exact model with 6-bit storage on the same frames | | `t10240` 0.007 dB (95% interval -0.005 to 0.022), `r05_8192` 0.008 dB (-0.039 to 0.052) | `make accuracy` |
| Loss of the bit-exact model with cancellation at FER 1e-2, `t10240`, `ftn050_m3` | at most 0.2 dB | -0.043 dB (95% interval -0.059 to -0.031), 100 frame errors at every bracketing point | `make accuracy-cancel` |
| Gain of cancellation at FER 1e-2, `t10240`, `ftn050_m3`, same frames without the extra taps | | 0.093 dB (95% interval 0.071 to 0.106), 100 frame errors at every bracketing point | `make accuracy-cancel` |
| Loss of the bit-exact model with cancellation at FER 1e-2, `r05_8192`, `ftn050_m3` | at most 0.2 dB | 0.083 dB (95% interval 0.039 to 0.138), 100 frame errors at every bracketing point | `make accuracy-cancel` |
| Gain of cancellation at FER 1e-2, `r05_8192`, `ftn050_m3`, same frames without the extra taps | | bit-exact 0.110 dB (95% interval -0.211 to 0.500), floating-point 0.089 dB (0.051 to 0.131), 100 frame errors at every bracketing point | `make accuracy-cancel` |
| Loss of the bit-exact model with tap estimation (mode 3, M = 8) at FER 1e-2, `t10240`, `ftn050_m3` | at most 0.2 dB | -0.017 dB (95% interval -0.042 to -0.004), 100 frame errors at every bracketing point (bit-exact 9,150 and 16,710 frames at 5.10 and 5.13 dB, floating-point 7,440 and 11,160 frames at the same points) | `make accuracy-estimate` |
| Loss of tap estimation against the profile's taps, bit-exact, `t10240`, `ftn050_m3`, same frames | | 0.330 dB (95% interval 0.315 to 0.345), 100 frame errors at every bracketing point | `make accuracy-estimate` |
| Loss of the bit-exact model with a preamble of M = 2, against the floating-point model at M = 8, `t10240`, `ftn050_m3` | | 1.024 dB (95% interval 0.994 to 1.092), 100 frame errors at every bracketing point | `make accuracy-estimate` |
| Loss of the bit-exact model with tap estimation (mode 3, M = 8) at FER 1e-2, `r05_8192`, `ftn050_m3` | at most 0.2 dB | 0.056 dB (95% interval 0.025 to 0.103), 100 frame errors at every bracketing point (bit-exact 4,800 and 10,770 frames at 4.10 and 4.20 dB, floating-point 8,220 and 14,460 frames at the same points) | `make accuracy-estimate` |
| Loss of tap estimation against the profile's taps, bit-exact, `r05_8192`, `ftn050_m3`, same frames | | 0.314 dB (95% interval 0.289 to 0.346), 100 frame errors at every bracketing point | `make accuracy-estimate` |
| Loss of the bit-exact model with a preamble of M = 2, against the floating-point model at M = 8, `r05_8192`, `ftn050_m3` | | 1.179 dB (95% interval 1.083 to 1.227), 100 frame errors at every bracketing point | `make accuracy-estimate` |
| Loss of the bit-exact 8PSK model at FER 1e-2, `t10240`, `ftn080_psk8_m3` | at most 0.2 dB | 0.081 dB (95% interval 0.064 to 0.094), 100 frame errors at every bracketing point | `make accuracy-8psk` |
| Loss of the bit-exact 8PSK model at FER 1e-2, `r05_8192`, `ftn080_psk8_m3` | at most 0.2 dB | missed: 0.230 dB (95% interval 0.168 to 0.309), 100 frame errors at every bracketing point (Known issues) | `make accuracy-8psk` |
| Cost of the reduced-state trellis, floating-point, `t10240`, against a full-state receiver of 512 states | | not measured: the full-state receiver ran at 5.80 dB only, with 9 frame errors in 750 frames (FER 1.20e-2) where the reduced-state one had 14 on the same frames (Known issues) | `make accuracy-8psk` |
| SRAM at N = 16,384 | at most 1.5 Mbit | 1,439,424 bits (release 1.2: 1,472,192) | `make sram` |
| Line and branch coverage | at least 90% | 100% of 2,293 lines, 100% of 1,127 branches | `make coverage` |
| Cover points | every point of the test plan | 143 of 144, every 8PSK point included; `cov_est_hold_fill` cannot be reached and is listed in `dv/known_issues.txt` | `make coverage` |
| Deliberate test bugs (mutants) | 30 drawn, at most 2 waived, later draws only add | 103 rows: 94 killed, 7 proved equivalent, 2 waived | `make mutants` |
| Proofs | decided, depth stated | every default task passes (methods in the verification guide); `modulo/spread_psk8_m1` is undecided and not a default task (Known issues) | `make formal` |
| Synthesis, full size, slow corner | 320 MHz | +6 ps by the layout estimate (the mode register of `srg_eq` into the branch metric pipelines). Before repair the worst slack is -130.0 ps at the mask pins of the profile RAM, as in release 1.3, and 64 bits of the energy table of `srg_bmu` miss by up to 22.2 ps (Known issues, Timing of the 8PSK units). Every 8PSK path group meets before repair: recursion loop +1,128.5 ps, registered mode and cycle select +906.3 ps, five-way select +1,921.8 ps, symbol count +1,008.4 ps, code gather +803.5 ps, buffer select +269.4 ps, `srg_cancel` 8PSK sample +584.2 ps (`syn/README.rst`, 8PSK mode) | `make synth` |
| Cells, full size | least area | 473,633 cells (51,071 registers), 115,817 um2 with macros, 16.5 % more area than release 1.3 (340,898 cells, 99,417 um2). The pass control, both schedules, takes 26,384 cells and 3,800 um2 (1.3: 10,942 cells, 1,603 um2), and the area of every unit is in `syn/README.rst` | `make synth`, area by unit with `SYN_AREA_UNITS` |
| Layout of the reduced build, WC and BC | no negative setup or hold slack, no router fault | setup +774.8 and +1,005.6 ps, hold +25.3 and +5.3 ps, with the minimum output delay of -15 ps, 0 faults after detail routing and in the final rule check, all 338,626 nets routed, 3,586 hold cells (synthesis: 286,914 cells, 53,179 um2, layout estimate met by 13 ps) | `make pnr-layout` |
| Equivalence of the routed reduced build | proved equal to the RTL | equivalent on the RTL in main: the synthesized netlist against the RTL, the routed netlist against the synthesized one | `make pnr-eq` |
| Gate-level runs of the reduced build | one top-level test, known control outputs from x | On the synthesized netlist of the RTL in main, every gate-level test passes: `gls-smoke`, `gls-known` (every control output known in all 4,207 cycles after reset), `gls-reset`, `gls-short`, `gls-pilot_modes`, `gls-random`, the six exchange code tests and both 8PSK tests. `gls-smoke` and `gls-known` also pass on the routed netlist (`tools/README.rst`, Results of the reduced build) | `make gls-smoke`, `make gls-known`, `make gls-reset`, `make gls-short`, `make gls-pilot_modes`, `make gls-random`, `make gls-xcode`, `make gls-psk8` |

The throughput case is the code `t10240` (N = 10,240, rate 0.8, 113
entries, no block column shared by neighbouring layers) at 4 outer by 2
inner iterations with no early stop. `doc/verification.rst` describes
each measurement, and `syn/README.rst` the layout and its figures. The
accuracy run compares the bit-exact model with the floating-point model on
the same frames, with at least 100 frame errors at each of the two points
that bracket FER 1e-2 in each model (`dv/accuracy/results.rst`). Every
loss above passes by the rule of `doc/verification.rst`, which takes the
upper end of its 95% interval, except the 8PSK row of `r05_8192`, which
misses (Known issues). The bit-exact model of every row stores the
exchanged LLRs as codes, as the block does. The QPSK rows come from release
1.3, whose floating-point and bit-exact QPSK models this release left
unchanged, and `make accuracy` decodes one of the floating-point points
again to check that it reproduces.
Verilator counts line coverage by whole `always` blocks and gives
continuous assigns no points, so the coverage figure overstates what was
exercised.

The worst full-size path by the layout estimate of `make synth` runs from
the mode register of `srg_eq` (`u_eq.psk8_reg`) into the branch metric
pipelines, met by 6 ps. Before repair, the worst ends are the 60 mask pins of
the two profile RAM macros in `u_regs`, which one address register drives
through two gates with 30 loads each and no buffer yet (-130.0 ps), and 64
bits of the energy table of `srg_bmu` also miss (-22.2 ps). In
release 1.3 the worst estimate was +19.2 ps, on the decoder's read address
into the interleaver, and the mask pins missed by 124.4 ps.

Interference cancellation added a front end to each of the four equalizer
streams and the context and hand-off registers of `srg_bcjr_ctl`, with no
new RAM, and took full-size synthesis from 328,552 cells and 97,275 um2 in
release 1.0 to 340,070 cells and 99,205 um2 in release 1.1. Tap estimation
adds `srg_pilot`, the preamble counter, 36 snapshot bits a slot and the
published registers, all in flip-flops, and takes it to 344,947 cells and
99,913 um2 in release 1.2. The exchange codes take it to 340,898 cells and
99,417 um2 (-4,049 cells, -496 um2), macros included, all from `make
synth`. The exchange macros are the same, so the saving is in flip-flops
(-241 um2) and other logic (-255 um2).

A second synthesis with the units kept as modules (`make synth` with
`SYN_AREA_UNITS`, `syn/README.rst`, section Area by unit) puts the largest saving in `srg_bcjr_ctl`
(-187.4 um2), while `srg_ldpc_dp`, with its 32 lane coders and expanders,
grows by 129.3 um2.

## Memory

SRAM bits at the full size, as built, counted by `make sram` from the
elaborated design. The RAM wrappers place arrays over 4,096 bits in ASAP7
register-file macros and keep smaller ones in flip-flops, and the table
counts both.

| Memory | Organization | Bits |
|---|---|---|
| Slot RAMs | 3 x 512 x 256 | 393,216 |
| Alpha windows | 2 engines x 2 banks x 128 x 768 | 393,216 |
| Exchange contexts | 2 x 4 sub-banks x 512 x 40 | 163,840 |
| Posterior | 512 x 288 | 147,456 |
| Check rows | 2 contexts x 128 x 512 | 131,072 |
| Edge signs | 2 contexts x 2,048 x 32 | 131,072 |
| Decision memories | 2 x 512 x 32 | 32,768 |
| Q buffer | 64 x 303 | 19,392 |
| Resident code profiles | 1,024 x 15 | 15,360 |
| Profile snapshots | 768 x 15 | 11,520 |
| Last-use flags | 2 x 256 x 1 | 512 |
| Total | | 1,439,424 |

The specification's limit is 1.5 Mbit, read as 1,500,000 bits. A word of an
exchange sub-bank holds 8 codes of 5 bits (`doc/algorithm.rst`, section
Exchange codes). The wrapper maps each 512 x 40 sub-bank onto four
`fakeregfile_128x64` macros, as it did the 512 x 48 sub-bank of 6-bit LLRs,
so the codes save bits and flip-flops but no exchange macro. The extra
taps, their slot snapshots and the cancellation registers are flip-flops,
and so are the pilot estimator, its output stage, the published estimate
and the 36 snapshot bits a slot of tap estimation, so neither cancellation
nor tap estimation adds SRAM.

## Release notes

### 1.4

Release 1.4 adds the 8PSK reduced-state trellis, the fourth of the later
features of the requirements, with the review of its units. QPSK frames
decode bit for bit as in release 1.3. `make test` passes 220 tests and
fails only `tb-throughput-n16384`, which is listed in
`dv/known_issues.txt`. Coverage, the mutant table, the proofs, full-size
synthesis, the reduced layout with its equivalence, and the gate-level runs
pass (Measured results). The 8PSK accuracy row of `r05_8192` misses the
specification's limit, with a loss of 0.230 dB (95% interval 0.168 to
0.309 dB) after two full runs, and the cost of the state reduction against
a 512-state receiver was not measured (Known issues, Accuracy of 8PSK).

- 8PSK reduced-state trellis, selected per ISI profile by `ISI_EST.MODULATION`
  (bit 8), which follows the valid-bit rule of the taps and is copied into
  the slot's snapshot when a descriptor is accepted. Ingress counts
  S = ceil(N/3) data samples of an 8PSK frame by a multiply by a constant,
  in three stages after acceptance, applies the length checks to S and any
  preamble, and writes the partial last slot word at `tlast` with zeros
  above the last sample. The pilot preamble stays QPSK.
- Equalizer. `srg_eq` takes the mode of a pass from one register, loaded
  while both schedules are idle, and drives every unit from it. An abort
  resets the datapath units for one cycle, so a pass of the other mode can
  start at once. The 8PSK cancellation context is connected, and the
  backward recursion takes its clear in cycle 0 of a step only.
- Pass control. The two schedules share the slot words, gather words,
  pending write flags and addresses, frame counters, read request stages,
  a-priori words, boundary copy and hand-off entries. In the full-size
  synthesis with the mode connected, the pass control (`srg_bcjr_ctl` with
  `srg_bcjr_psk8`) takes 26,384 cells and 3,800 um2, against 33,334 cells
  and 4,827 um2 before the sharing (`make synth` with `SYN_AREA_UNITS`).
  The registers that stay apart are listed with their reasons in
  `doc/architecture.rst` (8PSK stream schedule). Every request and arrival
  delay line is one module, `srg_delay`.
- Recursions. Both recursions instantiate one 8PSK state,
  `srg_acs_psk8_state`, and register their mode and cycle selects beside the
  half flag, so the mode no longer runs through the recursion loop
  (`make synth-acs`). The rounding of a negated correlation term in
  `srg_bmu_pipe` is one function.
- Cancellation. `srg_cancel` turns the 8PSK context into radix-4 soft digits
  and registers them in the first cycle of a step, and adds the five taps
  from registers in the second, so the context no longer reaches the sample
  register through the shared multipliers. Alone it meets 320 MHz by
  821.2 ps, where it had missed by 80.6 ps (`make synth-cancel`).
- Checkers. `srg_mod_chk` (modulation snapshot and symbol count),
  `srg_psk8_select_chk` (the five-way select, from candidates it forms
  itself), `srg_psk8_frame_chk` (slot and exchange reads within the frame,
  no write of a pad, the exchange hazard rule in symbols) and
  `srg_psk8_mode_chk` (the mode of a pass in every unit, and the mode the
  frame was admitted with). `srg_regs_chk` checks the lock of
  `MODULATION`. The step-order assertions take an abort from the cycle of a
  step's cycle 0, where `disable iff` had read it a cycle late.
- Tests. Top-level 8PSK tests of every frame shape, rails and edge taps,
  cancellation, preambles in modes 1 to 3, N = 16,384 and the 8PSK
  throughput case, mixed QPSK and 8PSK traffic with APB writes to profiles
  in use, mode changes and aborts at the equalizer, a sweep of aborts over
  the phases of a pass, reset in an 8PSK pass, random runs with 8PSK draws,
  unit tests of the field, the symbol count and the partial word, and 8PSK
  cases of the equalizer unit test. The modulo proofs gain both cycles of
  back-to-back 8PSK steps through `srg_acs_psk8_state`.
- Reset. The equalizer's slot register in `srg_loop` is reset, because the
  mode register of `srg_eq` reads the mode of that slot in every idle cycle
  and was unknown from reset to the first pass. The RTL hid it, and the
  8PSK gate-level run showed it. `a_mode_known` of `srg_psk8_mode_chk` now
  fails on an unknown mode register.
- Deliberate test bugs. A draw of 20 rows (m084 to m103, 10 control and 10
  data) on the lines new or changed since release 1.3. Four survivors were
  caught by new checks or a stronger test, or proved equivalent, and m089
  is waived with its reason.
- Synthesis reports the worst path of each group of `syn/path_groups.txt`
  and, with `SYN_AREA_UNITS`, the area of each unit.
- CI time and disk. Each Verilator image of `make test` is a make target
  built once before its runs, images with the same sources are shared (29
  builds in place of 40), and the objects and precompiled headers of every
  image are deleted once it is linked, which took a clean build folder from
  about 15 GB to 1.7 GB. The top-level tests of `make coverage` are
  split between three builds, the evaluation code is compiled at `-O1` and
  the testbench coroutine at `-O0`, and the Verilator runtime is built once.
  The mutant runner checks the unchanged tree in the same queue as the rows,
  starts the longest rows first and ends a failing simulation at its first
  error. The `ingress` task of `make formal` proves by 3-induction with
  helper invariants in place of PDR, the late flow cover is one task for
  each pass count, and the longest tasks start first. `apb_access` has wait
  limits of its own, every bounded wait ends before the test's watchdog,
  and the failure action of every bound checker assertion is one macro,
  `SRG_CHK_FAIL`.
- Figures. The 8PSK throughput case keeps one sample every 6.39982 cycles
  with no sample behind the source, equalizer passes of 4,413 cycles
  (0.43 N), decoder passes of at most 3,651 cycles and status words within
  35,270 cycles (3.44 N) of the last sample (`make test-tb-psk8_throughput`).
  On `t10240` the bit-exact 8PSK model loses 0.081 dB against the
  floating-point reduced-state model (`make accuracy-8psk`). Full-size
  synthesis meets the layout estimate by 6 ps with 473,633 cells and
  115,817 um2, 16.5 % more area than release 1.3 (`make synth`), and the
  reduced layout meets setup and hold at both corners with no router fault
  (`make pnr`).
- The branch metric pipeline is one cycle longer in both modulations, so a
  QPSK equalizer pass takes one cycle more than in release 1.3 (3,112 cycles
  in the throughput case). QPSK frames decode bit for bit as in release 1.3.

### 1.3

Release 1.3 adds compressed exchange storage, the third of the later
features of the requirements. `make test` passes 168 tests and fails only
`tb-throughput-n16384`, as listed, and the synthesis, layout, equivalence
and gate-level runs of Measured results pass.

- Exchange codes: every LLR that passes between the equalizer and the
  decoder is stored as a 5-bit code, a sign over a 4-bit index into a
  table of 16 magnitudes, one table for each direction (`doc/algorithm.rst`,
  section Exchange codes). Values are coded where they are produced and
  expanded where they are used, so every unit still computes with 6-bit
  LLRs. The codes are always on, in both builds, and have no register.
- The exchange contexts fall from 196,608 to 163,840 bits and the SRAM
  total from 1,472,192 to 1,439,424 bits. A sub-bank word of 40 bits still
  takes the same register-file macros as one of 48 bits, so the area saved
  is in flip-flops: full-size synthesis falls from 344,947 to 340,898 cells
  and from 99,913 to 99,417 um2 with macros.
- Accuracy: every row with a limit was measured again with the codes and
  passes at the upper end of its 95% interval. With `ftn080_m3` the
  bit-exact model loses 0.052 dB on `t10240` and 0.095 dB (upper end
  0.157 dB) on `r05_8192`. With cancellation it crosses FER 1e-2 0.043 dB
  ahead of the floating-point model on `t10240` and loses 0.083 dB (upper
  end 0.138 dB) on `r05_8192` (`make accuracy-cancel`). With tap
  estimation it crosses 0.017 dB ahead on `t10240` and loses 0.056 dB
  (upper end 0.103 dB) on `r05_8192` (`make accuracy-estimate`). Against
  6-bit storage on the same frames the codes cost 0.007 dB on `t10240` and
  0.008 dB on `r05_8192` (`make accuracy`).
- Rows without a limit, measured again with the codes: cancellation gains
  the bit-exact model 0.093 dB on `t10240` and 0.110 dB on `r05_8192`,
  whose interval still reaches below zero. Estimated taps cost 0.330 dB on
  `t10240` against the profile's own taps, and a preamble of M = 2 costs
  1.024 dB there against the floating-point model at M = 8. On `r05_8192`
  the two cost 0.314 and 1.179 dB (`make accuracy-estimate`).
- A 3-bit index, which would have halved the exchange macros, cost about
  0.06 to 0.07 dB on `r05_8192` in short runs of two pairs of tables, which
  left no room under the specification's 0.2 dB limit. The accuracy
  results record the candidates.
- Results can differ from release 1.2 on any frame, a one-pass frame
  included, because the decoder reads its channel LLRs through the codes.
  The stimuli that tests picked for a behaviour were picked again where the
  codes changed it, and each test now fails if its frames lose that
  behaviour (`make test-picks`).
- The bound checker `srg_xcode_ref_chk` compares every coder and expander
  of the top level with the model in every cycle. Before it, a coder that
  rounded one tie the wrong way, or an expander with one wrong level, passed
  the top-level tests. The exchange checkers also fail on an unknown word
  written to an exchange sub-bank and on an unknown coder or expander input
  in a cycle that uses it.
- The six exchange code tests also run on the synthesized netlist of the
  reduced build (`make gls-xcode`).
- The verdict line of the top-level testbench, and the pass line of every
  unit testbench with bound checkers, now reads FAIL when any checker
  assertion failed. Every wait of the top-level tests has a cycle limit of
  its own and names what it waited for, and the abort tests check the exact
  number of frames aborted.
- `make sram` counts the SRAM bits of the elaborated design and runs with
  `make lint`. The mutant table has 83 rows after a sixth draw on the lines
  of the codes, and the equivalent rows are proved on their whole unit.
- The full-size layout estimate falls from +69.4 to +19.2 ps, and to
  -124.4 ps before repair on the profile RAM mask pins, with no RTL change
  on either path. Hold of the reduced layout at BC is met by 4.3 ps. The
  sign of the coders has only one deliberate test bug (m054). These are
  listed under Known issues.

### 1.2

Release 1.2 adds pilot-aided tap estimation, the second of the later
features of the requirements, and tightens the accuracy rule. Everything
below passes its tests, synthesis, layout, equivalence and gate-level runs
(Measured results).

- Tap estimation: each ISI profile has an estimation control `ISI_EST`
  (mode 0 to 3 and the period count M), reset to zero, and the block has a
  pilot sequence register `PILOT_SEQ`, reset to a 16-symbol Frank sequence.
  Both are snapshotted at admission. A frame in modes 1 to 3 carries a
  preamble of 8 + 16 M pilot samples ahead of its data, and the new unit
  `srg_pilot` correlates it into an estimate of taps 0 to L+4, published in
  the read-only registers `EST_TAPS_LO` to `EST_COUNT`. Mode 2 decodes the
  frame with the estimated taps 0 to L, and mode 3 also cancels with the
  estimated extra taps. Results 3 and 4 count from the preamble and data
  together (`doc/interface.rst`, section Tap estimation).
- Accuracy with estimation (mode 3, M = 8, `ftn050_m3`): the bit-exact
  model loses -0.009 dB (95% interval -0.028 to 0.005) on `t10240` and
  0.062 dB (0.028 to 0.116) on `r05_8192` against the floating-point model
  with the same estimator, within the specification's 0.2 dB limit.
  Estimated taps cost 0.328 dB on `t10240` against the profile's own taps,
  and with a preamble of M = 2 the bit-exact model loses 1.049 dB against
  the floating-point model at M = 8.
- The estimate is written into the frame's own tap snapshot, and a frame
  leaves intake only after that write is done or dropped, so the write can
  never reach the next frame in the same slot.
- In this release, a frame whose profile has estimation off, the value
  after reset, was decoded bit for bit as in release 1.1 (release 1.3
  changes results through the exchange codes). Every earlier test passes, every
  earlier deliberate test bug is still caught, and every target is still
  met. One figure that has no target of its own moved: the worst slack of
  full-size synthesis before repair fell from +95.6 to -27.1 ps on an
  unchanged path (Known issues, Timing margin).
- An accuracy loss now passes only when the upper end of its 95% interval
  is at or under 0.2 dB, and `make accuracy`, `make accuracy-cancel` and
  `make accuracy-estimate` fail otherwise. The cancellation run on the
  rate-1/2 code now uses `r05_8192`, where the loss is 0.078 dB (95%
  interval 0.040 to 0.115). The bit-exact gain of cancellation there,
  0.127 dB, still has an interval that reaches below zero (Known issues).
- Three cancellation cover points now count only steps where the front end
  changed the sample with nonzero extra taps.

### 1.1

Release 1.1 adds soft interference cancellation of the taps beyond the
trellis memory, the first of the later features of the requirements, and
fixes found in the review of release 1.0. Everything below passes its
tests, synthesis, layout, equivalence and gate-level runs. Its accuracy run
with cancellation measured `t10240` and `r05_2048`, and on `r05_2048` the
interval of the loss reached past the specification's 0.2 dB limit. Release 1.2 replaced
that figure with a run on `r05_8192`, which passes.

- Cancellation: four extra taps per ISI profile in the new registers
  `ISI_EXTRA_LO` and `ISI_EXTRA_HI`, reset to zero and snapshotted at
  admission. Each equalizer stream cancels their interference with soft
  symbols from the a-priori LLRs of its pass (`doc/algorithm.rst`). The
  throughput case keeps its line rate with cancellation active, and each
  pass gains two cycles. In this release, software written for release
  1.0, which never writes the new registers, got the results of release
  1.0 bit for bit (release 1.3 changes results through the exchange
  codes).
- Hold has a clock uncertainty of its own (20 ps, setup keeps 60 ps). The
  reduced layout needs 1,527 hold cells in place of 79,075 and ends with
  fewer cells and less area than release 1.0 despite the new logic.
- The decoder's reads and writes of the exchange contexts are registered
  ahead of the RAMs, so that path no longer sets the synthesis margin.
- One function (`rtl/srg_slot_entry.vh`) keeps slot ids and queue pointers
  inside the three entries, in every unit.
- The known-issues list has one parser, and a missed cover point is shown
  apart from the failing tests.
- The line rate at N = 16,384 is measured over twelve frames. It holds on
  average only with a source that can run ahead after a stall (Known
  issues).

### 1.0

This is the first release of the block, version 1.0. It has every feature
of the requirements above, and the known-issues list holds no data
corruption or hang. The `ID` register reads the fixed value 0x53524701 and
has no version field, so the version is given here only.

What the block does: it takes one QPSK sample per symbol and a descriptor
per frame, equalizes the faster-than-Nyquist intersymbol interference with
two windowed max-log BCJR engines, decodes the quasi-cyclic LDPC code with a
layered min-sum decoder, iterates the two until the parity checks are
satisfied or the outer limit is reached, and returns the information bits
and a status word per frame in admission order.

Against the specification's targets (figures in Measured results):

- Throughput case: one sample per 3.19992 cycles, every pass within 0.4 N,
  status within 2.66 N of the last sample.
- Accuracy: 0.045 dB loss on `t10240` and 0.087 dB on `r05_8192`, against
  the specification's limit of 0.2 dB.
- SRAM: 1,472,192 bits, against 1.5 Mbit.
- Full-size synthesis meets 320 MHz at the slow corner, by 7.4 ps in the
  layout estimate.
- The reduced build routes with no fault and meets setup and hold at both
  corners, its routed netlist is proved equal to the RTL, and its
  synthesized netlist passes top-level tests and leaves reset with every
  control output known.
- `make lint test elab mutants coverage formal` passes, with 100% of lines,
  99.7% of branches and 21 of 21 cover points.

Misses and limits, with their reasons, are listed under Known issues and
limits: the final decoder pass at N = 16,384 exceeds 0.4 N (a limit the
specification sets for the throughput case only), latency outside the
throughput case is a stated bound, the proofs hold at their small sizes,
and the energy table takes 66 cycles, two more than its budget of 64.

## Known issues and limits

Failing tests are listed in [dv/known_issues.txt](dv/known_issues.txt), each
with the error message that it is known to fail with. Any other failure of a
listed test fails `make test` (`doc/verification.rst`).
Other open items:

| Item | State |
|---|---|
| Line rate at N = 16,384 | Over 12 frames at 4 by 2 iterations the input keeps one sample every 3.199997 cycles after the first four frames, with the decoder busy 96.1 % of the time. From the sixth frame on, the input stalls 5,521 to 5,522 cycles in every second frame, and the average holds only because the testbench's source then sends a sample every cycle until it is back on schedule, up to 1,726 samples behind. A source that cannot run ahead needs a buffer of about 1,700 samples. The four decoder passes of a frame take 25,302 cycles against 26,214 cycles of input. The throughput test's rate check would pass despite such stalls (`make test-tb-throughput-n16384`). |
| Decoder pass at N = 16,384 | The final pass takes 8,251 cycles, above 0.4 N = 6,554, so `tb-throughput-n16384` is listed as a known failing test. The first and middle passes take 4,657 and 6,197 cycles and the equalizer pass 4,840. The specification sets 0.4 N for the throughput case only. The last sample to status word takes 57,951 cycles (3.54 N), within 4.8 N. |
| Latency outside the throughput case | Only the bound of `doc/interface.rst` is stated. At 8 by 4 iterations or for frames of a few windows the work exceeds 4.8 N. |
| Proof sizes | The flow proof is at N = 64 with passes of at most 2 cycles, and its wait bound is proved at that size only. The hazard proof takes Z = 32 with up to 4 block columns, 3 layers and 7 entries, and reset only in the first cycle. No proof covers the cancellation hand-off. Bound checkers assert it in every simulation. The 8PSK symbol count is proved at N = 64 only, the one code of the ingress harness, and `srg_mod_chk` checks it for the codes of each simulation. |
| Energy table | Ready 66 cycles after a pass starts, not within its budget of 64 (`make test-eq-full-sim`). The pass still meets 0.4 N. |
| Timing margin | Full-size synthesis meets the layout estimate by 6 ps, on the path from the mode register of `srg_eq` into the branch metric products (19.2 ps in release 1.3, on the decoder's read address into the interleaver). Before repair, 60 mask pins of the two profile RAM macros miss by up to 130.0 ps (124.4 ps in release 1.3), because one address register drives them through two unbuffered gates. A register after the divide in the interleaver's address would remove the read address path but changes the read latency of the exchange contexts, and was not done (`make synth`). The layout of the reduced build meets setup with more than 760 ps (`make pnr-layout`). |
| Accuracy of cancellation on `r05_8192` | The loss passes, but the bit-exact gain of cancellation, 0.110 dB, has a 95% interval of -0.211 to 0.500 dB. The bit-exact model without extra taps has 1.19e-2 at 3.90 dB and 9.80e-3 at 4.00 dB, so its crossing lies between two points whose intervals both hold 1e-2, and its bootstrap interval is wide (3.670 to 4.385 dB). The floating-point gain, 0.089 dB (0.051 to 0.131), is above zero. A point between 3.90 and 4.00 dB, or more errors at both, would narrow the bit-exact gain (`make accuracy-cancel`, `dv/accuracy/results.rst`). The run covers `ftn050_m3` only, not the `_m2` or tau 0.55 sets. |
| Cancellation with strong extra taps | In the model, hand-made extra taps as large as the main tap (for example -30+24j after `ftn080_m3`, 10 dB) left more unsatisfied checks with cancellation than without, in every frame tried. The gain is measured only on `ftn050_m3`, whose extra taps hold 1.9 % of the response energy. |
| Cancellation cover points | The three context points count only steps at which the front end changed the sample, but `cov_cancel_backward_boundary` takes offsets up to L+3 of a window's lowest word. Above offset L some context pairs come from the word itself, so a hit there need not involve the hand-off. The point also counts the backward streams of both engines together (`doc/verification.rst`, section Coverage). |
| Estimate hold at the top level | In `tb-pilot_slots` the descriptor that waits for the slot of a frame rejected at its first data sample is accepted 7 to 8 cycles after that frame's last pilot, after the estimate write, which comes 2 cycles after the last pilot. The test shows that the waiting frame decodes with its own taps, but not that the hold is what keeps the write away from it. The hold is shown by `test-flow-preamble`, which fails unless rejections leave in the cycle after their own estimate, by the checker `srg_est_chk` in every simulation, and by the `ingress` task of `make formal`, which fails when the hold is removed. Since that task proves by induction, the failure is in the induction step, not a trace from reset: bounded searches had reached 12 to 14 steps of the about 30 that such a trace needs when they were stopped. |
| Estimate hold of a fill | The hold can delay only a rejection. An estimate is owed for the 2 cycles after a last pilot, and a frame's fill comes at least 32 data samples later, so `cov_est_hold_fill` cannot be reached and is listed in `dv/known_issues.txt`. |
| Tap estimation cover points | `cov_pilot_cut_short`, `cov_pilot_tlast_on_last` and `cov_pilot_first_after_last` are hit once each, and `cov_est_write_rejected` and `cov_est_hold_reject` only by `tb-pilot_slots`. The points are bound at the top level, so the unit runs do not count them. |
| Estimator in the flow proof | The flow proof replaces `srg_pilot` with a stand-in that keeps its timing (`est_valid` two cycles after `pilot_last`, dropped by an abort), and leaves the taps free. `srg_est_chk` asserts that timing in every simulation. |
| Equivalence of `srg_cancel` alone | The unit-by-unit check of the layout gave no answer for `srg_cancel` in 2,220 s. The whole synthesized netlist, `srg_cancel` included, is proved equal to the RTL with the synthesis stage files as hints (`make pnr-eq`, `syn/README.rst`). |
| Mutant waivers | The two waived rows, m019 and m089, are argued equivalent at the ports in their reasons, without a proof. For m089 (`srg_acs_bwd`, the reset value of a select register that `step_reg` gates) the equivalence check cuts the unit at `step_reg` and gives no answer. No further row can be waived. |
| Size of the mutant proofs | The equivalent rows of `srg_llr` (m020, m027) are proved on the reduced build, 16 states, because the full-size proof took 187 to 214 s under the load of CI against the runner's limit of 300 s a step, which now holds for builds and tests, while a proof has 900 s (`MUTANT_PROOF_WALL`). The whole-unit proofs of `srg_cancel` (m057, m061) took 64 to 67 s alone and gave no answer within 300 s in a CI run beside a layout. The faulted lines are the same in both builds, but the full-size unit is not proved (`make mutants`, `doc/verification.rst`, section Equivalence proofs). |
| Area | Arrays of 4,096 bits or less stay in flip-flops by the wrapper rule, about 25,000 registers of them in the interleaver of the reduced build. The four branch-metric pipelines are about 40% of the cells. The 8PSK mode adds 16,514 um2 to release 1.3 with the units kept apart, most of it in the branch metrics (5,954 um2), the recursions (6,282 um2), the pass control (2,198 um2) and the cancellation front ends (1,376 um2), by `make synth` with `SYN_AREA_UNITS` (`syn/README.rst`, 8PSK mode). |
| Exchange macros | A sub-bank word of 8 codes of 5 bits (40 bits) takes four `fakeregfile_128x64` macros a sub-bank, as the 48-bit word of release 1.2 did, so the codes save 32,768 SRAM bits but no macro area. Words of 32 bits or less would pack two to a macro word and save 16 of the 32 exchange macros (about 4,400 um2), but a 3-bit index cost about 0.06 to 0.07 dB on `r05_8192` in short runs, which leaves no room under the specification's 0.2 dB limit (`dv/accuracy/results.rst`, Choice of the exchange tables). |
| SRAM count | `make sram` checks the bits of the arrays, 1,439,424, against the specification's limit read as 1,500,000 bits. The macros that hold them have 1,560,576 bits, because a tiling leaves words and columns unused (24 bits of every macro word of an exchange sub-bank), above that reading and below 1,572,864 (1.5 x 2^20), so the block would not meet the decimal reading if macro bits were counted. The array count includes the 512 last-use flags, which stay in flip-flops. |
| Hold margin of the reduced layout | Hold is met at BC by 5.3 ps in the layout of the RTL in main (4.3 ps in release 1.3, 7.0 ps in release 1.2), between two registers of the decoder. In release 1.3 the worst end was the write data of an alpha window macro, which asks for 50 ps of hold (`make pnr-layout`). |
| Deliberate test bugs of the exchange codes | Of the 19 rows drawn on the lines of the codes (m065 to m083), only m065 is control, because the release changed two control lines and both already held rows. The sign of `srg_xc_coder` has only m054, since the draw did not reach its `negative` line, and output connections of plain names (`prior_i`, `code_i`) have no operator. Faults applied by hand to copies of the tree (every instance of one kind on the other table, the sign forced to 0, set on index 0 or taken from bit 4) each fail a unit test and the top-level exchange code tests (`doc/verification.rst`, section Mutants). A negative zero changes no output of the block, so at the top level only the checkers `srg_xcode_chk` and `srg_xcode_ref_chk` catch it. |
| Names of the exchange codes | `srg_xc_coder` and `srg_xc_expander` use the prefix of the exchange contexts (`SRG_XC_*`), and some signals that hold codes keep names that say LLR (`SRG_XC_LLRS`, `BANK_LLRS`, `m_ext`). Renaming the modules changes the names in the netlists after the layout, so it was left out of this release. |
| Gate-level exchange tests | The exchange checkers are not bound to the netlist, so `make gls-xcode` compares only the output bits and status words with the model. |
| Waits of the top-level tests | Every bounded wait of a top-level test, the two waits of each APB access included, ends in the cycle before the test's watchdog and fails naming the wait. The drain limit (280,000 cycles) stays above the cycle limit of most tests, so there the cycle limit bounds the drain. The estimate reads during a drain and the `STATUS` reads of `random` check their limit only between steps and can still reach the watchdog first, which names the wait. The APB limit (12,000 cycles) follows from the bound on a `PROF_VALID` write in `doc/interface.rst`, and the longest APB wait (49 cycles) was measured in six top-level tests only. The hand-driven APB accesses at reset release in `reset` and `pilot_reset` keep a 1,000-cycle loop of their own that reports and goes on. |
| Accuracy of 8PSK | The 8PSK row of `r05_8192` misses the specification's limit of 0.2 dB. In the second full run, with 100 frame errors at every bracketing point, the bit-exact model crosses FER 1e-2 at 4.493 dB and the floating-point reduced-state model at 4.263 dB, a loss of 0.230 dB with a 95% interval of 0.168 to 0.309 dB (`make accuracy-8psk`). The first run, from points of about 20 errors, gave 0.296 dB. On the same frames at 4.40 and 4.60 dB the bit-exact model with 6-bit exchange storage made 35 and 17 errors where the 5-bit codes made 36 and 16, a cost of the codes of 0.023 dB (-0.096 to 0.167) from these short points, so the loss seems to lie on the equalizer's side of the bit-exact model (8-bit samples and taps, the fixed-point trellis), not in the exchange codes. Where in the equalizer was not measured. The row of `t10240` passes (0.081 dB, upper end 0.094 dB). The full-state receiver takes 2.3 s a frame against 0.28 s for the reduced-state one, about five core-hours for a crossing from points of 30 errors. It ran at one point only, so the cost of the state reduction is not measured (`dv/accuracy/results.rst`, 8PSK run). |
| Unknown pass fields of the loop | Besides the equalizer slot, which is now reset, the pass fields of `srg_loop` (`dec_slot_reg`, `dec_ctx_reg` and the done fields) stay unknown until their first load. `gls-known` and the 8PSK gate-level runs show none of them reaching a control output, but no assertion checks it. |
| Start after a pass of the other mode | `srg_loop` starts the next equalizer pass two cycles after `eq_done`, in both modes, so no top-level test can start a pass in the cycle after the last pass's done. An abort ends every admitted frame, so no top-level test can start a QPSK pass at once after an aborted 8PSK pass either: in `psk8_mix_switch` the QPSK pass starts 38 cycles after the abort, and in `psk8_mix_abort_step` the QPSK frame is sent after it. `psk8_mix_switch` alternates the modes with starts two cycles after done (15 of 16 passes), and the equalizer unit test starts a QPSK pass in the cycle after an 8PSK done and after an 8PSK abort (`make test-eq-full-sim`). The top-level tests infer the mode of a pass from its length and the frame order, and the bound checker `srg_psk8_mode_chk` checks it. |
| Hand-offs inside the equalizer | Two hand-offs between the 8PSK units are made in `srg_eq`. It clears `FIRST` in cycle 1 of an 8PSK step before `srg_acs_bwd`, and an abort resets the datapath units for one cycle, so that a pass started in the next cycle can change the mode with no step of the old mode in a unit. The start of a pass is routed by `eq_psk8` itself, because `srg_loop` changes the slot in the cycle of `eq_start`, and the mode register holds that value from the first busy cycle (`doc/architecture.rst`, 8PSK stream schedule). An abort in cycle 0 of an 8PSK step still writes one alpha word of the aborted pass, as a QPSK abort does. A new pass writes each alpha word before it reads it, so this is harmless by reasoning, not by a test. |
| Last slot word of an 8PSK frame | `N` is a multiple of 32, so `S mod 16` is 0, 11 or 6 and the last slot word holds 16, 11 or 6 samples. The other counts from 1 to 15 cannot occur, and the pass control test covers these three. |
| 8PSK spread proof at memory 1 | The task `modulo/spread_psk8_m1` did not decide in 1,800 s with any engine tried, so it is not a default task and `make formal` does not run it. `local_psk8_m1` proves the same bound. |
| 8PSK checkers | `a_select_gap` and `a_select_spread` of `srg_psk8_select_chk` take differences as 12-bit signed values, so a gap of 2^11 or more would wrap and look small. `srg_psk8_frame_chk` takes the first read of each exchange word in a pass as its value at the pass start, so it checks the hazard rule, not the memory contents. `a_pass_mode` watches the mode inputs of the units, not of the modules nested in them. The step-order assertions were rewritten after a one-cycle abort in cycle 0 of a step was found to escape `disable iff`; the other multi-cycle assertions on these units were read for the same gap and none needs the change, which rests on that reading and on `psk8_abort_sweep` (`doc/verification.rst`, 8PSK step order and aborts). |
| Timing of the 8PSK units | The full-size synthesis of the final RTL (`make synth`) meets the layout estimate by 6 ps, the smallest margin of any release, on the path from the mode register of `srg_eq` into the branch metric pipelines, which meets by +155.9 ps before repair. Before repair the 60 mask pins of the profile RAM miss by up to 130.0 ps, as in release 1.3, and 64 bits of the energy table of `srg_bmu` miss by up to 22.2 ps, from the scale register through nets of up to 90 pins that only repair buffers. They met by 12.4 ps on the RTL before the reset of the equalizer slot, which changes no logic of `srg_bmu`, so this margin moves by about 35 ps with how synthesis builds the netlist. `make synth` now reports it as the group `bmu_energy`. Every 8PSK path group meets, the recursion loop by +1,128.5 ps in 26 levels and the buffer select into the cancellation front ends by +269.4 ps. `srg_cancel` alone meets with +821.2 ps (`make synth-cancel`), where its shared multipliers had missed by 80.6 ps, and `srg_llr` alone meets with +48.6 ps. With the units kept apart (`SYN_AREA_UNITS`), the energy table misses by 532.0 ps, the forward bank select into the LLR trees by 520.2 ps and the mode register into the branch metric products by 230.4 ps, so these paths rely on optimization across unit ports. The 8PSK tree has 473,633 cells and 115,817.3 um2 flat, 16.5 % more area than release 1.3 (`syn/README.rst`, section 8PSK mode). |
| 8PSK test codes | `c192_z96` has codewords of weight 2, and in the model 20 of 60 8PSK frames of it at 14 dB decode to a wrong codeword, most reported as converged, so the frame test passes only on the frames it takes. `c1088_l32` (rate 0.94) fails in 8PSK with the extra taps of the QPSK test sets, in both models, because on a first pass the five cancelled taps act as noise. The 8PSK accuracy row of `r05_8192` may miss the specification's limit (Accuracy of 8PSK). |
| Repeated code | The two pass schedules repeat some code, because the 8PSK schedule was written beside the QPSK one and then made to share its registers. `srg_bcjr_ctl` and `srg_bcjr_psk8` each keep a state machine of the same shape (idle, table, run, drain) with its counters, done and busy, although only one runs at a time, so one state register could serve both. Their word-update functions `put_pair` and `put` differ only in the field width. `srg_delay` clears its data stages as well as its valid bit, where only the valid bit needs the reset. In the testbenches, the equalizer unit test repeats its pass check for the 8PSK cases, and `srg_cover.sv` repeats its mode tracking. None of these changes the function, and none was mended for this release, because each RTL change would need the synthesis, layout and equivalence runs again. |
| Time of CI | Within the half hour by a small margin. A run of `.ci/run` on main from a clean clone with an empty `HOME` on the quiet 8-core machine, started at 04:03 UTC on 22 December 2026, took 1,669 s: about 750 s for `make lint test elab`, 206 s for `make mutants` and 710 s for `make coverage` beside `make formal`, and left 1.7 GB in `build/`. The run before the changes to the test, coverage, mutant and proof set-up took 2,841 s. The margin is about 130 s, so a loaded or slower machine goes over: a run beside an accuracy sweep on eight more jobs took 3,021 s. The longest proof, `modulo/local_psk8_m1`, took 175 s in the quiet run. A later run of `.ci/run` on main, after the changes to the test summary and the documents, took 903 s on an 8-core AMD EPYC machine with 23 GiB, from a clean clone with an empty `HOME` at 19:32 UTC on 22 December 2026 (mutants 115 s, coverage 385 s beside the proofs). The machines differ, so the two figures do not measure a change of the run. No 2-core run was made. |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared definitions `srg_defs.vh`, file lists, RAM wrappers and macro models |
| `dv/model/` | Reference model in C, DPI layer, frame builder, floating-point model |
| `dv/tb/`, `dv/unit/` | Top-level and unit testbenches |
| `dv/checkers/` | Bound SystemVerilog checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/tests/cases/` | Codes, generators and tap sets made by the project, with their generators |
| `dv/mutants/` | Mutant draw, runner and table |
| `doc/` | Specification and guides |
| `syn/` | Timing constraints and layout settings |
| `sw/` | Register header |
| `tools/` | Tool settings and scripts |
