# Srirangam-FTN

Srirangam-FTN is an iterative detection and decoding subsystem for
faster-than-Nyquist QPSK. Two sliding-window max-log BCJR equalizer engines
with a 64-state trellis exchange extrinsic information with a 32-lane layered
LDPC decoder, and a frame runs up to 8 outer iterations until its parity
checks are satisfied. The block is hand-written Verilog-2005 for ASAP7 at
320 MHz, with one clock and a synchronous reset. This is version 1.0.

```
 s_axis_sym  --+                                          +--> m_axis_bits
 s_axis_desc --+--> srg_ingress -- slot RAMs ---+         |
                    (3 slots, snapshots)        |     srg_egress --> m_axis_stat
                          |                     v         ^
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
make lint test elab mutants coverage formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` with reasons |
| `make test` | Every unit and top-level test, closing with `N passed, N failed` |
| `make elab` | Synthesis lint with chip rules: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | SymbiYosys proofs in `dv/formal`, two tasks at a time |
| `make coverage` | Line, branch and cover-point coverage from the Verilator runs |
| `make accuracy` | Bit-exact model against the floating-point model |
| `make synth` | Full-size synthesis at the slow corner |
| `make pnr` | Reduced build through synthesis, place and route, and the equivalence check (`make pnr-synth`, `make pnr-layout`, `make pnr-eq`) |
| `make gls-smoke`, `gls-reset`, `gls-short`, `gls-random` | Top-level tests on the synthesized netlist of the reduced build |
| `make gls-known` | The reset test on that netlist from unknown values, failing on any control output that is unknown after reset |

[doc/verification.rst](doc/verification.rst) describes the reference model,
the tests and the proofs, and [doc/design_review.rst](doc/design_review.rst)
the review of the plan.

## Measured results

Every figure below comes from the RTL of this release, measured by the make
target in the last column.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| Input rate, throughput case | one sample per 3.2 cycles | one per 3.19992 cycles | `make test-tb-throughput` |
| Equalizer pass, N = 10,240 | at most 4,096 cycles | 3,109 | `make test-tb-throughput` |
| Decoder pass, N = 10,240 (first, middle, final) | at most 4,096 cycles | 2,164, 2,746, 3,651 | `make test-tb-throughput` |
| Last sample to status word | at most 4.8 N = 49,152 cycles | 27,196 (2.66 N) | `make test-tb-throughput` |
| Input rate at N = 16,384, 4 by 2 iterations | one sample per 3.2 cycles | one per 3.19995 cycles | `make test-tb-throughput-n16384` |
| Loss of the bit-exact model at FER 1e-2, `t10240` | at most 0.2 dB | 0.045 dB (95% interval 0.031 to 0.058) | `make accuracy` |
| Loss of the bit-exact model at FER 1e-2, `r05_8192` | at most 0.2 dB | 0.087 dB (95% interval 0.043 to 0.151) | `make accuracy` |
| SRAM at N = 16,384 | at most 1.5 Mbit | 1,472,192 bits | table below |
| Line and branch coverage | at least 90% | 100% of 1,778 lines, 99.7% of 758 branches | `make coverage` |
| Cover points | every point of the test plan | 21 of 21 | `make coverage` |
| Deliberate test bugs (mutants) | 30, at most 2 waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Proofs | decided, depth stated | all tasks pass (methods in the verification guide) | `make formal` |
| Synthesis, full size, slow corner | 320 MHz | +153.2 ps worst slack before repair, +7.4 ps by the layout estimate | `make synth` |
| Cells, full size | least area | 328,552 cells (36,628 registers), 97,275 um2 with macros | `make synth` |
| Layout of the reduced build, WC and BC | no negative setup or hold slack, no router fault | setup +799.1 and +1,000.3 ps, hold +62.5 and +5.0 ps, 0 faults, every net routed | `make pnr-layout` |
| Equivalence of the routed reduced build | proved equal to the RTL | equivalent: 12 units and their glue against the RTL, the routed netlist against the synthesized one | `make pnr-eq` |
| Gate-level runs of the reduced build | one top-level test, known control outputs from x | `gls-smoke` passes, and every control output is known in all 4,186 cycles after reset | `make gls-smoke`, `make gls-known` |

The throughput case is the code `t10240` (N = 10,240, rate 0.8) at 4 outer
by 2 inner iterations with no early stop. `doc/verification.rst` describes
each measurement, and `syn/README.rst` the layout and its figures. The
accuracy run compares the bit-exact model with the floating-point model on
the same frames, with at least 100 frame errors at each of the two points
that bracket FER 1e-2 in each model (`dv/accuracy/results.rst`).
Verilator counts line coverage by whole `always` blocks and gives
continuous assigns no points, so the coverage figure overstates what was
exercised.

The four resident code profiles share one 1,024 by 15 RAM in two
register-file macros. In flip-flops they took about 7,300 um2. With the
other changes of this release (registered counter events and APB answers,
guarded slot reads), full-size synthesis went from 382,391 cells and
104,847 um2 to 328,552 cells and 97,275 um2, macros included, both from
`make synth`.

## Memory

SRAM bits at the full size, as built. The RAM wrappers place arrays over
4,096 bits in ASAP7 register-file macros and keep smaller ones in
flip-flops.

| Memory | Organization | Bits |
|---|---|---|
| Slot RAMs | 3 x 512 x 256 | 393,216 |
| Alpha windows | 2 engines x 2 banks x 128 x 768 | 393,216 |
| Exchange contexts | 2 x 4 sub-banks x 512 x 48 | 196,608 |
| Posterior | 512 x 288 | 147,456 |
| Check rows | 2 contexts x 128 x 512 | 131,072 |
| Edge signs | 2 contexts x 2,048 x 32 | 131,072 |
| Decision memories | 2 x 512 x 32 | 32,768 |
| Q buffer | 64 x 303 | 19,392 |
| Resident code profiles | 1,024 x 15 | 15,360 |
| Profile snapshots | 768 x 15 | 11,520 |
| Last-use flags | 2 x 256 x 1 | 512 |
| Total | | 1,472,192 |

The specification's limit is 1.5 Mbit, read as 1,500,000 bits.

## Release notes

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
  a limit of 0.2 dB.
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

Failing tests are listed in [dv/known_issues.txt](dv/known_issues.txt).
Other open items:

| Item | State |
|---|---|
| Decoder pass at N = 16,384 | The final pass takes 8,251 cycles, above 0.4 N = 6,554 (`make test-tb-throughput-n16384`, listed as a known failing test). The first and middle passes take 4,657 and 6,197 cycles and the equalizer pass 4,837. The specification sets 0.4 N for the throughput case only. The input rate is met, and the last sample to status word takes 57,945 cycles (3.54 N), within 4.8 N. Only five frames were run. |
| Latency outside the throughput case | Only the bound of `doc/interface.rst` is stated. At 8 by 4 iterations or for frames of a few windows the work exceeds 4.8 N. |
| Proof sizes | The flow proof is at N = 64 with passes of at most 2 cycles, and its wait bound is proved at that size only. The hazard proof takes Z = 32 with up to 4 block columns, 3 layers and 7 entries, and reset only in the first cycle. |
| Energy table | Ready 66 cycles after a pass starts, not within its budget of 64 (`make test-eq-full-sim`). The pass still meets 0.4 N. |
| Timing margin | Full-size synthesis meets the layout estimate by 7.4 ps. The decoder write path into the interleaver has varied by some 270 ps between synthesis runs, and `rst_n` reaches `s_axis_sym_tready` and `s_axis_desc_tready` through the reset fan-out tree with about 58 ps to spare by the estimate. |
| Hold cells | The reduced layout holds 79,075 hold buffers, mostly because the 60 ps clock uncertainty also applies to hold. A smaller hold uncertainty was tried only up to the clock tree (`syn/README.rst`) and was not adopted. |
| Area | Arrays of 4,096 bits or less stay in flip-flops by the wrapper rule, about 25,000 registers of them in the interleaver of the reduced build. The four branch-metric pipelines are about 40% of the cells. |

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
