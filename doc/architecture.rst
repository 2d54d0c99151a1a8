Architecture
============

This chapter describes how the block is built: its units, the memories, and
the signals that pass between units. It is written for designers who change
the RTL. What is seen at the ports is in :doc:`interface`, and the
computation in :doc:`algorithm`.

Units
-----

.. code-block:: text

   s_axis_sym  --+                                         +--> m_axis_bits
   s_axis_desc --+--> srg_ingress -- slot RAMs ---+        |
    srg_pilot <-----> (3 slots, snapshots)        |    srg_egress --> m_axis_stat
    (tap estimate)          |                     v        ^
                            |   srg_eq: srg_bcjr_ctl, srg_bmu,
                            |           2 x (srg_acs_fwd, srg_acs_bwd, srg_llr)
                            |                     |        |
                            |   srg_dec: srg_ileave (2 exchange contexts)
                            |            srg_ldpc_sched, srg_ldpc_dp
                            v                              |
                        srg_loop (ownership, passes, stop, order)
   s_apb ------------> srg_regs (profiles, control, counters, interrupts)

``srg_top`` instantiates ``srg_regs``, ``srg_ingress``, ``srg_pilot``,
``srg_loop``, ``srg_egress`` and two group wrappers. ``srg_eq`` holds the equalizer units
and ``srg_dec`` holds the interleaver and the decoder units. The wrappers
contain wiring only.

==================  ============================================================
Unit                Job
==================  ============================================================
``srg_ingress``     Takes descriptors and samples into three slots, checks them,
                    copies the profile snapshots and owns the slot RAMs and
                    their port multiplexers.
``srg_pilot``       Correlates the pilot preamble of a frame and rounds the
                    tap estimate.
``srg_bmu``         Energy table shared by both engines and four branch-metric
                    pipelines (forward and backward of each engine).
``srg_acs_fwd``     Radix-4 forward recursion, one step a cycle (two in 8PSK),
                    modulo state metrics, ping-pong alpha window RAM.
``srg_acs_bwd``     Backward recursion with its warm-up and the window sequence,
                    one step a cycle (two in 8PSK).
``srg_llr``         Branch sums, per-bit minimum trees, extrinsic output, its
                    a-priori expanders and its coders.
``srg_bcjr_ctl``    Splits a frame between the engines, fetches samples and
                    a-priori codes, writes extrinsic codes.
``srg_ileave``      Two exchange contexts of codes and the interleaver
                    addressing.
``srg_ldpc_dp``     Posterior memory, cyclic shifter, check-node units, message,
                    Q buffer and decision memories.
``srg_ldpc_sched``  Sweeps of a decoder pass, hazard stalls, syndrome.
``srg_loop``        Binds frames to contexts, runs the passes, decides stop.
``srg_egress``      Copies decisions into the slot RAM, sends bits and status
                    in admission order, frees slots.
``srg_regs``        APB registers, resident profiles and their checks. The
                    estimation registers are in ``srg_regs_est``.
==================  ============================================================

Shared definitions (widths, fields, codes and register offsets) are in
``rtl/srg_defs.vh``. The reduced build defines ``SRG_REDUCED``.

Ownership
---------

A slot is taken when its descriptor is accepted and freed when its status
word is transferred. Slots are allocated and freed round robin, so admission
order is slot order. At every instant a slot in use belongs to exactly one
of:

* ``srg_ingress``, from acceptance until its last sample (``in_fill_valid``)
  or its rejection (``in_rej_valid``);
* ``srg_loop``, from ``in_fill_valid`` until ``lp_done_valid``;
* ``srg_egress``, from ``in_rej_valid`` or ``lp_done_valid`` until
  ``eg_release_valid``.

An abort moves every slot in use that is not committed to ``srg_egress``
with result 5. Each of the three units reacts to the ``ctrl_abort`` pulse
itself in the same cycle, and no hand-off pulse is sent for it.

Slot ids and the pointers of the three-entry frame queues are two bits wide.
Code 3 never occurs, but every read that such an id or pointer indexes takes
it as entry 2, so no read passes the end of an array. The function
``slot_entry`` in ``rtl/srg_slot_entry.vh`` applies the rule at every such
read in ``srg_ingress``, ``srg_loop``, ``srg_egress`` and ``srg_top``.

A loop context belongs to ``srg_loop`` from binding until ``lp_done_valid``,
then to ``srg_egress`` until ``eg_ctx_release_valid``. On an abort,
``srg_loop`` takes both contexts back at once and ``srg_egress`` drops any
copy it is making.

Hand-off signals
----------------

Every ``*_valid`` below is a one-cycle pulse, and the signals beside it are
valid in that cycle.

====================  =======  =======  =======================================
Signal                From     To       Meaning
====================  =======  =======  =======================================
``in_admit_*``        ingress  egress   Descriptor accepted into ``slot``
``in_fill_*``         ingress  loop     All samples of a good frame stored
``in_rej_*``          ingress  egress   Frame rejected with ``result`` (1 to 4)
``lp_done_*``         loop     egress   Frame ended, decisions in ``ctx``,
                                        status fields given
``eg_ctx_release_*``  egress   loop     Decisions copied, ``ctx`` free
``eg_release_*``      egress   ingress  Status transferred, ``slot`` free
``ev_admit``          ingress  regs     Count a descriptor
``ev_stat_*``         egress   regs     Count a status word with ``result``,
                                        ``converged`` and ``iters``
====================  =======  =======  =======================================

``slot_desc_flat``, ``slot_hdr_flat``, ``slot_taps_flat`` and
``slot_extra_flat`` carry the snapshot of each slot's descriptor, code
header, taps and extra taps. They are stable
while the slot is in use. Reserved descriptor bits read as zero, and
``slot_taps_flat`` carries only the taps of the build (tap ``k`` I in bits
``[16k+7:16k]`` and Q in ``[16k+15:16k+8]``). ``slot_extra_flat`` carries the four
extra taps in both builds, extra tap ``j`` (tap ``L+1+j``) in the same
layout.

``in_admit`` and ``ev_admit`` pulse in the cycle of the descriptor
handshake. A rejection for an invalid profile follows one or more cycles
later, and a short or long rejection in the cycle after the sample that
decides it, or up to two cycles later while the frame's estimate is owed
(Tap estimation). Rejections are sent one a cycle. ``copy_busy`` is high from the
cycle after acceptance to the end of the snapshot copy, and ``copy_code_sel``
names the profile being copied. In the acceptance cycle ``srg_regs`` holds
every write that clears a ``PROF_VALID`` bit because ``ev_admit`` is high, so
no descriptor field reaches ``s_apb_pready``.

In an abort cycle both ingress ready outputs are low and ingress sends no
fill or rejection. An ``lp_done`` registered just before the abort can still
appear, and egress ignores it. Descriptors also wait while three sample
frames are owed, or while 13 or more sample frames of aborted frames are
still to be dropped. Both happen only when slots are freed before their
samples arrive.

Tap estimation
--------------

``srg_ingress`` counts the preamble of the head frame when the frame's
snapshot has ``ESTIMATE`` set. Pilot samples go to ``srg_pilot`` and never to
the word assembly, so the slot RAM holds the ``S`` data samples as before and
the length checks count the data samples after the preamble. The snapshot of
each slot gains the 4-bit estimation control and the 32-bit pilot sequence,
copied at acceptance with the taps.

The preamble counter sits in ``srg_preamble``, a submodule of
``srg_ingress``. It counts the pilot samples of the head frame, marks the
first and the last, and returns to the start of a preamble at every
``tlast`` of the head frame and on an abort. A frame rejected at acceptance
has no preamble, because all of its samples are dropped before they reach the
counter. A ``tlast`` on a pilot sample ends the frame with result 3. On the
last pilot sample ``pilot_last`` is raised and the frame is rejected too.

The ``pilot_*`` outputs are driven in the cycle of the sample transfer,
straight from the sample port and the head slot's snapshot, and
``pilot_first`` and ``pilot_last`` are high only with ``pilot_valid``.

=================  =======  =======  ==========================================
Signal             From     To       Meaning
=================  =======  =======  ==========================================
``pilot_valid``    ingress  pilot    A pilot sample is transferred
``pilot_first``    ingress  pilot    It is sample 0 of its preamble
``pilot_last``     ingress  pilot    It is sample ``P-1`` of its preamble
``pilot_data``     ingress  pilot    The sample
``pilot_seq``      ingress  pilot    Pilot sequence of the head frame
``pilot_periods``  ingress  pilot    ``PERIODS`` of the head frame
``pilot_mode``     ingress  pilot    ``ESTIMATE`` of the head frame
``pilot_slot``     ingress  pilot    Slot of the head frame
``pilot_tag``      ingress  pilot    Tag of the head frame
``est_valid``      pilot    both     Estimate published, a one-cycle pulse
``est_slot``       pilot    ingress  Slot of the frame
``est_mode``       pilot    ingress  Mode of the frame
``est_taps``       pilot    both     Rounded taps 0 to ``L``, laid out as
                                     ``slot_taps_flat``
``est_extra``      pilot    both     Rounded taps ``L+1`` to ``L+4``, laid
                                     out as ``slot_extra_flat``
``est_sat``        pilot    regs     Limit flag for ``EST_INFO``
``est_tag``        pilot    regs     Tag for ``EST_INFO``
=================  =======  =======  ==========================================

The ``pilot_*`` snapshot signals are stable while a preamble runs, and the
``est_*`` signals are valid with ``est_valid``. "Both" means ingress and
regs.

``srg_pilot`` has two shared adders, which form ``yI + yQ`` and ``yI - yQ``
of the sample, and ``2 (L+5)`` accumulators of 17 bits. Each accumulator
adds one of the two sums or its negative, chosen by the pilot symbol ``k``
steps back, so the unit has no multiplier. The accumulators start from the
sample at ``pilot_first`` and take samples 8 to ``P-1``. In the cycle of
``pilot_last`` their final values, the last sample included, are copied into
an output stage together with the slot, mode and tag, so a preamble that
follows in the next cycle starts at once. The output stage rounds and limits
the taps and raises ``est_valid`` two cycles after ``pilot_last``. A
preamble cut short by ``tlast`` has no ``pilot_last`` and publishes nothing.
An abort clears the accumulators and the output stage, and reset does the
same. The estimate of a ``pilot_last`` in cycle ``t`` is dropped by an abort in
cycle ``t``, ``t+1`` or ``t+2`` and by a reset in cycle ``t`` or ``t+1``.
Ingress never transfers a sample in an abort cycle, so an abort in cycle
``t`` matters only to the unit on its own. When reset is asserted only in
cycle ``t+2``, ``est_valid`` may be high or low, because ``srg_regs`` and
``srg_ingress`` are reset at the same edge. ``srg_pilot`` keeps it low.

At ``est_valid`` ``srg_regs`` loads the estimate registers and increments
``EST_COUNT``, and ``srg_ingress`` writes the taps into the snapshot of
``est_slot`` in mode 2 or 3. The write lands in the existing tap registers
of the slot at the clock edge that ends the ``est_valid`` cycle, and mode 3
also writes the extra taps there. The write belongs to the frame, not to the
slot.

``srg_preamble`` marks an estimate as owed from the edge that ends the
``pilot_last`` cycle to the edge that ends the ``est_valid`` cycle, or until
an abort. While it is owed, ingress holds the fill and any rejection of that
slot, so the earliest hand-off of the frame is in the cycle after the write.
A slot is reused only after its status word leaves egress, so the write can
never reach a later frame. Without the hold a frame of 32 samples, or a
frame rejected at its first data sample, could leave ingress, be released,
and see its slot taken by the next descriptor before the write. Rejections
of other slots still go out, one a cycle. An ``est_valid`` with no
estimate owed writes nothing. An abort drops the owed write with the
estimate. Two estimates are never owed at once, because the next
``pilot_last`` comes at least 24 samples later.

Pass control
------------

``srg_loop`` starts an equalizer pass with a ``eq_start`` pulse and the slot,
context and first-pass flag, which it holds until ``eq_done``. The
equalizer reads the frame's parameters from ``eq_desc``, ``eq_hdr`` and
``eq_taps``. It pulses ``eq_done`` when every extrinsic LLR of the pass is
written. ``eq_busy`` is high from ``eq_start`` until the unit is idle again.
``eq_abort`` drops the pass, and the unit then returns to idle without
``eq_done``. ``eq_busy`` rises in the cycle after ``eq_start`` and falls in
the cycle after ``eq_done``, which follows the last extrinsic word write by
one cycle. A ``eq_start`` while busy is ignored. An abort in the cycle in
which ``eq_done`` would pulse wins. A pass start decided in the cycle before
an abort can appear in the abort cycle, and its abort pulse then follows one
cycle later. ``srg_loop`` starts a pass only while the unit's busy output is
low.

The equalizer keeps an energy table of 64 entries (16 at reduced size)
rather than 256, because a quarter turn of every symbol of a branch leaves
its energy unchanged. It computes one entry a cycle, so the table is ready
66 cycles after the pass starts.

A decoder pass works in the same way with ``dec_start``, ``dec_done``,
``dec_busy`` and ``dec_abort``. ``dec_first_pass`` selects the load sweep and
the fresh-context rule, ``dec_final_pass`` adds the close sweep, and
``dec_iters`` gives ``I - 1``. With ``dec_done`` the decoder reports:

=================  ============================================================
Signal             Meaning
=================  ============================================================
``dec_stop``       The frame has converged. The stopping decisions are in the
                   context's decision memory.
``dec_stop_prev``  The stopping iteration was the last one of the previous pass
                   (found by this pass's first iteration).
``dec_stop_iter``  The stopping iteration within its pass, 1 to 4 (``I`` when
                   ``dec_stop_prev`` is set).
``dec_unsat``      Unsatisfied checks of the last iteration, valid in a final
                   pass that did not stop.
=================  ============================================================

In a final pass that does not stop, the decisions of its last iteration are
in the decision memory at ``dec_done``. After a stop, only the information
bits of the decision memory are guaranteed to hold the stopping decisions.

The decoder checks the previous pass's last iteration during the rebuild
sweep, not during the first iteration. With one iteration a pass, the first
iteration overwrites the decision memory, so a check made there would report
the wrong decisions. A pass that finds such a stop ends after its rebuild.

The interleaver registers the per-pass values it derives from ``dec_hdr``
and ``eq_hdr``, so a header must be stable for one cycle before the decoder
side accesses a context, and an equalizer-side access in the cycle in which
``eq_hdr`` changes must be to word 0. The bound checker of ``srg_ileave``
asserts both.

The interleaver also registers every decoder read and write after the
address split, so a decoder access reaches the context RAMs one cycle after
the decoder's port, while an equalizer access reaches them in its own cycle.
The decoder's read latency stays at two cycles, and a decoder read still
sees every decoder write of an earlier cycle. A context must not be
accessed by the equalizer in the cycle after the decoder's last access to
it. The last extrinsic write of a pass comes at least two cycles before
``dec_done``, so a context handed over at ``dec_done`` meets this. A
``dec_abort`` drops the decoder write of its own cycle. The bound checker
asserts that no staged decoder access meets an equalizer access to the same
context.

``dec_busy`` is high from the cycle after ``dec_start`` through the cycle of
``dec_done``, and a ``dec_start`` while busy is ignored. After ``dec_abort``
the decoder is idle in the next cycle, and the aborted frame's context must
start again with ``dec_first_pass``. Egress must not read the decision memory
of the context being decoded, because the read port is shared.

Exchange codes
--------------

The exchange contexts hold codes (:doc:`algorithm`, Exchange codes) in
place of 6-bit LLRs, 5 bits a code in this release. A value is coded where
it is produced and expanded where it is used, so every register and memory
between the two ends holds codes. ``srg_xc_coder`` and ``srg_xc_expander``
make the conversions, each with the table of its direction as the parameter
``LEVELS``. A coder compares twice the magnitude of its value with the sum
of each pair of neighbouring table entries (15 comparisons), and an expander
selects one of the 16 table entries. Both modules are combinational, and no
pipeline stage was added for them on either side.

=====================  ============================  ============  ==========  =======
Place                  Conversion                    Table         Full size   Reduced
=====================  ============================  ============  ==========  =======
``srg_llr``            Extrinsic LLR to code         ``LAMBDA_E``  4           4
``srg_bmu_pipe``       A-priori code to LLR, for     ``LAMBDA_D``  8           8
                       the branch metrics
``srg_llr``            A-priori code to LLR, for     ``LAMBDA_D``  4           4
                       the extrinsic subtraction
``srg_cancel``         Context code to soft level    ``LAMBDA_D``  4 streams   4 streams
``srg_ldpc_dp`` lanes  Channel code to LLR           ``LAMBDA_E``  32          8
``srg_ldpc_dp`` lanes  Extrinsic LLR to code         ``LAMBDA_D``  32          8
=====================  ============================  ============  ==========  =======

On the equalizer side each ``srg_llr`` produces the two extrinsic LLRs of a
step in one cycle. Its coders ``u_code_i`` and ``u_code_q`` sit between the
saturation of the extrinsic values and the output register, so the exchange
writes and the pass length are as they were with 6-bit LLRs. The word
registers of ``srg_bcjr_ctl``, the boundary-word copy, the lower contexts, the
forward streams' context shift registers and the hand-off entries of
Interference cancellation hold codes. Their widths follow from the 10-bit
code pair of a symbol, against 12 bits for a pair of 6-bit LLRs.

==============================  ==================  ===========  ===========
Register of ``srg_bcjr_ctl``    Contents            Full size    Reduced
==============================  ==================  ===========  ===========
``prior_reg`` (each stream)     32 codes            160 (192)    160 (192)
``copy_reg``, ``gather_reg``    32 codes            160 (192)    160 (192)
``handoff_reg``                 4 entries of L+4    4 x 70       4 x 60
                                symbols             (4 x 84)     (4 x 72)
``history_reg`` (forward)       L+4 symbols         70 (84)      60 (72)
``lower_reg`` (backward)        L+4 symbols         70 (84)      60 (72)
``context_reg`` (backward)      4 symbols           40 (48)      40 (48)
==============================  ==================  ===========  ===========

The widths are in bits for each instance, with the width of release 1.2 in
parentheses. There is one ``prior_reg`` in each of the four streams, one
``history_reg`` in each forward stream, and one ``lower_reg`` and
``context_reg`` in each backward stream.

The a-priori pair of a step travels as two codes all the way to its points
of use, in the stream tags and in the pipelines of ``srg_cancel``,
``srg_bmu_pipe`` and the recursions. Each ``srg_bmu_pipe`` expands the pair
after its first stage register for the a-priori terms of its branch
metrics, and each ``srg_llr`` expands the pair again before the extrinsic
subtraction. Expanding twice takes 12 expanders where 8 would serve, and
keeps every pipeline register of the pair at code width.

Soft symbols do not pass through these expanders. A backward stream needs
the soft symbols of the ``L+1`` to ``L+4`` symbols below the one it steps,
and it steps those symbols only later. At symbol 255 of the full size, for
example, it needs symbols 248 to 251, which it steps 4 to 7 cycles later and
which exist only as codes in its word register, its lower context or a
hand-off entry. ``srg_cancel`` therefore maps each code of its context
straight to a soft level, in all four streams. The map has one entry for
each of the 16 indices, computed from ``LAMBDA_D`` at elaboration, and gives
``T(LAMBDA_D[q])`` for index ``q``, negated by the sign bit.

On the decoder side each lane of ``srg_ldpc_dp`` has one expander on the
exchange read data, which serves the load sweep, the rebuild sweep and the
channel LLR that the extrinsic output needs at a column's last use. Each
lane also has one coder on the saturated extrinsic LLR, so the write stage
of ``srg_ileave`` registers codes. Neither adds a register stage, so the
exchange read latency and the cycle of every exchange write are unchanged.
The write path itself grows: exchange read, expansion, extrinsic
subtraction, saturation and coding now sit between the RAM output and the
write data register of ``srg_ileave``. In full-size synthesis these ends
meet the clock before repair, since all 60 ends that miss there are mask
pins of the profile RAM (``make synth``).

``srg_ileave`` keeps each context in 4 sub-banks of 512 words at the full
size, and a sub-bank word holds 8 codes (40 bits with 5-bit codes). A
context therefore holds 16,384 codes, and the two contexts hold
2 x 16,384 x 5 = 163,840 bits. The RAM wrapper maps a sub-bank of 512 x 40
onto four ``fakeregfile_128x64`` macros, as it mapped the sub-bank of
512 x 48 with 6-bit LLRs, so the exchange macros do not shrink. The codes
save SRAM bits and the flip-flops of the registers listed above. The
addressing, the rotation of sub-blocks over the sub-banks and the one read
and one write a cycle of each sub-bank do not depend on the code width.

Every a-priori code that the equalizer uses in a pass must be the one held
when the pass started, in every window, at the engine boundary and in the
hand-off. A stage that you add to a coder or an expander for timing moves
the equalizer's exchange writes, or the use of the data it reads, by a
cycle, so check the read cycles of Interference cancellation against this
rule again. On the decoder side such a stage must keep the last extrinsic
write of a pass at least two cycles before ``dec_done`` (see Pass control).
The bound checkers of Interference cancellation assert the rule in every
simulation. ``srg_xcode_chk``, bound into ``srg_ileave`` at the write port
of every sub-bank, asserts that neither side writes a negative zero code (a
sign bit over index 0).

8PSK recursion step
-------------------

In 8PSK a recursion step takes two cycles, and the valid of the stream is
asserted in both. Cycle 0 folds over the symbols 0 to 3 (forward: the
oldest symbol, backward: the newest) and cycle 1 over their half-turns.
Each 8PSK state keeps the best of its four candidates of cycle 0 in a
12-bit partial register. In cycle 1 it selects among the partial and its
four new candidates, with every pair compared by the sign of the wrapped
difference, in one level of compares (``srg_acs_fold`` on the one-hot pick
of ``srg_acs_pick``). The partial wins ties, and otherwise the lowest
candidate index does. The state metric registers change only at the end of
cycle 1. The states above ``SRG_PSK8_STATES`` (8 to 15 in the reduced build)
hold their values in 8PSK. A QPSK step is one cycle, as before.

====================  =====  ==========================================
Signal                Unit   Meaning
====================  =====  ==========================================
``psk8``              both   Modulation of the frame, held for the pass
``s_half``            fwd    Cycle of the step (0 or 1), with ``s_valid``
``SRG_EQ_TAG_HALF``   bwd    Cycle of the step, in the early tag
``m_half``            bwd    Cycle of the step, with ``m_valid``
``m_prior``           bwd    Three a-priori codes of the step, the third
                             from ``SRG_EQ_TAG_PRIOR2_LSB``
====================  =====  ==========================================

Cycle 1 of a state ``s`` takes its branch metrics from the positions of
``s ^ SRG_PSK8_HALF_TURN`` and its sources with the folded symbol turned by
half (forward: ``u_1 + 8 (j + 4)``, backward: newest symbol ``j + 4``). The
recursion therefore has a three-way multiplexer on its sources (QPSK,
cycle 0, cycle 1). Its selects come from ``psk8`` and a register, so it adds
one AND-OR level to the loop. Rotating the metric registers in cycle 1
would remove that level but would change ``m_beta`` between the two cycles
of a step, which ``srg_llr`` reads in both, so the multiplexer is used.

The forward unit writes the alpha word of a step in its cycle 0, when the
registers still hold the metrics of the step before. The address and data
are therefore those of the QPSK step, and each step is written once.
``fwd_clear`` and the first-step tag clear the metrics as in QPSK. The
backward clear must come in a cycle-0 tag, so that it replaces the result
of cycle 1 of the window's first symbol.

Interference cancellation
-------------------------

Each of the four streams (engine 0 forward, engine 0 backward, engine 1
forward, engine 1 backward) cancels the extra taps in its own front end,
``srg_cancel``, which sits between ``srg_bcjr_ctl`` and ``srg_bmu``. The
streams keep one trellis step a cycle, and every stream is delayed by the
same ``SRG_CANCEL_LAT`` cycles, so their relative timing is as before.

``srg_bcjr_ctl`` gives each stream, beside its sample, a-priori pair and
tag, the context ``m_context``: the a-priori code pairs of symbols ``n-L-1``
to ``n-L-4``, pair ``j`` (symbol ``n-L-1-j``) in bits
``[2Wj+2W-1:2Wj]`` with ``W = SRG_XCODE_W``, I in the low ``W`` bits. Pairs
of symbols before the frame are zero, and on a first pass the whole context
is zero. ``srg_cancel`` maps the codes straight to soft symbols (see Exchange
codes), forms ``y'`` and passes it on with the pair and tag of the step.
It takes the extra taps of the pass from ``eq_extra`` at ``table_start``.
An internal wire ``sample_limited`` is high in a cycle in which either
component of a valid step was limited.

Every a-priori code in a context must be the one held at the pass start,
although the pass writes extrinsic codes over the words it reads. A stream
keeps, with the word of 16 samples and code pairs that it steps through, the
code pairs of the ``L+4`` symbols below that word (its lower context), and
picks the context of each step from the two. The lower context comes from:

==========================  ===================================================
Stream and word             Source of the lower context
==========================  ===================================================
Forward, frame's first      Zero
word
Forward, engine 1's         An extra exchange read of the word below, at the
warm-up word                pass start (the slot of engine 0's forward stream,
                            which never fetches in group 0)
Forward, any other word     The stream's own previous word
Backward, lowest word of    The hand-off entry of that window, zero for the
a window                    frame's first window
Backward, any other word,   An extra exchange read of the word below. That word
warm-up word included       lies in the window being stepped, or below the
                            warm-up word, and the pass has not yet written it
==========================  ===================================================

The hand-off carries the code pairs of the last ``L+4`` symbols below each
window from the forward stream of an engine to its backward stream, in two
entries an engine. The forward stream writes entry ``l mod 2`` for local window
``l`` at the last step of the word below that window, in phase ``l``. The
backward stream of window ``l`` copies the entry into its lower context in
phase ``l+1``, with the window's lowest word, 11 cycles before the forward
stream writes the same entry for window ``l+2``. Engine 1's forward warm-up
word is the last word below its first window, so the warm-up's last step
fills engine 1's entry 0. Engine 0's entry 0 is cleared at the pass start
and serves the frame's first window. Engine 0's last backward warm-up takes
its pairs from the boundary copy, and the copy is the whole word, so it also
covers the contexts of the warm-up steps.

Each phase has 144 cycles, numbered from 0, in nine groups of 16. Stream
``k`` takes step ``s`` (0 to 15) of the word it fetched in a group in cycle
``k+4+s`` of that group, so its last steps run into the next group. The
exchange reads of a group are:

=================================  ===============  ===============
Read                               ``xe_rd_en``     Data loaded
=================================  ===============  ===============
Word of stream ``k``               ``k+1``          ``k+3``
Lower context of stream 1          6                8
Lower context of stream 3          8                10
Lower context of engine 1's        1 (phase 0,      3
forward warm-up                    group 0 only)
=================================  ===============  ===============

The cycles are those of the group, and data is loaded at the end of the
cycle given. A lowest word takes its hand-off entry in the data cycle of its
lower context read, and no read is made. A backward stream uses its lower
context in cycles ``k+15-L`` to ``k+18`` of the group, after the previous
word's last use in cycle ``k+2``, so you can move its read to any free read
cycle whose data cycle lies from ``k+2`` to ``k+14-L``. A forward stream
keeps the last ``L+4`` code pairs it stepped through in a shift register, which
holds across the idle group 0 of every phase. ``m_context`` is taken from
registers in all four streams.

Two bound checkers in ``dv/checkers`` assert that no exchange read of the
equalizer returns a word that the pass has already written, and that every
context pair that a stream uses equals the pass-start codes of its symbol.

Registers and counters
----------------------

``srg_regs`` answers APB from registers. It decides a transfer in its setup
cycle or a wait state and raises ``PREADY`` in the next cycle, so the bus
inputs and the descriptor port reach no APB output in the same cycle. Writes
to control, interrupt and counter registers land in the completion cycle. A
``PROF_VALID`` write changes the valid bits at the edge that raises
``PREADY``, and when it clears a code bit ``srg_regs`` drops ``ctrl_enable``
for the completion cycle, so ingress accepts no descriptor then.

The four resident code profiles share one RAM of 1,024 entries, profile
``p`` at entries ``256 p`` to ``256 p + 255``, which the wrapper maps to
register-file macros. Its read port serves the ingress copy first, then the
profile checks, then APB. The copy has a fixed latency and never waits, so
the checks and APB reads wait while it runs. APB writes of entries use the
write port and never wait. A copy reads only a valid profile and the checks
and APB writes only an invalid one, so no read meets a write of the same
entry.

``ev_admit`` and ``ev_stat_*`` are registered before the counters and
interrupt bits, which keeps the egress status logic and the descriptor
checks off the counter adders. ``ev_admit`` also holds back a ``PROF_VALID``
clear in its own cycle, without the register.

Memory ports
------------

Every read port has a fixed latency from the cycle of ``rd_en`` to the cycle
in which the data is valid, given in ``srg_defs.vh``. A write takes effect
for reads issued in later cycles.

================  =======  =======  ========================================
Port              Owner    User     Organization
================  =======  =======  ========================================
``eq_sym_rd_*``   ingress  eq       Slot ``eq_slot``, 16 samples a word,
                                    sample ``i`` in bits ``[16i+15:16i]``
``eg_slot_wr_*``  ingress  egress   Slot ``eg_wr_slot``, 256 bits a word
``eg_slot_rd_*``  ingress  egress   Slot ``eg_rd_slot``, 256 bits a word
``snap_rd_*``     ingress  dec      Code entries of slot ``dec_slot``
``prof_rd_*``     regs     ingress  Resident code entries for the copy
``xe_*``          dec      eq       Context ``eq_ctx``, transmitted order,
                                    code ``r`` of word ``a`` is bit
                                    ``32a+r``, in bits ``[5r+4:5r]``
``eg_dm_rd_*``    dec      egress   Decision word ``b k + q`` holds bits
                                    ``b Z + q + k p`` in lane ``p``,
                                    ``k = Z / lanes``
================  =======  =======  ========================================

Ingress holds ``eg_slot_rd_data`` until the next egress read, and egress
relies on this. Slot RAM words hold 16 samples in ingress order. When a frame leaves the
loop, ``srg_egress`` copies its information bits at once from the decision
memory into the frame's own slot RAM in natural order, bit ``i`` at word
``i / 256``, bit ``i mod 256``, and releases the context. It streams them
later, in the frame's turn. The copy and the stream use different slots, so
the two egress ports select their slots separately.

Memories
--------

RAMs sit behind ``srg_ram_1p`` (one port) and ``srg_ram_1r1w`` (one read and
one write port). A wrapper maps an array of more than 4,096 bits onto ASAP7
fakeram and fakeregfile macros and keeps a smaller one in flip-flops. Each
wrapper has a simulation model.

The memories and their sizes at the full size are tabulated in the README.

