Design review
=============

The plan of the block had an independent review before design work, which
saw only the requirements and the plan. Concrete cases were worked through
the plan step by step, and only faults that a case could show were reported.
A second review of the same kind followed. Every finding below was fixed
in the plan and in this specification. The last column names the tests,
checkers and runs that check each fix, by make target where there is one.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - R1
     - The posterior memory is shared by both frames. A frame's next pass
       checked its previous last iteration against the posterior, which by
       then held the other frame's decisions, so it could stop with the
       other frame's bits under its own tag or miss a real stop.
     - high
     - Each context has its own decision memory (``N`` bits), written at
       each column's last use in a pass's last iteration and read by the
       next pass's first iteration and by the egress copy.
     - ``test-tb-early``, ``test-dec-alternate-sim``
   * - R2
     - A new frame's first iteration subtracted check messages left in its
       context by an earlier frame, or unknown values after reset.
     - high
     - A context is fresh when bound, and the first iteration of the first
       pass takes every old message as zero.
     - ``test-dec-reuse-sim`` (random initial state), ``test-tb-main``
   * - R3
     - Software rewrote a valid profile word by word, and a descriptor
       admitted halfway took a torn, unchecked profile (a layer of more
       than 32 blocks overruns the Q buffer).
     - high
     - Profile contents are writable only while the valid bit is clear,
       setting the bit runs the checks, and a descriptor naming an invalid
       profile is rejected.
     - ``test-tb-profiles``, ``test-regs-check``
   * - R4
     - An abort while a bits or status word was presented would have forced
       egress to withdraw or change it, or to send a tag twice.
     - medium
     - A frame is committed once egress raises ``tvalid`` for its first bits
       word or its status word, and an abort ends only frames that are not
       committed.
     - ``test-tb-abort``, ``test-flow-abort``, ``test-flow-abort-hold``
   * - R5
     - Status within ``4.8 N`` cannot hold at 8 outer by 4 inner iterations
       (about 63,000 cycles against 49,152 at ``N = 10,240``) nor for
       one-window frames.
     - high as written
     - The specification's latency target applies to the throughput case, and
       :doc:`interface` gives the bound for other settings.
     - ``test-tb-throughput``
   * - R6
     - One sample per slot RAM word needed 3.8 reads a cycle from one port,
       about 10,900 cycles a pass.
     - high
     - Sixteen samples a word and one register per equalizer stream.
     - ``test-eq-full-sim`` (prints the pass cycles), ``test-tb-throughput``
   * - R7
     - A 9-bit modulo compare fails for candidates that differ by 256 or
       more, and the first proof goal admitted such differences.
     - medium
     - The proof goal is the spread plus one branch-metric range below half
       the modulo range. State metrics are 12 bits, and the alpha RAM is
       budgeted at 12 bits.
     - ``make formal-modulo``, ``test-eq-full-sim`` (rails at scale 255),
       ``test-tb-rails``
   * - R8
     - A two-level modulo compare tree in the radix-4 ACS takes about
       3.1 ns of the 3.125 ns period before wiring.
     - medium
     - Six compares in parallel with a one-hot select.
     - ``make synth`` (ACS path at the slow corner)
   * - R9
     - Passes that each just meet ``0.4 N`` leave no room in the ``3.2 N``
       from last sample to slot release, so ingress stalls.
     - medium
     - The whole loop, with waits and egress, is budgeted and measured
       against ``3.2 N``.
     - ``test-tb-throughput``
   * - R10
     - The first iteration after the load sweep checked the channel
       decisions, so status and counters disagreed with the model on clean
       frames.
     - low
     - No check in the first iteration after a load.
     - ``test-dec-codeword-sim``, ``test-tb-main``
   * - R11
     - The column group of the sub-bank rotation was undefined. Read as the
       column itself, ``m = 2`` with ``Z = 256`` put both pieces of a decoder
       word in one sub-bank.
     - low
     - The column group is the interleaver column divided by ``Z / 32``.
     - ``test-ileave-shapes-sim``, ``test-ileave-shapes-reduced-sim``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - S1
     - Descriptors A, B and C hold all three slots while A's samples arrive.
       An abort frees the slots, and descriptors D and E take them. The
       samples of B and C then arrive and were stored as D and E, so every
       later frame was two descriptors out.
     - high
     - Descriptors and sample frames pair strictly in order, and the sample
       frames owed to aborted descriptors are dropped, each through its
       ``tlast``, before any sample is stored for a later descriptor.
     - ``test-tb-abort``, ``test-flow-abort``
   * - S2
     - The branch metric omitted the common ``|y|^2`` term, so with strong
       clean signals the most likely branches all reached the 9-bit limit
       and the LLRs of those symbols became zero.
     - high
     - Branch metrics are costs that include the common sample energy
       before the limit, and a-priori LLRs enter as penalties, so only
       unlikely branches reach the limit.
     - ``test-eq-full-sim`` (clean frame), ``test-tb-rails``
   * - S3
     - A profile that lists a block column twice in one layer passed the
       checks. The second read of the column either waited forever for the
       first write or read the old posterior, and one update was lost.
     - high
     - Validation refuses a column that repeats within a layer
       (``CHECK_ERR`` bit 11).
     - ``test-regs-check``, ``test-tb-profiles``
   * - S4
     - The branch metric summed correlation terms once but the full squared
       norm, so the wrong branch won on clean samples, and the noise scale
       entered the energy term twice.
     - high
     - :doc:`algorithm` defines the metric once as ``sigma |2y - S|^2 / 4096``
       through its expansion, with the rounding point of each term.
     - ``test-model``, ``test-eq-full-sim``, ``test-eq-reduced-sim``

Review of interference cancellation
-----------------------------------

Interference cancellation changed the equalizer's data flow, so its plan
had a review of the same kind before design work. The review saw the
requirements, the plan and the specification of the previous release, and
worked cases through the new section. Every finding below was fixed before
the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - C1
     - A hand-off of two entries, written by the forward stream and read
       in place by the backward stream. The forward stream of window 2
       captures symbols 377 to 383 into the entry that still holds symbols
       121 to 127, which the backward stream of window 1 needs 16 cycles
       later. From window 1 on, every later pass cancels with the wrong soft
       symbols.
     - high
     - Two entries an engine, and each backward stream copies its entry
       into its own lower-context register when it loads the lowest word of
       its window, 11 cycles before the forward stream writes that entry
       again (:doc:`architecture`, Interference cancellation).
     - ``test-tb-cancel_windows`` (three or more windows an engine, passes 2
       to 4), ``test-eq-full-sim``, the context checker of
       ``srg_cancel_chk``, cover point ``cov_cancel_backward_boundary``
   * - C2
     - A frame of two windows, one an engine, on its second pass. Engine 1's
       backward stream reaches symbols 134 to 128 and needs the a-priori
       values of symbols 121 to 127, which engine 0's backward stream has
       already overwritten.
     - high
     - Engine 1's forward warm-up reads those symbols at the pass start and
       fills engine 1's first hand-off entry.
     - ``test-tb-cancel_windows`` (two windows, odd window counts),
       ``test-eq-full-sim``, cover point ``cov_cancel_engine1_warmup``
   * - C3
     - Profile contents are not reset. Software written for release 1.0
       never writes the new registers, so after power-up it cancels with
       random extra taps from pass 2 on, and from unknown state the status
       is unknown.
     - high
     - The extra taps alone are reset to zero.
     - ``test-tb-cancel_legacy`` (random initial state), ``test-regs-sim``,
       ``make gls-known``
   * - C4
     - A buffer of cancelled samples, written by the forward stream, cannot
       feed the backward warm-up, which needs sample 271 at cycle 288 when
       the forward stream produces sample 256. Delaying every backward pass
       to wait for it lengthens the window period to 160 cycles.
     - medium
     - Every stream has its own cancellation front end.
     - ``test-tb-cancel_throughput`` (equalizer pass within 0.4 N with
       cancellation active)
   * - C5
     - Reduced build. Tap 3 sits in the tap 3 field of the existing
       registers, which the build ignores, and in the new registers, so a
       reused four-tap set can put it at the wrong delay.
     - low
     - The extra tap fields count from the trellis memory in both builds
       (extra tap ``j`` is tap ``L+1+j``), and the reduced build still
       ignores the old tap 3 field.
     - ``test-tb-cancel_tap3-reduced``

The budgets that the feature touches were recomputed, and none fails. A pass gains the two cycles of
the front end's pipeline, no array over 4,096 bits is added, and the
cancellation path is feed-forward.

Review of tap estimation
------------------------

Pilot-aided tap estimation had a review of the same kind before its RTL
was written, which saw the requirements, the plan and the released
specification. The review also recomputed and found sound the periodic
autocorrelation of the Frank sequence (32 at shift 0 and 0 elsewhere), the
exact integer taps that ``c_k / 16 M`` gives for ``M`` = 1 to 8 with the
8-symbol prefix, the 17-bit accumulators, the reduced build with ``L`` = 2,
abort and reset in mid-preamble, APB writes to the new fields and the SRAM
total.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - P1
     - Slots 0 to 2 held by frames A, B and C, with D's descriptor waiting.
       A (mode 2, ``M`` = 1, ``P`` = 24) ends with ``tlast`` on its first
       data sample and is rejected in the next cycle. Its status frees
       slot 0, D is accepted there and its taps are copied, and A's
       estimate, written a few cycles after its preamble, then overwrites
       D's taps. D decodes with A's channel and reports result 0. In a
       variant, ``tlast`` comes on A's last pilot and the next preamble
       clears the accumulators while A's estimate is still being rounded.
     - high
     - The write belongs to the frame. A frame leaves ingress, by its fill
       or by its rejection, only after its estimate is written or dropped,
       and a rejected or aborted frame drops it. The accumulators are
       copied into an output stage at the last pilot sample
       (:doc:`architecture`, Tap estimation).
     - ``test-tb-pilot_slots`` (``tlast`` on the first data sample, on the
       last pilot and inside the preamble, with D waiting and the next
       preamble back to back), ``test-flow-preamble``, the checker
       ``srg_est_chk``, the ``ingress`` and ``joint`` tasks of
       ``make formal``
   * - P2
     - The rate-1/2 accuracy point was not named. On ``r05_2048`` the
       bracketing points of release 1.1 gave a loss interval of -0.242 to
       +0.206 dB, so the run passed while its interval crossed the limit,
       and estimation adds tap noise of about 1.3 steps a frame at
       ``M`` = 8.
     - medium
     - The code ``r05_8192`` is used. A loss passes only when the upper end
       of its 95 % interval is at or under 0.2 dB, with more errors or
       wider-spaced points until it is decided.
     - ``make accuracy-estimate`` on ``t10240`` and ``r05_8192``, and
       ``make accuracy-cancel`` on ``r05_8192``, both with the rule applied
   * - P3
     - The budget added a copy of the estimated taps to every slot (384
       flip-flops at the full size), beside the snapshot that already holds
       taps 0 to 7.
     - low
     - The estimate is written straight into the existing snapshot, so a
       slot gains 36 bits (4 of control and 32 of pilot sequence).
     - ``make synth``, cells and area before and after the feature in the
       README

The budgets that the feature touches were recomputed, and none fails. The preamble adds ``3.2 P``
cycles of input time to a frame and no decoding work, and the estimator,
its output stage and the published registers are flip-flops, so the SRAM
total is unchanged.

Review of compressed exchange storage
-------------------------------------

Compressed exchange storage had a review of the same kind before its RTL
was written, which saw the requirements, the plan and the released
specification. It found five faults, none of them high, and each was fixed
in the plan and in this specification. The review also recomputed and found
sound that the reader of a context always knows the writer's table, because
the decoder reads only values that the equalizer wrote and the equalizer
only values that the decoder wrote. This holds in
every window, at the engine boundary, in the cancellation hand-off, on the
first pass, at an early stop, at an abort and for frames of one and two
windows.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - X1
     - With ``LAMBDA[1] = 2``, as in ``LAMBDA_D``, the value -1 lies halfway
       between 0 and 2 and rounds to index 0. Coded with its own sign it
       became a negative zero, which the new checker forbids, in nearly
       every frame. A model that kept the sign and RTL that forced +0 would
       have stored different words for equal values. ``LAMBDA_E`` has
       ``LAMBDA_E[1] = 1``, so -1 keeps its sign there.
     - medium
     - The sign bit is set only when the value is negative and the index is
       not zero (:doc:`algorithm`, Exchange codes), in the model as in the
       RTL.
     - The coder and expander unit tests ``test-xcode-*`` (every value
       from -31 to 31 through both tables, against the model, on both
       builds), and the bound checker ``srg_xcode_chk`` in the interleaver,
       decoder and top-level tests
   * - X2
     - In release 1.2, ``r05_8192`` with ``ftn080_m3`` lost 0.087 dB, with
       an upper end of 0.151 dB. A cost of compression near 0.05 dB takes the
       upper end past the specification's 0.2 dB, and the plan would have
       listed the miss and released the loss of a target that was met.
     - medium
     - The feature is released only when every accuracy row with a limit
       passes. If codes of a 3-bit index miss it with two pairs of tables,
       the index grows to 4 bits, and if those miss too, the exchange keeps
       its 6-bit values. The first of these fallbacks was taken. Short runs
       of the bit-exact model on ``r05_8192`` with ``ftn080_m3`` left both
       pairs of 3-bit tables too far behind 6-bit storage for the interval
       to fit under 0.2 dB, so the 3-bit index was dropped and the index has
       4 bits. The accuracy results record those short runs
       (``dv/accuracy/results.rst``, Choice of the exchange tables).
     - ``make accuracy``, ``make accuracy-cancel`` and
       ``make accuracy-estimate`` on ``t10240`` and ``r05_8192``, with the
       upper end of each interval, and the cost of compression against
       6-bit storage in the same model
   * - X3
     - With one outer pass, a value of 8 between the levels 7 and 9 of
       ``LAMBDA_E`` is stored as 7, so the load sweep starts from another
       posterior and the decisions and counts of the frame can change. The
       plan expected changes only in frames of several passes, which would
       have left the one-pass checksums and the stimuli picked under release
       1.2 in place.
     - low
     - Any frame may decode differently from release 1.2. Every checksum of
       the model is checked for whether the codes reach it, and every
       stimulus picked for a behaviour is picked again and checked to still
       show it.
     - ``test-model``, whose checksums of single equalizer passes do not
       pass through the codes and stand, and whose new checksums of whole
       frames with 6-bit storage equal those of release 1.2, ``test-picks``, which
       decodes every frame picked for a top-level test with the model, and
       ``test-tb-early``, ``test-tb-stops``, ``test-tb-abort`` and
       ``test-tb-cancel_early``, which fail unless their frames show the
       behaviour they were picked for
   * - X4
     - A backward stream at symbol 255 needs the soft symbols of symbols
       248 to 251, which it steps 4 to 7 cycles later and which exist until
       then only as codes. Eight expanders for the stepped symbols cannot
       supply them.
     - low
     - ``srg_cancel`` maps codes straight to soft levels in all four
       streams, and the expanders serve only the a-priori terms and the
       extrinsic subtraction (:doc:`architecture`, Exchange codes).
     - The cancellation top-level tests ``test-tb-cancel_*`` (one, two and
       three or more windows an engine, two or more cancelling passes) and
       ``test-tb-xcode_cancel`` (one window, two full windows, three and four
       windows an engine, every frame cancelling on passes 2 to 4), with
       nonzero extra taps on both builds and bit-exact with the model, and
       the context checker of ``srg_cancel_chk`` on codes
   * - X5
     - The plan's decoder section still checked the previous pass's last
       iteration in the next pass's first iteration. With one iteration a
       pass, that check reads decisions that the iteration's own last uses
       overwrite. The released specification already made the check in the
       rebuild sweep.
     - low
     - The plan was brought in line with the specification
       (:doc:`architecture`, Pass control) before the timing of the
       decoder's coders and expanders was designed.
     - ``test-dec-stops-sim`` and ``test-dec-reduced-stops-sim`` (every stop
       class, 1 to 4 iterations a pass) and ``test-tb-stops`` (with frames
       that stop with one iteration a pass, in pass 2 and in the last pass),
       run with the exchange codes and bit-exact with the model

The budgets that the feature touches were recomputed, and none fails. The passes of the throughput
case stay within ``0.4 N`` and the status within ``4.8 N``, because no
coder or expander adds a stage. With 5-bit codes the exchange contexts take
163,840 bits, and the SRAM total falls from 1,472,192 to 1,439,424 bits. The
exchange sub-banks keep their four macros each (:doc:`architecture`,
Exchange codes), so the saving is in bits and in flip-flops.

Review of the 8PSK reduced-state trellis
----------------------------------------

The 8PSK mode had a review of the same kind before its RTL was written,
which saw the requirements and the whole plan and worked cases through the
new section and the parts of the design that it touches. It found three
high and two low faults, and each was fixed in the plan and in this
specification. The review also recomputed and found sound that the
half-turn fold covers all 512 branches of a step, because ``x(u + 4)`` is
``-x(u)``, keeps the energy and flips only the two sign bits. It also
found sound the Gray labels and the separable soft symbol, the 64 energy
classes with four branch positions a cycle each, the 12-bit modulo metrics
(candidates differ by at most 1,533), the 288-cycle window and the pass of
about 4,410 cycles at ``N = 10,240``, the word-aligned windows and engine
split, the copy of 48 codes and the hand-off of 21, the pad bits outside
every written word, and the 3,072 bits of partial registers. It read the
``0.4 N`` pass limit of the requirements as that of the QPSK throughput
case, because no split of 27 windows brings an 8PSK pass at
``N = 10,240`` under 4,096 cycles. The tests and runs in the last column
are written with the 8PSK RTL, and each must pass before the feature is
released.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - E1
     - ``N = 4,640`` (``Z = 160``) gives ``S = 1,547`` and 13 windows, the
       last of 11 symbols. Engine 1's backward warm-up of window 11 runs
       over symbols 1,536 to 1,551 and reads stale samples and the previous
       frame's codes at positions 4,641 to 4,655, so the RTL cannot match
       the model. ``N = 416`` (``S = 139``) does the same in engine 0's
       warm-up and in the boundary copy. At ``N = 10,240``,
       ``S = 3,414 = 213 x 16 + 6``, and an intake that writes a slot word
       every 16 samples never writes the last 6.
     - high
     - The warm-up before a short last window runs over the symbols that
       remain, from equal metrics at the frame end (:doc:`algorithm`, 8PSK,
       Recursions), and the model does the same. The boundary copy takes
       only symbols that exist, and intake writes the partial last slot
       word at ``tlast``.
     - ``test-tb-psk8_shapes``: 8PSK frames at ``N = 416`` and
       ``N = 4,640``, and frames that leave 6 and 11 samples in the last
       slot word (the only partial counts that occur), bit-exact with the
       model on both builds
   * - E2
     - A frame every ``T = 2 N`` cycles (6 cycles a symbol). Frame C fills
       while the equalizer is idle and frame B is in its second decoder
       pass, so C takes the equalizer and B loses a turn. B's status then
       leaves about ``4.13 N`` after its last sample, past the ``2 T =
       4.0 N`` at which frame B+3 needs B's slot, and the input stalls
       about once in 80 frames.
     - high
     - The 8PSK throughput case has a source of one sample every 6.4
       cycles (``T`` about ``2.13 N``) and a status limit of ``4.25 N``
       (:doc:`interface`, Latency and throughput).
     - ``test-tb-psk8_throughput``, long enough or with offset arrivals to
       reach the lost-turn phase, failing when the input falls more than 64
       samples behind the source's schedule, and measuring every pass and
       every status latency
   * - E3
     - Tap 0 of 110 + 110j turned by ``pi/8`` is 143.7 + 59.5j, outside
       the 8-bit tap operand of the correlation multipliers, so half of
       the 8PSK correlation terms wrap or saturate. Negating the sample for
       the second cycle of a step fails at the rail -128.
     - high
     - Rotated taps of 9 bits are computed at the pass start with the
       rounding of :doc:`algorithm` (8PSK, Rotated taps). The tap inputs of
       the multipliers widen to 9 bits, with QPSK taps sign-extended, and
       the half-turn negates the products, never the sample.
     - ``test-tb-psk8_rails``: 8PSK frames with taps near ``127 sqrt(2)``
       in magnitude on both axes and samples at both rails at noise scale
       255, bit-exact with the model. The 8PSK passes of the equalizer
       unit tests ``test-eq-full-sim`` and ``test-eq-reduced-sim``
   * - E4
     - The plan's section on compressed exchange storage still described
       4-bit codes and 1,406,656 bits of SRAM, while release 1.3 built the
       5-bit codes and 1,439,424 bits.
     - low
     - The plan records the built width. The code registers of the 8PSK
       boundary copy and hand-off hold 5 bits a code.
     - ``make sram`` (1,439,424 bits, unchanged by 8PSK)
   * - E5
     - The backward stream folds over the newest symbol, so the first cycle
       of a step holds the symbols 0 to 3, all with ``Q > 0``. The plan's
       eight symbol minima over 32 branch sums a cycle cannot be formed.
     - low
     - Four symbol minimum trees of 64 inputs a cycle, the halves of the
       QPSK trees. The first cycle's minima are held and combined with the
       second's, and each bit takes the minimum of four symbols on each
       side (:doc:`algorithm`, 8PSK, Two-cycle step).
     - The 8PSK passes of ``test-eq-full-sim`` and ``test-eq-reduced-sim``,
       which compare every code with the model, and every 8PSK top-level test
       ``test-tb-psk8_*``, bit-exact with the model

The budgets that the feature touches were recomputed. The 8PSK pass at
``N = 10,240`` takes about 4,410 cycles (``0.43 N``), within the
``0.45 N`` of the 8PSK throughput case, no array over 4,096 bits is added,
and the SRAM total stays at 1,439,424 bits. The modulo proof
``make formal-modulo`` must be extended to the 8PSK mode and the five-way
select. ``make accuracy-8psk`` measures the loss of the bit-exact model
against the floating-point reduced-state model on ``t10240`` and
``r05_8192``, and the cost of the state reduction against a full-state
floating-point receiver on ``t10240``.

Review of the 8PSK units
------------------------

The 8PSK units were read once more before they were connected, this time as
RTL: the fold and its select in the recursions, the 8PSK schedule of the
pass control, the rotation and table of the branch metrics and the trees of
the LLR unit. The findings below were fixed before the mode reached the
ports.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - U1
     - The pass control, the recursions, the branch metrics, the LLR unit
       and the cancellation front ends all read the mode. A change of the
       mode between the start of a pass and its done or abort would leave
       one schedule running while the other drives the ports.
     - high
     - ``srg_eq`` takes the mode from one register, loaded only while both
       schedules are idle, and drives every unit from it. A start is taken
       only while both schedules are idle, and an abort resets the datapath
       units for one cycle.
     - ``mode_at_start`` and ``mode_steady`` of ``srg_eq_chk``,
       ``a_pass_mode`` and ``a_mode_of_pass`` of ``srg_psk8_mode_chk``, the
       mode changes and aborts of ``test-eq-full-sim`` and
       ``test-eq-reduced-sim``, and ``test-tb-psk8_mix_switch``
   * - U2
     - The 8PSK schedule kept its own slot sample words, gather words and
       pending write words beside those of the QPSK schedule, although only
       one runs at a time (4 x 256 flip-flops twice over for the slot words
       alone at full size).
     - low
     - The two schedules share them, with the frame counters, read request
       stages, a-priori words, boundary copy and hand-off entries. The
       registers that stay apart are listed with their reasons in
       :doc:`architecture` (8PSK stream schedule).
     - ``test-ctl-full-sim``, ``test-eq-full-sim`` and their reduced and
       Verilator variants, and ``make synth`` (pass control in the area
       table of ``syn/README.rst``)
   * - U3
     - The recursions repeated the 8PSK per-state block, the branch metric
       pipeline repeated the rounding of a negated term, and the 8PSK
       schedule repeated the request delay lines of the QPSK schedule.
     - low
     - One module ``srg_acs_psk8_state`` for both recursions, one function
       ``negated_term``, one module ``srg_delay`` for every delay line.
     - ``test-acs-full-sim`` and ``test-acs-reduced-sim`` with unchanged
       check counts, the ``state_psk8`` tasks of ``make formal``, and the
       mutant rows that name the moved lines
   * - U4
     - No 8PSK path was timed while the mode was tied, and ``srg_cancel``
       alone missed 320 MHz by 80.6 ps into its 8PSK sample register.
     - high
     - ``srg_cancel`` registers soft digits of the context in the first
       cycle and adds the taps in the second. The recursions register their
       mode and cycle selects. ``make synth`` reports every 8PSK path group.
     - ``make synth``, ``make synth-acs`` and ``make synth-cancel``
