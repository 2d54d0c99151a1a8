Verification
============

The block is checked against one bit-exact reference model in C
(``dv/model``), written from :doc:`algorithm` and :doc:`interface` without
reference to the RTL. Every testbench takes its expected values from that
model, from rules of the specification computed in the testbench, or from an
independent formula (the interleaver). Nothing is compared with values read
back from the design itself.

You run the suite with ``make test``. Each test writes
``build/results/NAME.log``, and the summary closes with the line
``N passed, N failed``. Tests listed in ``dv/known_issues.txt`` are reported
but do not fail the run. ``make test-NAME`` runs one test. Every testbench
runs in the simulator, and the same testbenches also build in Verilator,
which gives line and branch coverage.

Reference model
---------------

=====================  =========================================================
File                   Contents
=====================  =========================================================
``srg_model_code.c``   Header fields, profile checks, interleaver, file loaders
``srg_model_eq.c``     Equalizer pass: cancellation, branch metrics, windows,
                       recursions, LLRs
``srg_model_dec.c``    Layered min-sum pass with persistent compressed messages
``srg_model_frame.c``  Outer loop, stop rule, status fields, information words
``srg_dpi.c``          Scalar DPI-C layer for the SystemVerilog testbenches
``srg_model_cli.c``    Command line, used by the accuracy run
``srg_frames.c``       Frame builder: encoder, interleaver, QPSK, ISI with extra
                       taps, AWGN
``float_model.py``     Floating-point full-frame receiver, NumPy
=====================  =========================================================

``test-model`` checks the model against hand-worked cases (min-sum arithmetic
over two layers and a rebuild, a memoryless equalizer, rounding of negative
values), against an exhaustive search over every symbol sequence on short
frames, and against codewords found by elimination on the parity matrix.
``test-model_frames`` decodes the frame builder's frames and compares the
bits with the transmitted information bits.

The model cancels the extra taps in a step ahead of the branch metrics.
``srg_cancel`` forms ``y'`` of every symbol of a pass from the samples and
the a-priori LLRs held at the pass start, and ``srg_eq_pass`` computes the
branch metrics from ``y'``. A first pass has no a-priori LLRs and skips the
step. An ``.isi`` file holds two or four tap words, and a file with two has
zero extra taps. The command line's option ``--no-extra`` decodes with the
extra taps left out, which gives the accuracy run its comparison without
cancellation.

``test-model`` checks the soft values against ``round(16 tanh(a/4))``, the
cancelled sample on hand-worked cases (rounding of halves and of negative
sums, both limits, symbols before the frame) and against a second reading of
the formulas on random inputs. It also checks that zero extra taps, a first
pass and zero a-priori LLRs each give the extrinsic LLRs of the model
without cancellation, by checksums taken from that model on the same inputs.

The frame builder passes the symbols through taps 0 to ``L`` and the extra
taps as taps ``L+1`` to ``L+4``, so
``2y_n = sum_k h_k x_(n-k) + sum_j g_j x_(n-L-1-j)``. When it sets the noise
for an Eb/N0, it counts the energy of every tap, the extra taps included,
because they belong to the physical channel. The symbols four to seven
before the frame, which only extra taps reach, come from a second random
stream, seeded from the next four splitmix64 outputs after the frame's own
seed. The information bits and the noise of a frame therefore do not depend
on the extra taps, and a two-word file builds the same frames as before.
``test-model_frames`` also decodes frames through the extra taps
``-20+16j``, ``12-8j``, ``-10+12j`` and ``6-4j`` at 10 dB with and without
cancellation, and checks that two zero extra tap words build the same frames
as the two-word file.

Test inputs
-----------

``dv/tests/cases`` holds the code profiles, generators and tap sets that the
project made, each with its generator script. Its README lists every code.
Frames are built from fixed seeds at test time and are not committed.
``dv/tests/fixtures`` is reserved for inputs taken from elsewhere and is empty.

Tests
-----

======================  =================================================================
Tests                   What they check
======================  =================================================================
``model*``, ``frames``  Reference model, frame builder, generated codes and illegal
                        profiles
``unit_ram_*``          RAM wrappers against a behavioural array, both simulators
``regs-*``              Register map, access types, W1C, counters, interrupts, profile
                        checks against the model's mask for every case profile
``ileave-*``            Both interleaver directions over every legal frame shape, both
                        contexts, same-word read and write
``eq-*``                Equalizer passes against the model's ``srg_eq_pass``: short,
                        partial, odd and largest frames, later passes with a-priori LLRs,
                        rails at scale 255, clean frames, abort, both ISI memories
``cancel-*``            Cancellation front end against the model's ``srg_cancel``: every
                        a-priori LLR in every pair, taps at -128 and 127, both limits,
                        random steps with bubbles, tap loads and a reset, both ISI
                        memories
``dec-*``               Decoder passes against the model's ``srg_dec_pass``: every
                        ``Z``, 1 to 4 iterations, every stop class, two contexts,
                        random start state, throughput code cycles
``flow-*``              Ingress, loop and egress with behavioural stand-ins: pairing,
                        rejections, snapshots, scheduling, decision copy, abort in every
                        frame state, flush, reset
``tb-*``                Whole block against the model through DPI-C, with random valid
                        gaps and backpressure on every stream (list below)
======================  =================================================================

Top-level tests, each also on the reduced build where its codes fit:

==============  ==================================================================
Test            Case
==============  ==================================================================
``smoke``       One small frame through the block
``main``        Frames of the throughput code and the rate-1/2 code back to back
``reject``      Every rejection reason, later frames unaffected
``profiles``    Code and ISI profiles changed while a frame in flight uses one,
                every illegal profile refused, writes to a valid profile refused
``abort``       Abort with two frames in flight and a third filling, descriptors
                ahead of their samples, a presented word held by backpressure
``reset``       Reset in mid-traffic, then an APB access and a stream transfer
                offered in the first cycle after reset
``short``       Frames shorter than two windows, partial and odd last windows
``rails``       Inputs saturated at the rails at noise scale 255
``early``       A frame that converges on its first pass while an older frame
                is still iterating
``flush``       Flush, the empty interrupt, counters and interrupt status
``throughput``  Throughput code at 4 by 2 iterations with no early stop, samples
                every 3.2 cycles, pass cycles and latency measured
``stops``       Frames that stop at LDPC iterations 3 and 4, in the first pass and
                a later one, below and at the iteration limit
``random``      Random mix on fixed seeds, described below
==============  ==================================================================

The cancellation tests run frames through nonzero extra taps, and each
frame must run at least three outer passes in the model, so that at least two
of them cancel. They run on both builds, except where the table says.

=====================  ===========================================================
Test                   Case
=====================  ===========================================================
``cancel_windows``     Frames of one and two windows, three windows on each
                       engine, odd window counts and partial last windows, at 4
                       by 2 and 4 by 1 iterations
``cancel_profiles``    Frames with and without extra taps and of three codes back
                       to back, extra taps cleared and rewritten twice while a
                       frame that took them is in flight, writes to a valid
                       profile refused, extra taps at both ends of their range
``cancel_abort``       Abort of two cancelling frames in their second passes, and
                       of two more in later passes with a third filling
``cancel_early``       A cancelling frame that stops at a later pass while an
                       older frame iterates
``cancel_rails``       Inputs saturated at the rails at noise scale 255
``cancel_legacy``      The release 1.0 programming sequence, which never writes
                       the extra taps, from a random start state (seed 21)
``cancel_tap3``        Reduced build only: tap 3 set in ``ISI_TAPS_HI``, which
                       that build ignores, with nonzero extra taps
``cancel_throughput``  Full build only: the throughput case on the tau 0.5 set
                       ``ftn050_m3``, measured as in ``throughput``
=====================  ===========================================================

The testbench keeps a copy of the extra tap registers, zero after reset,
and gives the model the extra taps of the frame's ISI profile as the frame
is sent. It checks at admission that the profile has not been rewritten
since, so the model sees the snapshot that the block takes. A profile loaded
from a two-word ``.isi`` file over zero extra taps writes no extra tap
register, so every other top-level test follows the release 1.0 sequence.

Most cancellation frames use ``xtaps_m3`` and ``xtaps_m2``, tap sets made by
hand with large extra taps in I and Q. ``cancel_windows`` checks that its
codes give every window shape it names. ``cancel_legacy`` loads
``xtaps_m3``, builds its frames through the extra taps, and programs only
the taps, so the frames must decode as with zero extra taps.
``cancel_tap3`` sends every frame on two profiles that differ only in the tap
3 field, and checks that the model gives both the same result.
``tb-cancel-vl`` runs ``cancel_windows`` in Verilator. It shares the build
folder of ``tb-smoke-vl`` under a lock, so the two runs build once.

The frames of ``stops`` were chosen with ``dv/tests/cases/find_stops.py``,
which decodes the frame builder's frames with the model's command line. Each
build has its own seeds, named in ``dv/tb/tests.mk``, and the test fails if
the model no longer stops a frame where intended.

``random`` runs in the simulator on seeds 11, 12 and 13 (``tb-random-11`` and
so on) and on the reduced build with seed 11, in Verilator on the reduced
build (``tb-random-reduced-vl``), and in ``make coverage``. Each seed sends at
least 60 frames (``TB_RANDOM_FRAMES``) of the codes that fit the reduced build,
at five noise levels from clean to failing, with random ISI profiles, noise
scales and limits of 1 to 8 outer by 1 to 4 inner iterations. Between frames
it sends every kind of rejected frame, aborts at random points, sets FLUSH,
rewrites code and ISI profiles while frames that took a snapshot of them are
in flight, and stalls or holds both outputs. Every kind of step occurs at
least once a seed. The counters are read only when ``STATUS.IDLE`` is 1.
Besides the cycle limit, a watchdog ends the test with ``$fatal`` when no
output word moves for 200,000 cycles while frames are pending. To run another
seed, give it on the command line, for example
``make test-tb-random-42 TB_RANDOM_SEEDS=42`` or
``make test-tb-random-reduced-42 TB_RANDOM_RED_SEEDS=42``.

A descriptor accepted in the cycle in which an ``ABORT`` write completes may
be aborted or not, because :doc:`interface` does not say which. Every other
frame must follow the abort rule exactly.

A converged frame is also checked for a zero syndrome by the testbench's own
parity check over the profile. The top-level testbench binds every unit
checker (``dv/checkers``), so their assertions run in the top-level tests as
well.

Interference cancellation
-------------------------

Every a-priori value used in an equalizer pass must be the one held at the
pass start. ``srg_cancel_chk`` (``dv/checkers/srg_cancel_chk.sv``), bound
into ``srg_bcjr_ctl``, checks this rule in the top-level RTL tests and the
``eq-*`` tests. Its assertions are:

======================  ============================================================
Assertion               Fails when
======================  ============================================================
``a_read_unwritten``    An exchange read names a word that the pass has written
``a_read_not_writing``  An exchange read and write name the same word in one cycle
``a_reread_same``       A word read twice in a pass returns different data
``a_context_read``      A stream uses a context pair whose word the pass never read
``a_context_value``     A context pair differs from the pass-start value of its
                        symbol
======================  ============================================================

The checker keeps the data of every exchange read of the pass, which is the
pass-start word as long as ``a_read_unwritten`` holds. ``a_context_value``
compares each pair of ``m_context`` in a cycle in which the stream's tag is
valid with that data, and with zero for a symbol before the frame or on a
first pass. The comparison is made where the stream uses the pair, so it
also covers the hand-off registers and the boundary copy, which no exchange
read shows.

``cancel-*`` runs ``srg_cancel`` alone and compares ``m_sample``,
``m_prior`` and ``m_tag`` exactly ``SRG_CANCEL_LAT`` cycles after each step
with the model's ``srg_cancel``. It also compares the internal wire
``sample_limited`` with the limit rule of :doc:`algorithm`, computed in the
testbench from the model's soft values, and checks those soft values against
``round(16 tanh(a/4))``. The taps bus carries random values except at
``table_start``, the unit is drained before each tap load, and the first
step follows the load by one to three cycles. The test
fails unless every LLR from -31 to 31, both limits of each component (met
exactly and passed) and both tap extremes of every field were reached. The
LLR value -32, which lies outside the a-priori range, is not driven.

The cover points of cancellation are:

================================  ==================================================
Cover point                       Case
================================  ==================================================
``cov_cancel_backward_boundary``  A backward step on the lowest word of window 1 or
                                  above, at an offset below ``L+4``, with a nonzero
                                  context, which comes from the hand-off
``cov_cancel_engine1_warmup``     A step of engine 1's forward warm-up with a
                                  nonzero context
``cov_cancel_engine_boundary``    A backward warm-up step of engine 0's last window
                                  with a nonzero context on a later pass, which
                                  comes from the boundary copy
``cov_cancel_sample_limited``     ``sample_limited`` high in any stream
================================  ==================================================

They are bound into ``srg_bcjr_ctl`` and ``srg_cancel``, so ``make
coverage`` counts them in the equalizer and front end unit runs as well as
in the top-level runs.

Measurements
------------

The throughput test measures the throughput case of :doc:`interface`
(section Latency and throughput). Samples are offered every 3.2 cycles, and
the testbench times each equalizer and decoder pass from the loop's start
strobe to its done strobe, and each frame from its last accepted sample to
its status word. ``tb-throughput-n16384`` runs the same test on ``n16384``
with frames of its own, to check the line rate at the largest code. The
specification's 0.4 ``N`` pass limit applies to the throughput case only, but
the test checks it on both codes, so ``tb-throughput-n16384`` is listed in
``dv/known_issues.txt``.

==========================  =============================  =============================  ==============================
Figure                      ``t10240``                     ``t10240``, cancelling         ``n16384``
==========================  =============================  =============================  ==============================
Make target                 ``test-tb-throughput``         ``test-tb-cancel_throughput``  ``test-tb-throughput-n16384``
Tap set                     ``ftn070_m3``                  ``ftn050_m3``                  ``ftn070_m3``
Frames                      5                              4                              12
Input rate, whole run       one sample per 3.19992 cycles  one sample per 3.19990 cycles  one sample per 3.19998 cycles
Input rate, after the fill  one sample per 3.20000 cycles  one sample per 3.20000 cycles  one sample per 3.199997 cycles
Input stalled               1 cycle                        1 cycle                        22,079 cycles
Largest source backlog      0 samples                      0 samples                      1,725 samples
Decoder busy, after fill    60.2 %                         57.3 %                         96.1 %
Equalizer pass              3,111 cycles                   3,111 cycles                   4,839 cycles
Decoder pass, first         2,164 cycles                   2,164 cycles                   4,657 cycles
Decoder pass, middle        2,746 cycles                   2,746 cycles                   6,197 cycles
Decoder pass, final         3,651 cycles                   3,651 cycles                   8,251 cycles
Last sample to status word  27,200 cycles (2.66 N)         27,200 cycles (2.66 N)         57,949 cycles (3.54 N)
==========================  =============================  =============================  ==============================

Every run takes frames at 4 outer by 2 inner iterations with no early stop,
and the status word figure is the worst frame's. The figures after the fill
count from the last sample of the first third of the frames (frame 1 of 4 or
5, frame 4 of 12) to the last sample of the run. The decoder's busy share is the
share of those cycles in which a decoder pass runs. The source offers one
sample every 3.2 cycles on average and makes up a stall by offering a sample
every cycle until it is back on schedule. Its backlog is the number of samples
by which it fell behind that schedule.

At ``N = 16,384`` the input does not stall before frame 5 (the sixth). From then on it
stalls 5,520 cycles in every second frame, which puts the source up to 1,725
samples behind, and it catches up before the next stall. The rate after the
fill therefore meets one sample every 3.2 cycles only for a source that can
hold about 1,700 samples and then deliver them faster than the line rate. The
four decoder passes of a frame take 25,302 cycles together, against 26,214
cycles of input at the line rate.

``tb-start-state`` runs the early and throughput tests from an x start and
from random starts with seeds 2, 3 and 4. Every pass must take the same
number of cycles in every run, and every frame must leave with the same
result, which each run also checks against the model. The 58 passes of the
two tests give identical lengths in all four runs.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal``. Yosys takes
only immediate or one-expression clocked assertions, so each property is also
written as concurrent SVA in a bound checker that runs in simulation.

==========  ================================================  ========================
Proof       Property                                          Method
==========  ================================================  ========================
``modulo``  12-bit modulo compare equals the true compare     k-induction, depth 2
            under the spread bound, spread bound of the
            recursion for memory 1 and 2, the RTL's
            compare-and-select picks the true minimum
``flow``    Each admitted tag leaves once, in admission       k-induction, depth 3,
            order, slot and context ownership, wait bound     PDR for ingress alone,
            of the oldest frame, on the three units           covers to depth 12 to 72
            together and on each alone
``hazard``  No posterior word is read while a write to it is  1-induction in four
            owed, nor written when none is owed, for every    tasks, and a cover
            legal profile of a small size                     to depth 30
==========  ================================================  ========================

The flow proof runs ingress, loop and egress together at the reduced size,
with every code profile set to the smallest code (``N = 64``, 32 samples,
one profile entry). The equalizer and decoder are replaced by stand-ins whose
passes end after one or two cycles (the pass bound ``P = 2``) and which stay
busy for up to two cycles after an abort. Descriptors (profiles, outer and
inner limits), sample ``tvalid`` and ``tlast``, profile valid bits,
backpressure on both outputs, ``ENABLE``, ``FLUSH``, ``ABORT`` and reset are
free. The harness numbers the descriptors in their tags, so a status word
whose tag differs from the count of status words already sent shows any
reorder, loss or repeat, including rejected and aborted frames. The task
``joint`` proves this order and the ownership of every slot and context at
each hand-off and memory port, by k-induction with invariants that tie the
owners to the queue, context and slot states of the three units.
``joint_cover`` shows that rejected and aborted frames reach the status
output. ``joint_cover_long`` and ``joint_cover_late`` show the same for long
frames and for decoded frames of one and two outer passes, from a steady
source of frames of one length with no abort. They check only from the step
set by ``skip`` (36 and 56), because proving that no earlier step reaches
the output takes far longer.

The task ``progress`` bounds the wait of the oldest frame in flight. With no
abort or reset and both outputs ready, once ingress has filled or rejected
the frame and every older frame has left, its status word leaves within
``2 (2 P + 3) O + 29`` cycles, where ``O`` is its number of outer passes
(``OUTER + 1``). The loop binds the frame within 2 cycles. Each of its
``2 O`` pass phases takes at most ``2 P + 3`` cycles, ``P + 1`` while a pass
of the younger frame ends and ``P + 2`` for its own. After its last pass, the
copy of the younger frame can hold the copy engine for 10 cycles, and the
frame's own copy and output take 17 at this size. At ``P = 2`` the bound is
``14 O + 29``, from 43 to 141 cycles. The proof is a k-induction on the wait
plus a bound on the cycles the frame still needs, and it takes the
properties of ``joint`` as assumptions, which holds because its environment
only narrows that of ``joint``. The time the samples take is not part of the
bound.

The tasks ``egress_ind``, ``loop_ind`` (k-induction) and ``ingress`` (PDR)
prove each unit alone, with the rules of its neighbours as assumptions. They
add the properties that only one unit has, such as held output words,
rejection results and pass flags, and they do not prove the three units
together. ``make formal-flow`` runs the default tasks two at a time, the
longest first:

====================  =====================  =====
Task                  Method                 Time
====================  =====================  =====
``ingress``           PDR                    156 s
``joint_cover_late``  cover, steps 56 to 71  208 s
``joint``             k-induction, depth 3   21 s
``joint_cover``       cover, depth 12        14 s
``joint_cover_long``  cover, steps 36 to 47  23 s
``progress``          k-induction, depth 3   26 s
``egress_ind``        k-induction, depth 3   12 s
``loop_ind``          k-induction, depth 3   7 s
====================  =====================  =====

The times were taken on a shared machine under heavy load, where they vary
by up to a factor of two from run to run. The whole run took 3 minutes 58
seconds, and 6 minutes 27 seconds of processor time.

The checker ``srg_flow_order_chk``, bound in the top-level
testbench, holds the order, ownership and wait properties as concurrent SVA.
Its wait bound takes the longest pass seen so far for ``P`` and sizes the
copy and the output from each frame's header, and it is checked over the
stretches in which both outputs stay ready and no abort comes.

The hazard proof runs the scheduler and datapath of the reduced build under
free pass control: either context, first and final flags, 1 to 4
iterations, an abort in any cycle, and a new pass as soon as the decoder is
idle. A context takes a free profile when its first pass starts and keeps it
for its later passes. The profile passes every check of the profile table in
:doc:`interface` (Profile validity), with ``Z = 32``, up to 4 block columns,
3 layers and 7 entries. The message data is cut away: every RAM but the Q
buffer returns free data, and the group syndrome is free, so a stop can
follow any sweep. The harness watches one free word. A load beat or a read
of a sweep that writes back owes it a write, and the write pays it. Writes
still owed when a pass drains (groups cut short by a stop) or aborts are
dropped, and nothing is cleared when a pass starts. The checks are that the
word is never read, by a sweep or by the decision copy, while a write is
owed, and never written when none is owed. These cover the load, rebuild,
iterate and close sweeps, the wrap from the last layer to the first, and a
pass that starts right after a pass of either context. Reset is applied
only in the first cycle, so a reset in mid-pass is not covered.

Helper invariants in ``dv/formal/hazard/hazard_invariants.svh`` tie the owed
write to the scoreboard, the read stages, the Q-buffer slots, the groups on
their way to the write phase, the issue queue and the profile scan. Each of
the four tasks proves one group of them by 1-induction and assumes the
others held one cycle earlier, which is sound because every group is proved.
The ``cover`` task reaches a read held by the scoreboard, and the first
block of the second iteration held by a write of the first, at step 26.
``make formal-hazard`` runs the five tasks one after another, on one core
each, in 206 s. A cover of a stop and of the next pass reached only step 27
in 13 minutes of search, so the pass boundary rests on the induction alone.
``make formal-hazard-mutant`` runs the checks from reset on a copy of the
scheduler whose scoreboard stall is removed, a deliberate test bug, and
passes only when they fail. In simulation the same checks are
``a_no_read_owed`` and ``a_write_owed`` of ``srg_ldpc_post_chk``, which
``dv/checkers/srg_ldpc_chk.sv`` binds into the scheduler. With the stall
removed in a copy of the tree, ``a_no_read_owed`` fails in ``tb-smoke``.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the row's catching test there. The rows are deliberate test
bugs, drawn by ``dv/mutants/draw`` over the unit RTL, half in control logic.
The first draw gave 30 rows. A later draw (``--add 10 --since a9f27b0``) added
10 rows on the lines that are new or changed since release 1.0, so the
interference cancellation and the margin fixes have faults of their own. A
build error or a wall-clock time-out is not a kill. A row whose test passes
counts as equivalent only if ``dv/mutants/equiv`` holds an equivalence proof
of its faulted line.

Of the 40 rows, 37 are killed, 2 are proved equivalent (ties in a minimum
select) and 1 is waived with its reason in the table. All 10 rows of the
later draw are killed by the catching tests that ``dv/mutants/catching.txt``
names.

The runner takes as many jobs as the machine has cores. You can set
``MUTANT_JOBS`` to run fewer, and ``MUTANT_WALL`` to change the limit of one
build or test (300 s). With ``MUTANT_JOBS=3`` on a shared 8-core machine,
``make mutants`` took 500 s, of which about 65 s is the build and test of the
unchanged tree, which runs one step at a time before the rows.

Coverage
--------

``make coverage`` builds the unit and top-level testbenches in Verilator with
coverage, runs them, and reports line and branch figures of the unit RTL
against the 90% target, with every exclusion and its reason in
``dv/coverage/exclusions.txt``. It also counts the cover points of
``dv/coverage/srg_cover.sv``, and a point that no run reaches fails the
target unless ``dv/known_issues.txt`` lists it as ``cover:NAME`` with its
reason. CI runs ``make lint test elab mutants coverage formal``, so every
proof of the previous section runs there.

The measured files are ``rtl/srg_*.v`` and ``rtl/srg_*.vh``. The headers are
included because the slot index function in ``srg_slot_entry.vh`` is compiled
into every module that reads a slot or queue entry. A point counts as hit when
any instance of its module reached it in any run, so the four streams of
``srg_cancel`` share one figure. The frame flow scenario ``loop`` runs in the
Verilator coverage build as ``flow-vl-loop``, although its own test runs only
in the simulator. It is the only stimulus in which both contexts wait for the
same unit, which the loop's oldest-first pick needs.

The last run of ``make coverage`` on this tree gave the figures below.

==========================  ===============================================
Figure                      ``make coverage``
==========================  ===============================================
Lines                       1,858 of 1,858 (100.0 %)
Branches                    774 of 774 (100.0 %)
Excluded                    81 lines and 22 branch points, in 7 entries
Cover points                25 of 25 hit, none listed as known issues
Runs                        42 runs of 13 testbench builds, all passed
Wall time                   658 s with ``COV_JOBS=3 COV_TB_JOBS=1``
==========================  ===============================================

The specification's threshold is 90 % of lines and of branches. The wall
time was measured on a shared 8-core machine. The default
``COV_JOBS=5 COV_TB_JOBS=2`` takes up to six cores and was not timed. The
build of the top-level testbench (329 s on one core) is the longest step,
and every top-level run waits for it.

The exclusions fall into three kinds: constant functions that run only at
elaboration (``srg_bmu_pipe``, ``srg_llr``, ``srg_ram_1r1w``), the loop
bodies of the profile read pipeline in ``srg_ingress``, which exist only
when ``SRG_PROF_RD_LAT`` is above 1, and the default arm of the LDPC
scheduler's state decode.

Note that Verilator gives continuous assignments no line points, and only
the arms of their conditional operators become branch points. ``srg_eq``,
``srg_dec``, ``srg_acs_pick`` and ``srg_ram_1p`` hold only instances and
assignments, so they have no points at all, and the products and sums of
``srg_cancel`` count only through their conditional arms. The figures
therefore overstate what was exercised. The three context points of
cancellation (``cov_cancel_backward_boundary``,
``cov_cancel_engine1_warmup`` and ``cov_cancel_engine_boundary``) ask for a
nonzero context but not for nonzero extra taps. ``tb-main-vl``, whose taps
``ftn080_m3`` have no extra taps, reaches all three, so a hit does not by
itself show a cancelled sample at that step.

Accuracy
--------

``make accuracy`` compares the bit-exact model with the floating-point model
at FER 1e-2 on ``t10240`` and on the rate-1/2 code ``r05_8192``, both with
the taps ``ftn080_m3`` at 4 outer by 2 inner iterations, and writes
``dv/accuracy/results.rst``. Each model runs its own Eb/N0 points in
ascending order, each until it holds 100 frame errors, and stops after the
first point below FER 1e-2. The two points that bracket 1e-2 give the
crossing by interpolation of log FER, and the loss is the bit-exact crossing
minus the floating-point one. The specification's limit is 0.2 dB.

A loss passes only when the upper end of its 95 % bootstrap interval is at
or under 0.2 dB. When the measured loss is under the limit but the upper end
of the interval is over it, the loss is undecided, and when the measured
loss itself is over the limit, the loss is missed. A run that is cut short,
or that leaves a crossing unbracketed or a bracketing point with fewer than
100 frame errors, is undecided as well. The report gives each code one of
these three words, and both targets exit with an error unless every loss
passes. The release section of ``dv/accuracy/results.rst`` was written
before this rule and says "meets it" in place of a verdict. Both of its
losses pass the rule.

The last run gave the figures below, with the tables of every point in
``dv/accuracy/results.rst``. Every bracketing point of both codes holds at
least 100 frame errors.

============  =======================  ==================  ========  =========================
Code          Floating-point crossing  Bit-exact crossing  Loss      95 % interval of the loss
============  =======================  ==================  ========  =========================
``t10240``    3.286 dB                 3.330 dB            0.045 dB  0.031 to 0.058 dB
``r05_8192``  2.826 dB                 2.913 dB            0.087 dB  0.043 to 0.151 dB
============  =======================  ==================  ========  =========================

The floating-point FER of ``r05_8192`` stays near 1e-2 from 2.70 to 2.80 dB
(1.17e-2, 1.02e-2 and 1.12e-2, each from 100 errors), and the interval of
every one of those points holds 1e-2. Its crossing can therefore lie
anywhere from about 2.70 to 2.86 dB, and the loss from about 0.02 to 0.25
dB, which is wider than the bootstrap interval above, since that interval
counts only the two bracketing points.

``make accuracy-cancel`` runs the same comparison with interference
cancellation on the tap set ``ftn050_m3`` (tau 0.5, whose extra taps hold
1.9 % of the response energy), with ``t10240`` and the rate-1/2 code
``r05_8192``. The channel of both models holds every tap of the set, and
both cancel the extra taps, the floating-point model with soft symbols
``tanh(A/2)``. The bit-exact model also decodes the same frames with the
extra taps left out (``--no-extra``), which gives the gain of cancellation,
and on ``r05_8192`` the floating-point model does the same. Each code
writes its own section of ``dv/accuracy/results.rst`` and leaves the other
sections as they are. Every bracketing point of every model holds at least
100 frame errors.

============  ===============================  =======  ===============================
Code          Loss (95 % interval)             Verdict  Bit-exact gain of cancellation
                                                        (95 % interval)
============  ===============================  =======  ===============================
``t10240``    -0.033 dB (-0.050 to -0.019 dB)  pass     0.089 dB (0.070 to 0.103 dB)
``r05_8192``  0.078 dB (0.040 to 0.115 dB)     pass     0.127 dB (-0.027 to 0.172 dB)
============  ===============================  =======  ===============================

An earlier run measured ``r05_2048`` in place of ``r05_8192``. Its bit-exact
points around FER 1e-2 were too close in FER to settle the loss (-0.008 dB,
95 % interval -0.242 to 0.206 dB), so ``r05_8192`` replaced it. The rerun of
``t10240`` gave the tables of that earlier run again, point for point, in
about 60 minutes on four jobs after half an hour on two. On
``r05_8192`` the run decoded 97,140 frames in about 85 minutes on four jobs,
at 4 to 9 s for a batch of 30 frames on a shared machine.

On ``r05_8192`` the bit-exact model without extra taps has almost the same
FER at 3.90 and 4.00 dB (1.15e-2 and 1.01e-2). Its crossing, from the points
at 4.00 and 4.10 dB, therefore has a long lower tail (3.853 to 4.039 dB),
and the interval of the bit-exact gain of cancellation reaches below zero.
The floating-point model gains 0.089 dB (0.051 to 0.132 dB) on the same
frames. More frame errors at 3.90 to 4.10 dB in the bit-exact model without
extra taps would narrow the bit-exact gain.

On ``t10240`` the bit-exact model with cancellation crosses FER 1e-2
slightly before the floating-point model with cancellation, and the
interval of the loss does not hold zero. The two models do not see the same channel: the bit-exact
model gets the 8-bit taps and the builder's noise scale, the floating-point
model the unquantized taps and the exact variance, and Eb/N0 counts at each
model's own taps. The run does not show which of these gives the bit-exact
model its small lead.

It does not run in CI. ``ACCURACY_CODES`` picks the codes and
``ACCURACY_POINTS_CODE`` their points. Batch results are kept in
``build/accuracy/batches`` under a hash of the model sources, so a stopped
run resumes where it stopped. ``ACCURACY_MINUTES`` stops a run after that
many minutes and writes the results it reached, and ``ACCURACY_MINUTES=0``
only writes them from the kept batches. ``CANCEL_CODES``, ``CANCEL_ISI`` and
``CANCEL_POINTS_CODE`` do the same for ``make accuracy-cancel``, which runs
one code after the other and writes each into a section of its own
(``cancellation CODE``), so you can rerun one code and keep the others.
``ACCURACY_MINUTES`` then applies to each code in turn. The two targets
share the batch folder, so run one at a time.
