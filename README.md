# Srirangam-FTN

Srirangam-FTN is an iterative detection and decoding subsystem for
faster-than-Nyquist QPSK. Two sliding-window max-log BCJR equalizer engines
with a 64-state trellis exchange extrinsic information with a 32-lane layered
LDPC decoder, and a frame runs up to 8 outer iterations until its parity
checks are satisfied. The block is hand-written Verilog-2005 for ASAP7 at
320 MHz, with one clock and a synchronous reset.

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
make lint test elab mutants coverage formal-modulo
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` with reasons |
| `make test` | Every unit and top-level test, closing with `N passed, N failed` |
| `make elab` | Synthesis lint with chip rules: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | Line, branch and cover-point coverage from the Verilator runs |
| `make accuracy` | Bit-exact model against the floating-point model |
| `make synth` | Full-size synthesis at the slow corner |
| `make pnr` | Reduced build through place and route |

[doc/verification.rst](doc/verification.rst) describes the reference model,
the tests and the proofs, and [doc/design_review.rst](doc/design_review.rst)
the review of the plan.

## Measured results

| Figure | Specification | Measured | Target |
|---|---|---|---|
| Input rate, throughput case | one sample per 3.2 cycles | one per 3.1999 cycles | `make test-tb-throughput` |
| Equalizer pass, N = 10,240 | at most 4,096 cycles | 3,110 | `make test-tb-throughput` |
| Decoder pass, N = 10,240 (first, middle, final) | at most 4,096 cycles | 2,164, 2,746, 3,651 | `make test-dec-throughput-sim` |
| Last sample to status word | at most 4.8 N = 49,152 cycles | 27,198 (2.66 N) | `make test-tb-throughput` |
| Loss of the bit-exact model at FER 1e-2 | at most 0.2 dB | 0.073 dB (3.352 against 3.279 dB) | `make accuracy` |
| SRAM at N = 16,384 | at most 1.5 Mbit | 1,472,192 bits | table below |
| Line and branch coverage | at least 90% | 100% of 1,705 lines, 99.7% of 708 branches | `make coverage` |
| Synthesis, full size, slow corner | 320 MHz | +163 ps worst slack before repair, 15 ps by the layout estimate | `make synth` |
| Cells, full size | least area | 382,391 cells (52,000 registers), 104,847 um2 | `make synth` |

The throughput case is the code `t10240` (N = 10,240, rate 0.8) at 4 outer
by 2 inner iterations with no early stop. The accuracy figure compares the
two models on the same frames of `t10240` near FER 1e-2, with about 1,000
frames a point. The two points that bracket 1e-2 hold only 7 and 5 frame
errors, so the 95% ranges of the crossing points are open on one side and
the figure rests on the point estimate (`dv/accuracy/results.rst`).
Verilator counts line coverage by whole `always` blocks and gives
continuous assigns no points, so the coverage figure overstates what was
exercised.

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
| Resident code profiles | 4 x 256 x 15 | 15,360 |
| Profile snapshots | 768 x 15 | 11,520 |
| Last-use flags | 2 x 256 x 1 | 512 |
| Total | | 1,472,192 |

The specification's limit is 1.5 Mbit, read as 1,500,000 bits.

## Known issues and limits

Failing tests are listed in [dv/known_issues.txt](dv/known_issues.txt).
Other open items:

| Item | State |
|---|---|
| Posterior hazard proof (`make formal-hazard`) | Bounded to depth 46. Three of four profile layouts pass (8 to 26 minutes each), one was undecided after 25 minutes, so the proof fails and is not in CI. It is not inductive. |
| Frame-flow proofs (`make formal-flow`) | Each of ingress, loop and egress is proved alone with its neighbours' rules as assumptions. A proof of the three together and the bound on the time a tag takes to leave were not decided. |
| Latency outside the throughput case | Only the bound of `doc/interface.rst` is stated. At 8 by 4 iterations or for frames of a few windows the work exceeds 4.8 N. |
| Decoder pass at N = 16,384 | The final pass takes 8,251 cycles, above 0.4 N (`make test-dec-code-n16384-sim`). The specification sets 0.4 N for the throughput case only. |
| Pass timing from a random start | The longest decoder pass takes 3,648 cycles from an unknown start and 3,651 from a random one, so some state that affects timing is not reset. Outputs match the model in both. |
| Energy table | Ready 66 cycles after a pass starts, not within 64 as planned (`make test-eq-full-sim`). The pass still meets 0.4 N. |
| Timing margin | The decoder write path into the interleaver varied by about 270 ps between synthesis runs with unrelated changes, and `rst_n` to `s_apb_pslverr` meets the layout estimate by 15 ps. |
| Area | Arrays of 4,096 bits or less stay in flip-flops by the wrapper rule. The resident profiles alone cost about 7,300 um2 that way. The four branch-metric pipelines are about 40% of the cells. |
| Layout of the reduced build (`make pnr`) | Every net routed with no router fault, setup met at WC (+47 ps) and BC. Hold is missed by 3.5 ps at WC (2 ends) and 21 ps at BC (562 ends) after two attempts. Figures and causes are in `syn/README.rst`. |
| Equivalence of the routed netlist (`make pnr-eq`) | No answer after 29 minutes, so no result is claimed. |
| Gate-level simulation | The synthesized netlist has not yet been run through a top-level test or started from unknown values. |
| Coverage points | Stops at LDPC iterations 3 and 4 are not reached by the top-level tests (`make coverage`). |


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
