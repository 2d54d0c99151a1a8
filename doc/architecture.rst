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
                    a-priori codes, writes extrinsic codes. The 8PSK schedule
                    is ``srg_bcjr_psk8``, and the request and arrival delay
                    lines of both are ``srg_delay``.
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
layout. Bit ``s`` of ``slot_psk8_flat`` is the ``MODULATION`` of slot
``s``'s ISI profile snapshot (1 for 8PSK), copied at acceptance and reset to
QPSK, and ``srg_top`` drives ``eq_psk8`` of ``srg_eq`` with the bit of
``eq_slot``.

``in_admit`` and ``ev_admit`` pulse in the cycle of the descriptor
handshake. A rejection for an invalid profile follows one or more cycles
later, and a short or long rejection in the cycle after the sample that
decides it, or up to two cycles later while the frame's estimate is owed
(Tap estimation). Rejections are sent one a cycle. ``copy_busy`` is high from the
cycle after acceptance to the end of the snapshot copy, and ``copy_code_sel``
names the profile being copied. In the acceptance cycle ``srg_regs`` holds
every write that clears a code bit of ``PROF_VALID`` because ``ev_admit`` is
high, whatever profile the descriptor names, so no descriptor field reaches
``s_apb_pready``.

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

Extrinsic LLRs in 8PSK
----------------------

Each ``srg_llr`` takes the backward stream of its engine. In QPSK a step is
one cycle, and its codes leave 5 cycles after it is sampled (4 in the
reduced build). In 8PSK ``psk8`` is high for the whole pass and a step is
two cycles with ``s_valid`` high in both, ``s_half`` low in the first and
high in the second. The first cycle carries the newest symbols 0 to 3 and
the second their half-turns 4 to 7, at branch position 4 s + j, so the same
four minimum trees serve both modes. The unit half-turns both state metric
vectors in the second cycle, because position 4 s + j then leaves state
s ^ ``SRG_PSK8_HALF_TURN``.

The pair minima of the first cycle, (0, 1), (2, 3), (0, 3) and (1, 2), are
held in a register and combined with those of the second, which gives each
bit the best of four symbols on each side with one compare. That combine
takes a stage of its own, so an 8PSK step leaves one cycle later than a
QPSK step:

=================  ========  ===========  ==============================================
Mode               Cycles    ``m_valid``  Word, offset and a-priori codes taken from
                   a step    (full,
                             reduced)
=================  ========  ===========  ==============================================
QPSK               1         5, 4         the step's cycle
8PSK               2         6, 5         the second cycle
=================  ========  ===========  ==============================================

The latency counts from the cycle in which the step's last cycle is sampled.
Steps must not overlap, so the first cycle of a step may follow the second
cycle of the one before it immediately, and an idle cycle may fall between
any two cycles. ``m_ext`` holds three codes, bits 3n, 3n+1 and 3n+2 from the
low end. In QPSK the third code is always 0. ``s_prior`` holds the a-priori
codes in the same order, and the third is ignored in QPSK. In the reduced
build the positions of states 8 to 15 are parked at the largest sum in
8PSK, because the 8PSK trellis has only 8 states there.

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
``srg_bcjr_psk8`` holds ``FIRST`` in both cycles of a step, so ``srg_eq``
clears that bit in the backward streams' tags when ``HALF`` is set, between
``srg_bmu`` and ``srg_acs_bwd``. A QPSK tag never has ``HALF`` set.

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

8PSK stream schedule
--------------------

When ``eq_psk8`` is high at ``eq_start``, ``srg_bcjr_ctl`` hands the pass to
``srg_bcjr_psk8`` and selects its outputs. QPSK passes take the schedule
above unchanged, cycle for cycle.

The mode of a pass is held in one register of ``srg_eq`` (``psk8_reg``),
which drives both schedules and every unit of the equalizer. It loads
``eq_psk8`` in every cycle in which both schedules are idle, before the first
pass too, so ``srg_loop`` resets ``eq_slot`` to slot 0 to keep the mode known
from reset. ``srg_loop`` changes ``eq_slot`` in the cycle of ``eq_start``, so
``eq_psk8`` is valid only from that cycle. The start is therefore routed by
``eq_psk8`` itself (the ``start_psk8`` input of ``srg_bcjr_ctl``), and the
register holds the same value from the first busy cycle until ``eq_done`` or
``eq_abort``, whatever ``eq_psk8`` does meanwhile. In the start cycle the
register still holds the previous mode, so ``table_start`` is taken from either
schedule. No other output of a schedule is active in that cycle.

An abort also resets ``srg_cancel``, ``srg_bmu``, the recursions and
``srg_llr`` for one cycle (``unit_rst_n``), which drops the steps still in
their pipelines. A pass of the other mode may start in the next cycle, and
the units must not see the mode change with a step inside them. The steps
that are dropped belong to the aborted pass, whose results are discarded.

An abort can come in cycle 0 of an 8PSK step at any unit, and that step then
ends without its cycle 1. Only its valid bits are reset. The registers that
it loaded in cycle 0 (``sample8_reg`` of ``srg_cancel``, the held sample and
correlations of ``srg_bmu_pipe``, the partial metrics of the recursions and
the held minima of ``srg_llr``) are loaded again by cycle 0 of every later
step before they are read, so nothing of the cut step reaches the next pass.
The step checkers therefore accept a cycle 0 without its cycle 1 exactly
when the unit reset (``eq_abort`` at the schedule) is asserted in that cycle 0.

An 8PSK frame of ``N`` coded bits has ``S = ((N + 2) * 43691) >> 17``
symbols, computed from ``NB * ZDIV`` two cycles after the start. The windows,
their split between the engines, the warm-ups and the banks follow the QPSK
rules in symbols. Every step takes two cycles, so a phase has 288 cycles in
nine slots of 32, slot 0 for the warm-ups and slots 1 to 8 for the eight
groups of 16 symbols of a window. Group ``g`` holds symbols ``16g`` to
``16g+15``, which is slot word ``g``. Its codes lie in exchange words
``floor(3g/2)`` and ``floor(3g/2)+1``, from position 0 of the pair when
``g`` is even and from position 16 when it is odd.

Each stream holds the two exchange words of its group and the top ``3(L+4)``
codes of the word below them. A forward stream keeps the upper word of an
even group as the lower word of the next one, and a backward stream keeps the
lower word of an odd group as the upper word of the next one, so every word
is read once a window. A word at or beyond ``NB * ZDIV`` is never read, and
its codes read as 15 (``LAMBDA_D`` index 15, sign 0), which covers the pad
positions ``N`` and ``N+1``. On a first pass no exchange word is read and
every other code is zero. Steps at or beyond symbol ``S`` are not valid. The
warm-up of the window before a short last window therefore starts from equal
metrics at the frame end.

Stream ``k`` fetches in cycles ``4k+1`` to ``4k+3`` of a slot: the word
below the pair, then the lower word, then the upper word with the slot word.
It steps through the group from cycle ``4k+7`` of the slot, with
``SRG_SLOT_RD_LAT = SRG_XC_RD_LAT = 2``, so the upper word and the slot word
arrive in the cycle before its first step and are not staged.

The fields of the step tag mean in 8PSK:

=======================  ====================================================
Field                    Contents
=======================  ====================================================
``VALID``                Symbol ``n`` lies in the stream's run and below ``S``
``WINDOW``               Step of a window, not of a warm-up
``FIRST``                First step of a backward run, set even when the step
                         is not valid, so the recursion restarts from equal
                         metrics
``BANK``                 Alpha bank of the window, as in QPSK
``OFFSET``, ``HIGH``     ``n & 15`` and ``(n >> 4) & 7``, so the address is
                         ``n mod 128``
``WORD``                 ``n >> 4``
``PRIOR``                Codes of bits ``3n`` (low) and ``3n+1``
``HALF``                 0 in the first cycle of the step, 1 in the second
``PRIOR2``               Code of bit ``3n+2``
=======================  ====================================================

Every field holds its value for both cycles of a step, ``HALF`` excepted.
``m_prior`` carries the ``PRIOR`` field. The 8PSK cancellation context
leaves on ``m_context8``, five symbols of three codes a stream, code ``i``
of symbol ``n-L-j`` at code position ``3j+i`` (``j`` from 0 to 4). Symbols
before the frame read as zero. ``m_context`` is zero in 8PSK.

``srg_llr`` returns the ``WORD`` and ``OFFSET`` of each window step once,
after the step's second cycle, with three codes on ``llr_ext`` (code ``i``
for bit ``3n+i``). Codes must come back in descending symbol order within a
window, as the backward stream steps. A word is written when the symbol that
holds its position 0 is in, which is also the last symbol to arrive for that
word. A symbol at position 30 or 31 completes the word above and starts its
own. A word at or beyond ``NB * ZDIV`` is never written. When both engines
complete a word in the same cycle, engine 1 writes one cycle later.

Engine 0's last backward warm-up reads engine 1's first 16 symbols from a
copy of 48 codes, taken when engine 1's forward stream loads its first
group, so engine 1's write-back cannot reach it. Codes of a pad word are
copied as 15. The backward stream of a window takes the ``3(L+4)`` codes
below the window's lowest group from a hand-off entry, written by the
forward stream of the same engine when it loads the window's first group.

Registers of both schedules
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only one schedule runs at a time, so the registers that both need are held
once in ``srg_bcjr_ctl``. ``srg_bcjr_psk8`` gives their loads and reads
them back. Each load is asked by the running schedule only. The read
requests of the pass's schedule are selected before the request stages.

===========================================  =========  =======
Register                                     Full size  Reduced
===========================================  =========  =======
Slot word of each stream (``word_reg``)      4 x 256    4 x 256
A-priori word of each stream, the lower      4 x 160    4 x 160
word of its pair in 8PSK (``prior_reg``)
Gather word of each engine (``gather_reg``)  2 x 160    2 x 160
Pending flag and word address of each        2 x 10     2 x 7
engine
Boundary copy (``copy_reg``), 32 codes in    240        240
QPSK and 48 in 8PSK
Hand-off entries (``handoff_reg``), L+4      4 x 105    4 x 90
pairs in QPSK and 3(L+4) codes in 8PSK
Frame words, first-pass flag and written     23         23
count
Read request stages (``u_sym_delay`` and     2 x 10     2 x 7
``u_xe_delay``)
===========================================  =========  =======

These registers were held twice before, 2,487 flip-flops more at the full
size and 2,435 at the reduced size, counted from the RTL. ``make synth
TOP=srg_bcjr_ctl`` of the unit alone, with both modes live, gives 5,734
flip-flops and 3,687.1 um2, against 8,202 flip-flops and 4,767.3 um2 before
the registers were shared. The reduced build was not synthesized.

The 8PSK schedule keeps the data of each completed word in its own
``pending_data_reg`` (2 x 160). Its gather goes on with the next symbol
while a word waits, and a symbol that straddles two words puts codes in both,
so the written word differs from the gather word. QPSK writes the gather
word in the cycle after its last pair and has no such register. The arrival
delay lines stay apart too, because they carry different fields (5 bits in
8PSK, the group information in QPSK). The pass state stays apart as well,
because each schedule counts in its own units (symbols and 288-cycle windows
in 8PSK, groups and 256-cycle windows in QPSK). Counted from the RTL at full
size, that is the state (2 flip-flops in each schedule), the window phase
(8 in each), the cycle count (9 in 8PSK, 8 in QPSK) and the information word
of each stream (4 x 22 and 4 x 22 staged in 8PSK, 4 x 16 in QPSK). The
registers below have no counterpart in the other schedule and are not shared
either.

===============================  ==========================  ============
Register                         Schedule                    Full size
===============================  ==========================  ============
``high_reg`` of each stream      8PSK                        4 x 160
``stage_low_reg``                8PSK                        4 x 160
``lower_reg``, ``stage_lower``   8PSK                        4 x 105,
                                                             3 x 105
``history_reg``, ``lower_reg``,  QPSK                        2 x 70,
``context_reg``                                              2 x 70, 2 x 40
===============================  ==========================  ============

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
checks off the counter adders. ``ev_stat_*`` already leaves a register in
``srg_egress``, so a status word event reaches the counters two cycles after
its transfer, a cycle later than a descriptor event. ``ev_admit`` also holds
back a code profile clear in its own cycle, without the register.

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


8PSK
----

An 8PSK frame runs on the QPSK arrays. At the full size the 8PSK trellis has
the 64 states of the QPSK trellis and 512 branches a step, which the arrays
take in two cycles of 256 branches. The reduced build carries the 8PSK mode
with 8 states and 32 branches a cycle on its 16-state arrays. A QPSK frame
keeps its one-cycle step, its branch layout and its pass length, and its
values are bit-exact with those of release 1.3.
The computation is defined in :doc:`algorithm` (8PSK).

Units
~~~~~

==================  ============================================================
Unit                Change for 8PSK
==================  ============================================================
``srg_regs``        Keeps ``MODULATION`` in bit 8 of each ``ISI_EST`` word,
                    under the valid-bit rule of the other profile fields.
``srg_ingress``     Copies ``MODULATION`` into the slot snapshot with the taps.
                    Computes ``S`` of an 8PSK frame after acceptance with a
                    multiply by the constant 43,691 and a shift, in three
                    pipeline stages that end before the frame's fourth data
                    sample can arrive, counts the length checks against it,
                    and writes the partial last slot word at ``tlast``.
``srg_bmu``         Computes the rotated taps and the 8PSK energy table at the
                    pass start. Each pipeline forms the 8PSK correlation terms
                    with 9-bit tap inputs and the second cycle of a step with
                    the products negated and the ``b0`` and ``b1`` penalties
                    swapped.
``srg_acs_fwd``,    Two-cycle step with a partial register and a five-way
``srg_acs_bwd``     select in each state, and the predecessor or successor
                    routing of the 8PSK layout. The alpha window RAM is
                    written once a step.
``srg_llr``         Four symbol minimum trees of 64 inputs a cycle, the minima
                    of the first cycle held, three bit minima of four symbols
                    each, and three extrinsic codes a step.
``srg_bcjr_ctl``    Two cycles a step and a 288-cycle phase, three a-priori
                    codes a step from two exchange words, the gather of three
                    extrinsic codes a step, the boundary copy and hand-off
                    counted in symbols, and the short last window.
``srg_cancel``      Five cancelled taps (``L`` to ``L+4``), the 8PSK soft
                    symbol from three codes, and a context of five symbols.
==================  ============================================================

``srg_loop``, ``srg_egress``, ``srg_ileave``, the decoder units and
``srg_pilot`` do not change. The pilot preamble stays QPSK, so the estimator
serves both modulations.

Branch positions
~~~~~~~~~~~~~~~~

``srg_bmu`` gives each recursion 256 branch metrics a cycle at the full size
and 64 at the reduced size, at positions ``p``. In QPSK ``p`` is the branch
index. In 8PSK the first cycle of a step (``h = 0``) takes the branches whose
folded symbol is 0 to 3 and the second (``h = 1``) their half-turns, in
which every symbol is increased by 4. ``STATES`` is the QPSK state count
(64 or 16), ``s`` an 8PSK state, ``j`` 0 to 3, and
``H = SRG_PSK8_HALF_TURN`` (36 at the full size, 4 at the reduced size) the
XOR that turns a state by a half-turn.

==========  ===================  ===========================  ==============================
Stream      Position             Cycle 0 holds                Cycle 1 holds
==========  ===================  ===========================  ==============================
Forward     ``s + STATES * j``   The branch into ``s`` whose  Its half-turn: into ``s ^ H``,
                                 oldest symbol is ``j``       oldest symbol ``j + 4``
Backward    ``4 s + j``          The branch that leaves       Its half-turn: leaves
                                 ``s`` with newest symbol     ``s ^ H``, newest symbol
                                 ``j``                        ``j + 4``
==========  ===================  ===========================  ==============================

At the reduced size positions with ``s`` of 8 to 15 are unused. A branch
and its half-turn have the same energy class, so the energy input of a
position does not change between the two cycles and ``srg_bmu`` needs no
multiplexer between them. A position whose energy class differs between
QPSK and 8PSK has a mode multiplexer on its energy input. The recursions do
the routing. In cycle 1 forward state ``s`` takes its candidates from
positions ``(s ^ H) + STATES * j``, with predecessors ``u_1 + 8 (j + 4)``
where ``u_1`` is the older symbol of ``s`` (``j + 4`` at the reduced
size), and backward state ``s`` takes them from
positions ``4 (s ^ H) + j``. At the full size the cycle-0 forward position is
the 8PSK branch index, and both recursions see the same set of positions for
a state in QPSK and in 8PSK cycle 0, so only the predecessor or successor
wiring depends on the mode.

Two-cycle step
~~~~~~~~~~~~~~

A step's sample and a-priori codes stay in the branch-metric pipeline for
both cycles. The second cycle uses the correlation products of the first
negated before the shift, the penalties of ``b0`` and ``b1`` computed with
the a-priori LLR negated, and the same energy entries. The sample is never
negated, because -128 has no 8-bit negation. The sample stays for two
cycles, so the multipliers of the correlation terms have time for both
rotations of each tap.

In cycle 0 each state selects the best of its four candidates with the
six-compare select of QPSK and writes it to a 12-bit partial register. In
cycle 1 it selects among its four new candidates and the partial, comparing
every pair by the sign of the 12-bit difference (ten compares, one level),
with a one-hot pick. On a tie the lowest candidate index wins, and the
partial counts as the lowest index. The state metric registers change only
at the end of cycle 1. The five candidates lie within ``3 x 511`` of each
other, so the modulo compare holds (:doc:`algorithm`, 8PSK, State metric
width), and ``make formal-modulo`` must cover the 8PSK mode and the
five-way select.

The predecessor wiring gains a mode multiplexer inside the recursion loop.
Its selects are decoded from ``psk8`` and the half flag of the step and
registered beside the half flag, so the mode input drives three registers
and no path of the loop. ``psk8`` must therefore be steady from the cycle
that brings a step's valid into the recursion, one cycle before the step is
taken. Synthesized alone with the port budgets of the chip, both recursions
then meet 320 MHz (``make synth-acs``, README, Known issues). When the mode
input drove the multiplexer directly, the backward recursion missed by
55.7 ps before repair.

``srg_llr`` takes the backward stream's branch metrics, whose cycle 0 holds
the newest symbols 0 to 3 (``Q > 0``) and cycle 1 the symbols 4 to 7. Its
four symbol trees each take the positions of one ``j`` (``p mod 4``), 64
at the full size and 8 at the reduced size, and are the halves of the QPSK
bit trees. The four minima of cycle 0 are held, and
at the end of cycle 1 each bit takes the minimum of four symbol minima on
each side. Bit ``b1`` separates the cycles exactly. The old state of
position ``4 s + j`` is ``s`` in both modes, but its new state is
``j + 8 (s mod 8)`` in 8PSK at the full size, so the beta input of a
position has a mode multiplexer. In cycle 1 the alpha and beta inputs of
each position are those of the half-turned states.

Stream schedule
~~~~~~~~~~~~~~~

A step takes two cycles, so a phase takes ``SRG_PSK8_PERIOD`` = 288 cycles
(16 warm-up and 128 window steps) in nine groups of 32 cycles, and a slot
word of 16 samples lasts a group. In each step a stream takes one sample and
the three a-priori codes of its symbol.

Codes stay in transmitted order, 32 a word, so a symbol can straddle two
exchange words. A window of 128 symbols is 384 codes, exactly 12 words, so
every window, the engine split and the short last window start on a word
boundary, and no word is shared by two windows. Within a window the forward
stream holds the word of its symbol's first code and the word above it, and
the backward stream the word of its symbol's last code and the word below
it. The two words hold the symbol's codes and, for the backward stream, the
codes of its cancellation context (symbols ``n-L`` to ``n-L-4``), except at
the lowest word of a window, where the hand-off entry stands in for the
word below. The forward stream takes its context from the codes it has
stepped through, as in QPSK. Each stream reads a
new word at most once in ten steps.

``srg_llr`` returns three extrinsic codes a step. The gather register of an
engine writes a word once all its 32 codes are in, and a step that straddles
two words completes one and starts the next. Only positions below ``N`` are
written, and the pad positions are never read, because ``srg_bcjr_ctl``
supplies the pad value of +31 itself. Windows are whole words, so a gather
never spans two windows.

The boundary copy at the engine split holds the 16 warm-up symbols of
engine 0's last window, 48 codes over two words, and the cancellation
hand-off holds ``L+4`` symbols, 21 codes at the full size and 18 at the
reduced size. Both are counted in symbols and may straddle words, at 5 bits
a code.

When the last window holds fewer than 16 symbols, the backward warm-up of
the window before it runs over the symbols from ``e`` to ``S-1`` only,
starting from equal metrics, and the boundary copy takes only symbols that
exist. The warm-up starts late, so the window's steps keep their cycles. No
slot word or exchange word beyond the frame is read. ``S mod 16`` is 0, 6 or
11 for every ``N`` the block takes, so the last slot word of an 8PSK frame
holds 16, 6 or 11 samples.

``srg_cancel`` cancels taps ``L`` to ``L+4`` with the frame's tap ``h_L``
and the extra taps. Its context carries the three codes of each of symbols
``n-L`` to ``n-L-4`` (75 bits). The codes map to soft levels as in QPSK, and
a constant table of 128 entries gives the magnitude of ``xsI`` from the
level of code ``3m``, the level of code ``3m+2`` and the sign of code
``3m+2``. The same table gives the magnitude of ``xsQ`` from code ``3m+1``
with the sign of code ``3m+2`` inverted. The table holds each magnitude
(0 to 21) as three radix-4 digits of -2 to 2, with weights 1, 4 and 16, and
the signs of codes ``3m`` and ``3m+1`` are applied by flipping the sign of
every digit.

===============  =====  =========================================================
Port             Bits   Use in 8PSK
===============  =====  =========================================================
``psk8``         1      Modulation of the pass, steady while a step is in the unit
``main_tap``     16     Tap ``h_L`` (I in the low byte), taken at ``table_start``
``s_context8``   75     Codes ``3i`` to ``3i+2`` of symbol ``n-L-i`` at code
                        positions ``3i`` to ``3i+2``, 5 bits a code
===============  =====  =========================================================

A step lasts two cycles. In the cycle that brings the first half of a step
(``SRG_EQ_TAG_HALF`` 0), the unit forms the digits of all ten soft values of
the context and registers them in ``digits8_reg``, and the sample goes to
``sample1_reg`` as in QPSK. In the next cycle each digit selects its tap
shifted by the digit's weight, so the five complex products take no
multiplier, and the 30 selected taps, the sample and the rounding term are
added before the shift and the limit into ``sample8_reg``. Both cycles work
from the first half's sample and context, so the second half's are not read.
The cancelled sample is ready with the first half's tag, ``SRG_CANCEL_LAT``
(2) cycles after it, and ``sample8_reg`` holds it for the second half. The
context input reaches only the table and ``digits8_reg``, and the sum starts
from registers. The 8PSK sum is not shared with the sum of QPSK.

``srg_cancel_step_chk`` checks that a first half is followed at once by its
second half, unless the unit reset is asserted with the first half, and that
``psk8`` holds while a step is in the unit. The
exchange hazard rule and its checkers stand, counted in symbols.

==================================  ==================  ===========  ===========
Register                            Contents in 8PSK    Full size    Reduced
==================================  ==================  ===========  ===========
``prior_reg`` (each stream)         Lower word of the   160 (160)    160 (160)
                                    pair
``high_reg`` (each stream, 8PSK     Upper word of the   160 (-)      160 (-)
schedule)                           pair
``copy_reg``                        48 codes            240 (160)    240 (160)
``gather_reg``                      32 codes            160 (160)    160 (160)
``handoff_reg``                     4 entries of L+4    4 x 105      4 x 90
                                    symbols             (4 x 70)     (4 x 60)
``lower_reg`` (each stream, 8PSK    L+4 symbols         105 (-)      90 (-)
schedule)
``history_reg``, ``lower_reg``      -                   - (70)       - (60)
(QPSK)
``context_reg`` (backward, QPSK)    -                   - (40)       - (40)
==================================  ==================  ===========  ===========

The widths are in bits for each instance, with the QPSK width in
parentheses. A register with both widths serves both modulations at the
larger width (8PSK stream schedule, Registers of both schedules). The 8PSK
stream picks its cancellation context from its two words and ``lower_reg``,
so it has no context register.

Budgets
~~~~~~~

A window takes 288 cycles. At ``N = 10,240`` an 8PSK frame has
``S = 3,414`` symbols and 27 windows, 14 of them on engine 0, so a pass
takes about ``15 x 288 + 90`` = 4,410 cycles, ``0.43 N``, against the
``0.45 N`` of the 8PSK throughput case (:doc:`interface`). The 8PSK source
offers one sample every 6.4 cycles, so a frame arrives every ``2.13 N``
cycles, and with three slots a frame must release its slot within about
``4.27 N`` of its last sample. When a newly filled frame takes the idle
equalizer while the older frame is in its decoder pass, the older frame
loses a turn. Its status then leaves after about eight equalizer passes, a
middle and a final decoder pass and egress, about
``8 x 4,410 + 2,900 + 3,651 + 512`` = 42,343 cycles (``4.14 N``), within
the ``4.25 N`` of the interface. ``test-tb-psk8_throughput`` must reach
that phase.

Giving engine 1 the extra window when ``W`` is odd and the last window is
partial would shorten the pass to about 4,330 cycles at ``N = 10,240``.
That option is not taken, so the split is ``W0 = ceil(W/2)`` in both
modulations.

Area
~~~~

No array over 4,096 bits is added, and the SRAM total stays at 1,439,424
bits (``make sram``). The alpha window RAM keeps 64 states of 12 bits a
symbol. The main new cost is in the recursions: a 12-bit partial register
and four comparators in each state of each of the four streams, 3,072
flip-flops and 1,024 comparators at the full size, and the mode multiplexers
of the predecessor and successor wiring. ``srg_bmu`` gains the rotated taps,
the 9-bit tap inputs of its multipliers and the energy multiplexers of the
positions whose class differs between the modes. ``srg_bcjr_ctl`` gains the
register bits of the table above. The README gives the full-size area before
and after the feature, by unit, from ``make synth``.

At the reduced size the 8PSK mode has trellis memory 1, 8 states and 32
branches a cycle, and cancels taps 2 to 6, so the layout, the equivalence
check and the gate-level runs cover the new logic.
