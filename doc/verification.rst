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
``N passed, N failed``. ``make test-NAME`` runs one test. Every testbench
runs in the simulator, and the same testbenches also build in Verilator,
which gives line and branch coverage. Five top-level tests of the exchange
codes are left out of the Verilator build to keep its compile short (see
Coverage).

A test listed in ``dv/known_issues.txt`` names the error message that it is
known to fail with. Its failure does not fail the run when the log shows all
of the following:

* The testbench printed its verdict with no input error and no assertion
  failure, and the run then ended at the verdict's own ``$fatal``.
* The simulator reported exactly as many errors as the verdict counts, each
  with the listed message, and no other fatal report or fault.

Any other failure of a listed test, such as another error, the cycle
watchdog, a fault of the simulator, or a missing or cut log, fails the run,
and the summary prints why the listed failure did not apply. The summary
reads the reports of the four-state simulator only (``tools/sim_log.py``),
so a listed test must run there.

A Verilator image is a make target of its own, and the tests that run it
take it as a prerequisite, so make builds each image once, before its runs,
whichever of them you start. ``make test`` starts the images ahead of the
tests, the top-level ones first because they take longest to build. Once an
image is linked its objects and precompiled headers are deleted, and the
binary stays until a source or the build command changes
(``tools/README.rst``).

Reference model
---------------

=====================  =========================================================
File                   Contents
=====================  =========================================================
``srg_model_code.c``   Header fields, profile checks, interleaver, file loaders
``srg_model_eq.c``     Equalizer pass of QPSK and 8PSK: cancellation, branch
                       metrics, rotated taps and energy classes, windows,
                       recursions, LLRs
``srg_model_dec.c``    Layered min-sum pass with persistent compressed messages
``srg_model_frame.c``  Outer loop, stop rule, status fields, information words
``srg_model_pilot.c``  Preamble symbols, tap estimate, estimate registers, taps
                       of each mode, frames with a preamble
``srg_model_xcode.c``  Exchange codes: coder, expander, the two tables, 6-bit
                       storage for the accuracy run, counts of coded writes
``srg_dpi.c``          Scalar DPI-C layer for the SystemVerilog testbenches,
                       with the modulation of a frame and 8PSK references
``srg_model_cli.c``    Command line, used by the accuracy run (``--8psk``)
``srg_frames.c``       Frame builder: encoder, interleaver, QPSK or 8PSK, pilot
                       preamble, ISI with extra taps, AWGN
``float_model.py``     Floating-point full-frame receivers, QPSK and 8PSK, NumPy
=====================  =========================================================

``test-model`` checks the model against hand-worked cases (min-sum arithmetic
over two layers and a rebuild, a memoryless equalizer, rounding of negative
values), against an exhaustive search over every symbol sequence on short
frames, and against codewords found by elimination on the parity matrix.
``test-model_frames`` decodes the frame builder's frames and compares the
bits with the transmitted information bits. The 8PSK parts of both targets
are described in 8PSK in the model.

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

Tap estimation in the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bit-exact estimate of :doc:`algorithm` is computed by these functions
of ``srg_model.h``:

==========================  ===================================================
Function                    Result
==========================  ===================================================
``srg_pilot_len``           ``P`` of an ``ISI_EST`` value, 0 when ``ESTIMATE``
                            is 0
``srg_pilot_symbol``        Symbol index of preamble symbol ``i``
``srg_estimate``            Correlations, rounded taps 0 to ``L+4`` and
                            ``SAT`` from the ``P`` preamble samples
``srg_est_words``           ``EST_TAPS_LO`` to ``EST_EXTRA_HI`` and
                            ``EST_INFO`` of an estimate and a tag
``srg_est_apply``           The profile's taps with those of the mode replaced
``srg_frame_decode_pilot``  Estimate and decode of a frame whose samples start
                            with the preamble
==========================  ===================================================

A frame in mode 0 goes straight to ``srg_frame_decode_full``, so frames
without a preamble decode exactly as the same frames with estimation left
out of the model. In mode 2 or 3 at the reduced
size, the tap 3 field of the profile is left as it was, because that build
ignores it.

The DPI layer keeps the frame's ``ISI_EST`` value and pilot sequence, given
with ``srg_dpi_est_ctrl`` and reset by ``srg_dpi_frame_begin`` to 0 and
0x78CCB400. Bits of the ``ISI_EST`` value other than ``ESTIMATE`` and
``PERIODS`` are ignored, ``MODULATION`` included, which is given with
``srg_dpi_modulation`` (see 8PSK in the model). ``srg_dpi_estimate`` returns 1
once ``P`` samples have been given, and ``srg_dpi_est_word`` then returns the
five register words, with the tag of the last descriptor given.
``srg_dpi_frame_run`` expects ``P + S`` samples and decodes in the frame's
mode. It also leaves the frame's estimate for ``srg_dpi_est_word``.

The frame builder writes a preamble with ``--preamble M`` (1, 2, 4 or 8) and
takes the pilot sequence from ``--seq HEX`` (0x78CCB400 by default). The
``.sym`` file then holds the ``P`` pilot samples and then the ``S`` data
samples. The preamble and the data pass through taps 0 to ``L+4`` as one
symbol stream, so the first data samples also see the last pilot symbols. The
seven symbols before the preamble are drawn as those before a frame without
one. The preamble's noise comes from a third random stream, seeded from the
four splitmix64 outputs after those of the older symbols' stream, and is
drawn I then Q for each sample. The information bits and the noise of the
data samples therefore do not depend on the preamble. The noise variance and
``sigma`` follow from Eb/N0 of the data alone, because the preamble carries
no information bits. ``--clean`` and ``--rails`` apply to the preamble too.
Without ``--preamble`` the outputs are those of the release 1.1 builder. This
was compared byte for byte on eleven sets of the testbench and of
``test-model_frames``, at both ISI memories and with ``--rails`` and
``--clean``.

The command line takes the ``ISI_EST`` value with ``--est HEX`` and the pilot
sequence with ``--seq HEX``. With ``ESTIMATE`` set it expects ``P + S``
samples, decodes in the mode and writes the five estimate words to
``PREFIX.est``. ``--profile-taps`` decodes the same data samples with the
profile's own taps (mode 1), which gives the accuracy run its comparison.

The floating-point model estimates from the unquantized samples:

=================================================  ============================================
Entry point                                        Use
=================================================  ============================================
``pilot_symbols(seq, periods)``                    The ``P`` complex preamble symbols
``estimate_taps(y_pilot, seq, periods, mem)``      ``y_pilot`` of shape (frames, ``P``) to taps
                                                   0 to ``mem+4`` of shape (frames, ``mem+5``),
                                                   ``h_k = c_k / 16M`` without rounding or limits
``Receiver.mode_taps(estimate, mode)``             Taps 0 to ``mem+4`` of each frame in mode 1, 2
                                                   or 3, with the profile's unquantized taps
``Receiver.decode(y, var, outer, inner, taps)``    ``taps`` of shape (frames, ``mem+5``) replace
                                                   the profile's, taps 0 to ``mem`` in the
                                                   trellis and the rest cancelled
``Receiver.frames(rng, nf, var, pilots)``          Frames with the preamble ahead of the data,
                                                   returning the data and the preamble samples
=================================================  ============================================

``decode`` cancels the last four taps unless the receiver was made with
``use_extra=False``. Its ``y`` holds the data samples only. ``frames`` draws
the preamble's noise after that of the data. The ``fer`` and ``decode``
commands take ``--estimate MODE``, ``--periods M`` and ``--seq HEX``. Without
``taps`` or ``pilots`` the model draws and decodes exactly as it does without
estimation.

``test-model`` checks that the sequence 0x78CCB400 is the Frank sequence of
its formula, with periodic autocorrelation 32 at shift 0 and 0 at every
other shift, the preamble order and ``P`` of every ``ISI_EST`` value. It then
checks, at both sizes and for M = 1, 2, 4 and 8:

- Noise-free frames through even taps 0 to ``L+4`` give those taps, the
  correlations ``16 M h_k``, the register words written out by hand, and a
  correct decode in mode 3.
- Halves are rounded up: +0.5, +1.5 and +2.5 give 1, 2 and 3, and -0.5,
  -1.5 and -2.5 give 0, -1 and -2.
- Estimates of 2g at tap 0 and tap ``L+4`` are limited at 127 and -128 in
  I and Q, with ``SAT`` in ``EST_INFO`` only when a component was limited, and
  a tap beyond ``L+4`` leaves the estimate at zero.
- Four sequences without perfect autocorrelation give the value of the
  formula, computed from the sequence's periodic autocorrelation, and not
  the taps.
- In modes 1, 2 and 3 a noisy frame decodes exactly as
  ``srg_frame_decode_full`` with the taps of the mode written out by hand,
  and the three modes give different results. Mode 0 ignores ``PERIODS``.
- The DPI functions agree with the direct calls, and
  ``srg_dpi_frame_begin`` turns estimation off.

The checksums of the extrinsic LLRs without cancellation are unchanged, so
a frame without a preamble decodes as the same frame with estimation left
out of the model.

The model stores every exchanged LLR as a code. ``srg_frame_decode_full``
codes each extrinsic LLR of an equalizer pass with ``LAMBDA_E`` and each one
of a decoder pass with ``LAMBDA_D`` (``srg_xc_store``), and the next reader
takes the expanded values, so the rest of the model still computes with
6-bit LLRs. ``srg_xc_set_full`` keeps the 6-bit values instead, and the
command line's options ``--store-6bit`` and ``--tables`` serve the accuracy
run. The model also counts, for each direction, the values on each tie, the
values at +/-31 and each code written, which the top-level tests read
through DPI and the command line prints with ``--counts``.

``test-model`` checks the coding rule on every value from -31 to 31 in two
ways: against a second reading of the rule, and against codes worked by hand
for both tables of the specification. The hand-worked codes include every
tie, both limits and -1, which keeps its sign with ``LAMBDA_E`` and is the
all-zero code with ``LAMBDA_D``. The test also expands all 32 codes, accepts
other legal tables generated from the rule and refuses illegal ones. No
value gives a negative zero.

Five noisy frames of several passes pin the whole exchange path. With 6-bit
storage each must give a fixed checksum of its decisions and status, the
value that the model sources of release 1.2 also gave when the checksums
were taken. With codes each must give a second fixed checksum, taken from
this model with the tables of release 1.3, and three of the five decode
differently from 6-bit storage. A sixth coded frame at lower noise reaches
the top levels of ``LAMBDA_E``. Together the coded frames reach every tie
that the tables allow and saturate on both sides. The regression checksums
of single equalizer passes above do not pass through the codes, so none of
them changed with the codes.

The unit test ``xcode`` (simulator and Verilator, both builds) runs every value through the RTL coder and every
code through the RTL expander of both tables against the model, and checks
that the tables of ``srg_defs.vh`` are the model's.

Ten frames, the six of the storage tests and four through the extra taps
that take three passes or more, must decode exactly as a second outer loop
in the test. That loop stores the channel and a-priori LLRs with its own
coder and with the tables of :doc:`algorithm` written out by hand, and it
is compared with the specification tables, with 6-bit storage, and with
two other tables in both places and both orders. The same frames decode
differently from that loop when it leaves out the store of either
direction or swaps the two tables, so such a fault in the model shows.
Every a-priori code must give the soft level ``T(LAMBDA_D[q])`` of the
table in Exchange codes. ``test_xcode_spec.py`` then reads that table from
:doc:`algorithm` and the tables of ``srg_defs.vh``, checks the magnitude
span listed for each index against the rule, and compares the model's
codes, expansions, stored values, soft levels and counts with its own
reading of the rule on every value and code of both tables.

``test-model_frames`` builds clean frames with a preamble through the even
taps ``48-6j``, ``10+4j``, ``-6+2j`` and ``4-2j`` and the extra taps above,
and checks that the command line gives exactly those taps at both sizes.
It decodes frames with a preamble of two periods at 10 dB in modes 1 to 3,
checks that ``--profile-taps`` gives mode 1, and checks that a preamble of
1 to 8 periods changes neither the information bits nor, on a channel
without ISI, the data samples. On four frames of ``c576_z96`` at 1.5 dB that
take several passes, ``--tables`` with the specification tables must give
the default results and counts, the first table given must reach the
equalizer side and the second the decoder side alone (a table from 0 to 14
and 31 has no ties, so the side that takes it counts none), and
``--store-6bit`` must count no coded write. Each option must change at
least one of the frames.

``test-model_float`` checks the floating-point estimate: exact taps from
noise-free preambles at both sizes, the sum of the taps from a constant
sequence, and, rounded and limited, the bit-exact model's estimate words on
twelve builder frames. Taps given frame by frame that equal the profile's
must decode exactly as the profile. Estimates at 8 dB must lie within six
standard deviations (``sqrt(var / 8M)`` for each component) of the channel's
taps, and frames decoded with them must be correct in every mode.

The same target checks the 8PSK receivers of the floating-point model. The
labels must follow the specification's table, match the signs and the
larger component of each point, differ in one bit between neighbouring
points and in exactly ``b0`` and ``b1`` under a half-turn. The soft symbol
``E[I] = T0 (c + d T2)``, ``E[Q] = T1 (c - d T2)`` must equal the mean over
the eight points with independent bit probabilities to 1e-12, and the pads
of a short frame must count as known zeros. The equalizer must give the
max-log LLRs of an exhaustive search over every symbol sequence, the
symbols before the frame left free, at trellis memory 1, 2 and 3 (8, 64 and
512 states) with random complex taps, with and without a-priori LLRs and
with one, two or no pad bits. With certain a-priori LLRs, cancellation must
leave exactly the response of the trellis taps. Both receivers of both
``psk8`` tap sets must decode noise-free frames of ``c576_z96`` in the first
pass and noisy ones at 9 dB.

8PSK in the model
~~~~~~~~~~~~~~~~~

The ISI profile structure ``srg_isi_t`` has a field ``modulation``
(``SRG_MOD_QPSK`` 0 or ``SRG_MOD_8PSK`` 1), which ``srg_isi_from_words`` and
the file loader set to QPSK. ``srg_frame_decode_full`` and
``srg_frame_decode_pilot`` take it from the profile, expect
``srg_frame_symbols`` data samples (``N/2`` or ``ceil(N/3)``) and call
``srg_eq_pass_bits``, which runs the QPSK pass unchanged or the 8PSK pass of
:doc:`algorithm` over ``N`` exchange positions. The 8PSK pass reads the pad
positions as +31 in every pass and never writes them. It shares the window
and engine code with QPSK, with three bits a symbol and eight branches into
each state, so the short last window of 8PSK takes its warm-up from the
frame end as the last window of a QPSK frame does. ``srg_eq_pass``,
``srg_eq_pass_stats`` and ``srg_cancel`` stay QPSK functions. The steps of
the 8PSK pass are public for the testbenches:

==========================  =====================================================
Function                    Result
==========================  =====================================================
``srg_psk8_label``          Label ``b0 + 2 b1 + 4 b2`` of symbol ``u``
``srg_psk8_rotate``         9-bit tap turned for even or odd symbols
``srg_psk8_corr``           Correlation term ``t_k(u)`` of a sample and a tap
``srg_psk8_class``          Energy class of a branch
``srg_psk8_energy_table``   The 64 or 8 energy entries of a frame
``srg_psk8_branch_row``     ``gamma`` of every branch of one symbol
``srg_psk8_soft``           Soft symbol of three a-priori LLRs
``srg_psk8_cancel``         Cancelled samples over taps ``L`` to ``L+4``
``srg_psk8_step``           ``alpha_n``, ``beta_(n-1)`` and the three extrinsic
                            LLRs of one step, with plain integer metrics
==========================  =====================================================

The DPI layer keeps the frame's modulation, set with ``srg_dpi_modulation``
and reset to QPSK by ``srg_dpi_frame_begin``. ``srg_dpi_frame_symbols``
returns ``S`` of the frame's code and modulation, and ``srg_dpi_frame_run``
expects ``P + S`` samples. Results are read as for QPSK. The scalar
references below take taps as the ``ISI_TAPS_LO`` and ``ISI_TAPS_HI`` words,
a sample as Q in bits 15:8 over I in bits 7:0, and a-priori values as
exchange codes expanded with ``LAMBDA_D``. They use the build given with
``srg_dpi_build``.

=================================  ============================================
DPI function                       Result
=================================  ============================================
``srg_dpi_psk8_label(k)``          Label of symbol ``k``
``srg_dpi_psk8_rot_tap``           Rotated I and Q of one 8-bit tap, even or
                                   odd turn (output arguments)
``srg_dpi_psk8_corr``              ``t_k(u)`` of one tap, sample and symbol
``srg_dpi_psk8_energy``            Entry of one energy class
``srg_dpi_psk8_branch``            ``gamma`` of one branch from the cancelled
                                   sample, taps, ``sigma`` and three codes
``srg_dpi_psk8_soft``              Soft symbol of three codes (output
                                   arguments)
``srg_dpi_psk8_step_metric``       Loads ``alpha_(n-1)`` (0) or ``beta_n`` (1)
                                   of one state for a step
``srg_dpi_psk8_step``              One forward, backward and LLR step
``srg_dpi_psk8_step_result``       ``alpha_n`` (0) or ``beta_(n-1)`` (1) of a
                                   state, ``gamma`` (2) of a branch, extrinsic
                                   LLR (3) or its ``LAMBDA_E`` code (4) of a bit
=================================  ============================================

The step reference computes with unbounded metrics, so a testbench compares
the RTL's 12-bit metrics with it as differences between states.

The frame builder maps a frame to 8PSK with ``--8psk``. Bits ``3n`` to
``3n+2`` select the point of label ``b0 + 2 b1 + 4 b2`` at angle
``pi/8 + u pi/4`` with ``|x|^2 = 2``, the pad bits are sent as zeros, and the
seven symbols before the frame are random 8PSK points. Eb/N0 counts three
coded bits a symbol, so the noise variance of one component is
``sum_k |h_k|^2 / (12 R Eb/N0)``. A preamble stays QPSK. Without ``--8psk``
the builder's outputs are unchanged, which was compared byte for byte on
the 440 files that ``test-model_frames`` builds. The command line decodes an
8PSK frame with ``--8psk``.

``test-model`` checks the 8PSK model at both sizes:

- The labels against the signs and magnitudes of the points, the half-turn
  and the single bit between neighbours.
- Rotated taps worked by hand, 127+127j and -128-128j among them, and every
  8-bit tap against a second reading of the formula, with 167 as the largest
  magnitude.
- Soft symbols at the ends of the table (21 and 9 at full confidence) and all
  250,047 a-priori triples against a second reading, within 21.
- ``S = ((N + 2) * 43691) >> 17`` against ``ceil(N/3)`` for every ``N`` a
  multiple of 32 up to 16,384.
- Frames of 4 to 6 symbols, with and without a-priori LLRs and with 0, 1 and
  2 pad bits, against a search over every symbol sequence (up to
  2,097,152), the symbols before the frame included. The search takes its
  branch metrics and cancellation from formulas written out in the test,
  with the model's soft values of a bit. No pad position is written, and a
  frame with pads gives the LLRs of the same frame whose pads are given as
  +31.
- Passes of ``N`` = 384 (one window), 576 (two), 416 and 4,640 (last window
  of 11 symbols), 640 and 1,024 (``N mod 3 = 1``) at the full size, and 384,
  576, 416, 640, 1,024 and 2,048 at the reduced size, against a windowed
  reference written in the test from the window and engine rules. Each pass
  must also give a fixed checksum of its extrinsic LLRs, first pass and with
  a-priori LLRs. The checksums were taken from this model when every LLR of
  these passes equalled the reference.
- Frames of ``N`` = 384, 512 and 1,024 through taps 0 to ``L+4`` must decode
  to the transmitted codeword, directly and through the DPI layer, and the
  DPI layer must refuse an 8PSK frame of ``N/2`` samples.
- The scalar DPI references against the model and against the test's own
  formulas.

One frame is a known issue and does not fail the test: at the reduced size
the clean frame of ``N`` = 384 through the test's extra taps keeps two wrong
bits after two outer passes, and the same frame converges in the third. The
QPSK results and checksums of ``test-model`` are unchanged.

``test-model_frames`` decodes 8PSK builder frames at 14 dB through the
extra taps ``-10+8j``, ``6-4j``, ``-5+6j`` and ``3-2j``: ``c576_z96``,
``r05_2048`` and ``t10240`` at the full size and ``c192_z96``,
``c640_z160`` and ``r05_2048`` at the reduced size, two frames each, and one
code of each size with a preamble of two periods in mode 3. The extra taps
are half those of the QPSK frames, because on a first pass all five
cancelled taps reach the 8PSK trellis as noise, and with the QPSK extra taps
a clean 8PSK frame of ``c576_z96`` does not converge in eight passes.

Test inputs
-----------

``dv/tests/cases`` holds the code profiles, generators and tap sets that the
project made, each with its generator script. Its README lists every code.
Frames are built from fixed seeds at test time and are not committed. No
test input is taken from elsewhere, so there is no ``dv/tests/fixtures``.

Tests
-----

======================  =================================================================
Tests                   What they check
======================  =================================================================
``model*``, ``frames``  Reference model, frame builder, generated codes and illegal
                        profiles
``picks``               Frames picked for a behaviour of the top-level tests still
                        show it in the model
``unit_ram_*``          RAM wrappers against a behavioural array, both simulators
``regs-*``              Register map, access types, W1C, counters, interrupts, profile
                        checks against the model's mask for every case profile, and the
                        estimation registers
``ileave-*``            Both interleaver directions over every legal frame shape, both
                        contexts, same-word read and write
``eq-*``                Equalizer passes against the model's ``srg_eq_pass``: short,
                        partial, odd and largest frames, later passes with a-priori LLRs,
                        rails at scale 255, clean frames, abort, both ISI memories. 8PSK
                        passes against ``srg_eq_pass_bits``: one and two windows, short
                        last windows (``N`` = 416 and 4,640), ``S mod 16`` of 0, 6 and
                        11, ``N mod 3`` of 0, 1 and 2, with and without extra taps,
                        first and later passes, QPSK passes started in the cycle
                        after an 8PSK abort or ``eq_done``, and a QPSK start raised
                        during an 8PSK pass, which must be ignored
``acs-*``               Forward and backward recursions in QPSK and in the 8PSK two-cycle
                        step against the one-step definitions in true arithmetic (all
                        eight candidates in 8PSK), compared modulo 2^12 after every cycle,
                        with random, extreme (0 and 511) and tied branch metrics, noise on
                        the unused positions, window clears, the stored alpha words, and
                        the tie order of the five-way select, both ISI memories
``ctl-*``               8PSK schedule of the pass control against one built from the frame
                        rules, with RAM models and an LLR stand-in: samples, a-priori and
                        context codes of every step, two cycles a step, window order and
                        timing, short last windows, the engine split, every word written
                        once, no read or write beyond the frame, the symbol count of
                        every frame size, and passes aborted in their run, both ISI
                        memories
``cancel-*``            Cancellation front end against the model's ``srg_cancel``: every
                        a-priori LLR in every pair, taps at -128 and 127, both limits,
                        random steps with bubbles, tap loads and a reset, both ISI
                        memories. In 8PSK, two-cycle steps against the formula with
                        the model's soft symbols: every code, pads, rails, random
                        steps and both ISI memories
``llr-*``               Extrinsic LLR unit in QPSK and 8PSK against its own reference
                        from the one-step definition: random and extreme state metrics
                        wrapped modulo 2^12, branch metrics at 0 and 511, random
                        a-priori codes, ties, both limits, latency, both ISI memories
``pilot-*``             Pilot correlator against the model's estimate: every ``M``,
                        preambles back to back, with gaps, cut short, aborted and reset
                        around the last pilot, both kinds of sequence, saturated
                        estimates, both ISI memories
``dec-*``               Decoder passes against the model's ``srg_dec_pass``: every
                        ``Z``, 1 to 4 iterations, every stop class, two contexts,
                        random start state, throughput code cycles
``flow-*``              Ingress, loop and egress with behavioural stand-ins: pairing,
                        rejections, snapshots, scheduling, decision copy, abort in every
                        frame state, flush, reset, and pilot preambles with an
                        estimator stand-in (every mode and period count, ``tlast``
                        in the preamble, on the last pilot and on the first data
                        sample, a waiting descriptor that takes the slot of a
                        rejected frame, back-to-back preambles), and 8PSK frames
                        (``S``, lengths ``S-1``, ``S`` and ``S+1`` with and without
                        a preamble, partial last slot words)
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
                ahead of their samples, a presented word held by backpressure,
                on frames that the model runs to the outer limit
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
                a later one, below and at the iteration limit, and frames that
                stop with one iteration a pass, in a middle and in the last pass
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
``tb-cancel-vl`` runs ``cancel_windows`` in Verilator, from the image of
``tb-smoke-vl``.

The tap estimation tests send frames whose samples begin with a pilot
preamble, made with the frame builder's ``--preamble`` option. They run on
both builds, except where the table says.

======================  ==============================================================
Test                    Case
======================  ==============================================================
``pilot_modes``         Modes 0 to 3 on four profiles, one frame at a time and back to
                        back, ``ESTIMATE`` 0 with ``PERIODS`` set, writes to the
                        estimate registers refused, an estimate limited at the rails
                        (``SAT``) in modes 1 and 2
``pilot_periods``       Preambles of 1, 2, 4 and 8 periods, one profile each
``pilot_back_to_back``  Six frames whose samples leave no idle cycle between a
                        ``tlast`` and the next preamble
``pilot_mixed``         Frames with and without preambles over the four profiles and
                        two codes, ``ISI_EST`` cleared under a frame that took it,
                        ``PILOT_SEQ`` written between a descriptor and its samples, a
                        sequence whose autocorrelation is not zero at every shift
``pilot_short``         The shortest frames (``c64_z32``, 32 samples) with preambles
                        of 24 and 136 samples, with and without gaps
``pilot_cancel``        Mode 3 on the tau 0.5 sets with no extra taps in the profile,
                        three or more outer passes in the model
``pilot_throughput``    Full build only: the throughput case with a preamble of 8
                        periods in mode 3, measured as in ``throughput``
======================  ==============================================================

The testbench gives the model each frame's ``ISI_EST`` and the
``PILOT_SEQ`` in force when its descriptor is accepted
(``srg_dpi_est_ctrl``), and all of its samples, preamble first. It notes the
cycle in which each frame's last pilot sample is transferred, also for a
frame that is then rejected with result 3 or 4. A check of the estimate reads
``EST_COUNT``, the four tap registers, ``EST_INFO`` and ``EST_COUNT`` again,
and reads once more when the two counts differ. The count must lie between
the number of preambles that were surely published when the reads began
(last pilot sample more than 4 cycles earlier) and the number that may have
been by the time they ended. The other registers must hold the model's words
of a preamble that can be the one counted last. An abort that completes
before a frame's last pilot sample rules its estimate out, and one that
completes within 4 cycles after it makes the estimate optional. The tests
check the estimate after single frames, at the end of each group, and at
random times while frames are in flight. Because they see the registers only
through APB reads, which take several cycles, they check the 4-cycle
publication limit only within the window of those reads. ``srg_est_chk``
checks the cycle of the estimate inside the block.

In ``pilot_modes`` the mode 2 and mode 3 profiles hold the taps of another
channel, and the mode 3 profile holds no extra taps. The test fails unless
the model decodes some of those frames differently in mode 1 than in mode 2,
and in mode 2 than in mode 3, so a block that dropped the estimate would
fail the bit comparison. ``pilot_cancel`` checks the same of mode 3 against
mode 2, and that the estimated extra taps of every frame are nonzero.
``pilot_back_to_back`` fails unless every ``tlast`` was followed at once by
an offered sample and the block took at least one of those samples in that
cycle. ``tb-pilot-vl`` runs ``pilot_mixed`` in Verilator from the image of
``tb-smoke-vl``.

The exchange code tests count, in the model, the values that each frame
writes into the exchange. They run in the simulator on both builds, and
all six run in ``make coverage``. Of the Verilator runs of ``make test``,
``tb-xcode-vl`` runs ``xcode_saturated``.
``make gls-xcode`` runs all six on the synthesized netlist of the reduced
build. The checkers bound inside the units are left out there, so on gates
the tests see the codes only through the decoded bits and status words.

===================  ==================================================================
Test                 Case
===================  ==================================================================
``xcode_saturated``  Frames at 6 dB and one LDPC iteration a pass, and inputs at the
                     rails at noise scale 255, with values at +/-31 written by the
                     equalizer and by the decoder
``xcode_ties``       Values on every tie between two levels of both tables, written
                     by the equalizer and by the decoder
``xcode_windows``    Frames of one window, two full windows, two windows with a
                     partial last one and four windows an engine, three or more
                     outer passes each, contexts alternating between the sizes,
                     and an ``r05_2048`` frame that converges before its last pass
``xcode_cancel``     Strong extra taps over one window, two full windows and three
                     and four windows an engine, four or more outer passes each
``xcode_pilot``      Mode 3 on the tau 0.5 sets with no extra taps in the profiles,
                     four or more outer passes each
``xcode_abort``      Abort with frames in both contexts after coded passes, and of two
                     cancelling frames with a third filling, each followed by frames
                     decoded in the same contexts
===================  ==================================================================

Before each frame the testbench clears the model's counts
(``srg_dpi_xc_clear``), and after the frame's expectation it reads the values
at +/-31, the values on each tie and the codes written, for the equalizer's
writes (table E) and the decoder's (table D). The log gives these for every
frame. The two-window sets use ``c512_z128``, whose 256 symbols give each
engine one full window. A test fails when its frames do not show what their
sets were picked for: a tie that the model's tables allow but that no write
reached, no value at +/-31 or the top level written with one sign only, too
few outer passes, a missing window shape, or a negative zero code in the
model. Two neighbouring levels whose sum is odd have no tie, and the log
lists them without a check, because the model counts a tie only where twice
the magnitude equals that sum. ``xcode_pilot`` also fails unless every frame
has nonzero estimated extra taps and some frame decodes otherwise in mode 2.
``xcode_abort`` fails unless exactly five frames end as aborted, and each of
its two waits for the abort point (three equalizer passes and the last frame
admitted, and for the second abort the filling frame's first half taken)
fails the test after 25,000 cycles with what it was still waiting for. The
sets were picked with ``dv/tests/cases/find_xcode.py``, whose searches the
README of that folder gives. ``tb-xcode-vl`` runs ``xcode_saturated`` in
Verilator from the image of ``tb-smoke-vl``. ``make test-picks`` also
checks the outer passes and stops of these sets.

The frames of ``stops`` were chosen with ``dv/tests/cases/find_stops.py``,
which decodes the frame builder's frames with the model's command line. Each
build has its own seeds, named in ``dv/tb/tests.mk``, and the test fails if
the model no longer stops a frame where intended. The model stores every
exchanged LLR as a code, so any frame, even one that stops in its first
pass, can decode differently when the code tables change. Every test that
needs a behaviour of its frames checks it against the model: ``stops`` the
pass and iteration of each stop, ``early`` a clean frame that converges on
its first pass behind a noisy one that never converges, ``abort`` frames that
run every outer pass, the throughput tests frames that never stop early,
the cancellation tests three or more outer passes, and the estimation tests
the settings that must change an outcome. ``make test-picks`` decodes all
of these frames with the model alone, as described in the guide of
``dv/tests/cases``, and ``dv/tests/cases/pick_frames.py --search`` picks a
set again.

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

The ISI profiles of ``random`` take a random ``ISI_EST``, with estimation on
in at least one of them, and a rewritten profile draws a new value. A frame
on a profile with a preamble comes from an ``rndp`` set, built with a
preamble of 8 periods, and keeps only its last ``P`` pilot samples. The
preamble repeats every 16 symbols, so these form a preamble of the profile's
period count that follows pilot symbols instead of random ones. Other steps
write a random ``PILOT_SEQ`` or its reset value, which gives the frames after
it an estimate that mixes the taps, and read the estimate under traffic. The
estimate is also checked at every idle check and at the end, and a seed fails
unless at least one preamble was completed.
Besides the cycle limit, a watchdog ends the test with ``$fatal`` when no
output word moves for 200,000 cycles while frames are pending. To run another
seed, give it on the command line, for example
``make test-tb-random-42 TB_RANDOM_SEEDS=42`` or
``make test-tb-random-reduced-42 TB_RANDOM_RED_SEEDS=42``.

A descriptor accepted in the cycle in which an ``ABORT`` write completes may
be aborted or not, because :doc:`interface` does not say which. Every other
frame must follow the abort rule exactly.

``abort``, ``cancel_abort`` and ``pilot_abort`` also count the frames that
their aborts end. The count follows from the frames that each abort finds
admitted and not yet committed, 7 in ``abort``, 5 in ``cancel_abort`` and 10
in ``pilot_abort``, and the test fails unless exactly that many status words
carry result 5. ``pilot_abort`` checks its count after every abort.

Every wait of a top-level test for a point in the traffic, such as an
admission, a number of passes or the end of the traffic, has a cycle limit
of its own. A wait that passes its limit fails the test with a line that
names what it waited for and what it saw: the queues, the frames pending
and the progress of the oldest one. The limits are about four times the
longest wait of their kind in the simulator runs of every top-level test on
both builds, with ``random`` on seeds 1 to 30. You can print the length of
every wait with ``+wait_trace``, for example
``make test-tb-abort SIM_EXTRA_FLAGS=+wait_trace``. The two abort waits of
``xcode_abort`` keep the limit given with that test.

==========================  ============================================  =========  ====================
Limit                       Waits                                         Cycles     Longest wait
==========================  ============================================  =========  ====================
``WAIT_SHORT_CYCLES``       Queued samples taken, a last pilot sample,    12,000     2,953, ``make test-tb-reset``
                            admission outside ``random``, a held frame
                            or status word, ``STATUS.IDLE`` after the
                            last status word
``WAIT_PASS_CYCLES``        Equalizer passes before the aborts of         55,000     13,052, ``make test-tb-cancel_abort-reduced``
                            ``cancel_abort``
``WAIT_ADMIT_CYCLES``       Descriptors of ``random``, which can wait     165,000    40,484, ``make test-tb-random-reduced-15 TB_RANDOM_RED_SEEDS=15``
                            behind held or stalled outputs
``WAIT_DRAIN_CYCLES``       Every frame out, a frame out at 8 by 4        280,000    69,604, ``make test-tb-main``
                            iterations, ``STATUS.IDLE`` under ``FLUSH``
``WAIT_THROUGHPUT_CYCLES``  Every frame of a throughput test out          1,470,000  365,600, ``make test-tb-throughput-n16384``
==========================  ============================================  =========  ====================

Verilator draws other gaps and stalls from the same seed. Its runs of the
same tests in the image of ``make test-tb-smoke-vl``, and of ``random`` in
that of ``make test-tb-random-reduced-vl``, stay within every limit by about
four times or more. The closest were 2,947 cycles under
``WAIT_SHORT_CYCLES`` in ``reset`` and 69,680 under ``WAIT_DRAIN_CYCLES``
in ``main``.

A wait also ends in the cycle before the watchdog of the test (the cycle
limit ``TB_CYCLES_*`` in ``dv/tb/tests.mk``), so a stuck wait fails with its
own message, which then adds that the rest of the test's cycle limit was
used. ``WAIT_DRAIN_CYCLES`` is above the cycle limit of most tests, so there
the cycle limit bounds the drain waits, but the failure still names the wait
and what it saw. The loops that check their limit only between longer steps,
the estimate reads during a drain in the estimation tests and the ``STATUS``
reads of ``random``, are not cut in this way, and the watchdog can end them
first. Its message then names the wait in progress.

Each APB access of the testbench (the task ``apb_access``) has two waits of
its own, one for the bus to be free of another access and one for
``PREADY``. Both have the limit ``WAIT_APB_CYCLES`` (12,000 cycles), also end
in the cycle before the watchdog, and fail naming the access (read or write,
and its address) and the wait of the test that was in progress. The bus wait
also names the access still on the bus. A process of its own
(``apb_watch``) checks these limits, because Verilator inlines the task at
every call, and a failure report inside the task made the coroutine of the
testbench twice as large. The limit comes from :doc:`interface` rather than
from the runs, because a ``PROF_VALID`` write that sets four code bits may
take 4 x 300 cycles plus up to 260 cycles for every profile copy meanwhile.
With ``+wait_trace`` the testbench prints the longest wait of each kind
before its verdict. In the runs of ``make test-tb-smoke``,
``test-tb-smoke-reduced``, ``test-tb-abort``, ``test-tb-cancel_abort``,
``test-tb-pilot_abort`` and ``test-tb-pilot_abort-reduced`` the longest wait
for ``PREADY`` was 49 cycles, on a ``PROF_VALID`` write, and no access
waited for the bus. The other tests were not measured.

A converged frame is also checked for a zero syndrome by the testbench's own
parity check over the profile. The top-level testbench binds every unit
checker (``dv/checkers``), so their assertions run in the top-level tests as
well.

The top-level testbench prints the verdict line ``TEST name PASS`` only when
the scoreboard found no error, the test files and the model's own checks
reported none, and no assertion of a bound checker failed. Otherwise the line
reads ``TEST name FAIL`` with the three counts, and the test stops with
``$fatal``, so the run exits with a nonzero status in both simulators. The
failure action of every checker assertion is the macro ``SRG_CHK_FAIL``
(``dv/checkers/srg_chk.svh``), which adds the failure to one count in
``srg_chk_pkg`` (``dv/checkers/srg_chk_pkg.sv``) and reports the assertion's
own message with ``$error``. Every file list that reads a checker compiles
the package ahead of it and names ``dv/checkers`` as an include folder.
Verilator stops at the first error by default, before the verdict. The
top-level Verilator runs, those of ``make coverage`` included, therefore
raise its error limit to 1,000,000 (``TB_VL_ARGS`` in ``dv/tb/tests.mk``). A
run with more errors than that stops without the verdict line and still
fails. The unit testbenches that bind checkers
(``tb_dec``, ``tb_srg_eq``, ``tb_ileave``, ``tb_regs`` and ``tb_flow``) read
the same count and print their pass line only when it is zero.

8PSK top-level tests
--------------------

The 8PSK tests send frames on ISI profiles whose ``ISI_EST`` has
``MODULATION`` set, and the testbench gives the model each frame's
modulation with ``srg_dpi_modulation``. The frame sets are built with the
builder's ``--8psk``, so a frame carries ``ceil(N/3)`` data samples and its
pad bits are sent as zeros. The testbench's length rules count those
samples on an 8PSK profile. Each test checks every bits and status word
against the model, and a converged frame's decisions against the profile's
parity checks, as the other top-level tests do. The tests are in
``dv/tb/srg_tb_psk8.svh`` and run on both builds, except where the table
says.

===================  ==================================================================
Test                 Case
===================  ==================================================================
``psk8_shapes``      One and two windows, a last window of 11 symbols (``c416_z32``,
                     and ``c4640_z160`` at full size), every count of samples in the
                     last slot word and so every ``N mod 3``, odd window counts, and
                     frames one sample short, one long and of the QPSK count
``psk8_rails``       Builder frames at the rails at noise scale 255, and samples
                     mostly at the rails through taps of 127+127j, -127-127j,
                     -128-128j and the like, extra taps included
``psk8_cancel``      Three or more outer passes on ``xtaps_psk8`` and
                     ``ftn080_psk8``, and on extra taps at both ends of their range
``psk8_pilot``       QPSK preambles of 1, 2 and 8 periods ahead of 8PSK data in
                     modes 1, 2 and 3, with the estimate read after each frame
``psk8_n16384``      Full build only: one ``n16384`` frame, 5,462 symbols in 43
                     windows
``psk8_throughput``  Full build only: the 8PSK throughput case, described below
===================  ==================================================================

``N`` is a multiple of 32, so ``S mod 16`` is 0, 6 or 11, and these go with
``N mod 3`` of 0, 1 and 2. ``psk8_shapes`` checks this rule for every ``N``
of the build and fails unless its codes give all three counts and every
window shape of the table. ``psk8_cancel`` fails unless the model decodes
some of its frames otherwise without their extra taps, and ``psk8_pilot``
unless some mode 2 frame decodes otherwise in mode 1 and some mode 3 frame
otherwise in mode 2.
``make test-picks`` checks these settings and the outer passes that
``psk8_cancel`` and ``psk8_throughput`` need with the model alone, and it
decodes the sets built with ``--8psk`` as 8PSK.

``make test-tb-psk8_throughput`` sends eight ``t10240`` frames at 4 outer
by 2 inner iterations, which the model never stops early, from a source
that offers one sample every 6.4 cycles and makes up a stall as the QPSK
source does. The test fails when the source falls more than 64 samples
behind its schedule, when an equalizer pass takes more than ``0.45 N``
cycles or a decoder pass more than ``0.4 N``, or when a status word leaves
more than ``4.25 N`` cycles after the frame's last sample. It times the
passes as ``throughput`` does and prints the first, middle and final decoder
passes apart. A frame loses its equalizer turn when it ends a decoder pass
that is not its last while the equalizer runs the first pass of a frame that
started during that decoder pass. The test counts these events and the
wait of each, and it fails if none occurs, because the case of
:doc:`architecture` (8PSK, Budgets) is then not reached.

A run on main after the 8PSK symbol count landed in ingress (commit 2d07869)
gave the figures below. It took 207,462 cycles, 44 s of wall time alone and
78 to 107 s with one other simulation running beside it. A later run on the RTL in
main, with the equalizer slot of ``srg_loop`` reset, gave the same figures
and took 125 s of wall time (123 s of CPU) with the build.

==================================  =========================  ====================================
Figure                              Specification              ``make test-tb-psk8_throughput``
==================================  =========================  ====================================
Input rate, whole run               one sample per 6.4 cycles  one sample per 6.39982 cycles
Largest source backlog              at most 64 samples         0 samples, 1 cycle stalled
Equalizer pass                      at most ``0.45 N``         4,413 cycles (``0.431 N``), every
                                                               one of the 32 passes
Decoder pass, first, middle, final  at most ``0.4 N``          2,164, 2,746 and 3,651 cycles
Last sample to status word          at most ``4.25 N``         35,270 cycles (``3.44 N``), frame 1
Equalizer turns lost                                           6, by frames 1 to 6, waits of 1,887
                                                               to 3,111 cycles
==================================  =========================  ====================================

Every frame from the second to the seventh lost one turn to the frame after
it, and each of them has the longest latency of the run. The eighth frame
has no frame after it, and the first had the equalizer to itself.

``tb-psk8-vl`` and ``tb-psk8-rails-vl`` run ``psk8_shapes`` and
``psk8_rails`` in a Verilator image of their own (``build/tb/vl_psk8``),
which compiles only the tests of ``TB_PSK8_VL_TESTS``. The full-build 8PSK
tests and the 8PSK mixed traffic tests form the coverage build
``COV_TB_GROUP_psk8``. The cover points of
``srg_cover_psk8`` (``cov_psk8_*`` in ``dv/coverage/srg_cover.sv``) take the
modulation, header, taps and samples of each pass at the equalizer's ports.
The six coverage runs of that build, run alone with their own build
rather than in the whole of ``make coverage``, hit every ``cov_psk8`` point.
The build took 228 s, and the runs 61 to 179 s each, except
``tb-psk8_throughput-vl`` with 403 s.

8PSK in mixed traffic
~~~~~~~~~~~~~~~~~~~~~

These tests send QPSK and 8PSK frames through the block side by side, each
frame on an ISI profile whose ``MODULATION`` selects its modulation. They run
on both builds, on frame sets named ``mix8`` (8PSK, built with ``--8psk``) and
``mixq`` (QPSK) in ``dv/tb/tests.mk``, and each one checks every bits and
status word against the model and prints how many frames of each modulation
it sent.

========================  ============================================================
Test                      Case
========================  ============================================================
``psk8_mix_profiles``     Frames of both modulations back to back over three codes and
                          four profiles, writes to every ISI field of a profile in use
                          refused with ``PSLVERR`` and no change, ``MODULATION``
                          included, and two profiles turned to the other modulation
                          under three admitted frames, two of which get their samples
                          only after the change
``psk8_mix_switch``       One frame of each modulation at 8 by 1 iterations, whose
                          equalizer passes alternate back to back, then an abort 100
                          cycles into an 8PSK pass followed by a QPSK frame
``psk8_mix_early``        A QPSK frame and then an 8PSK frame that converge on their
                          first pass behind an 8PSK frame that runs every outer pass
``psk8_mix_abort``        Abort of two 8PSK frames in the loop with a QPSK frame
                          filling, and of an 8PSK frame in its first pass with a
                          filled QPSK frame behind it, each followed by frames of both
                          modulations
``psk8_mix_reset``        Reset 200 cycles into an 8PSK pass, with an APB write and a
                          descriptor offered in the cycle in which ``rst_n`` rises,
                          the registers that reset clears, then frames of both
                          modulations
``psk8_mix_abort_step``   Aborts 100 and 101 cycles into an 8PSK frame's first pass,
                          so that one of them comes in the first cycle of a step,
                          each followed by a QPSK frame
``psk8_abort_sweep``      32 aborts of single noisy frames, 8PSK and QPSK in turn, in
                          the first, second or third pass and in steps of 37 cycles
                          into it, up to 555 cycles in 8PSK and 259 in QPSK, then
                          frames of both modulations
========================  ============================================================

A frame's next equalizer pass must wait for its own decoder pass, so a pass
that starts right after the previous pass's ``eq_done`` belongs to the other
frame. The loop makes that start two cycles after ``eq_done``, in QPSK too.
``psk8_mix_switch`` runs ``c480_z160``, whose decoder passes are shorter than
its equalizer passes on both builds, and fails unless at least eight passes
start within two cycles of the previous ``eq_done``, each taking another
number of cycles than the pass before it. ``psk8_mix_reset`` fails when
``PREADY`` or a ``tready`` is high in the cycle in which ``rst_n`` rises or in
the cycle after.

With ``+random_psk8=1`` the random test also draws 8PSK. One profile starts
with the tap set ``ftn080_psk8`` and ``MODULATION`` set, the other profiles
and every ISI rewrite draw ``MODULATION`` (85 % on the 8PSK taps, 25 % on the
others), and an 8PSK frame comes from the ``rnd8`` or ``rnd8p`` sets. Without
the plusarg the test draws exactly as before, so the QPSK seeds keep their
traffic. The 8PSK runs are ``tb-random-psk8-21``, ``tb-random-psk8-22`` and
``tb-random-psk8-reduced-21``, and ``tb-random-psk8-vl`` in ``make coverage``.
Such a run fails unless an 8PSK frame was decoded.

``tb-psk8-mix-switch-vl``, ``tb-psk8-mix-abort-vl``,
``tb-psk8-mix-reset-vl`` and ``tb-psk8-abort-sweep-vl`` run four of these
tests from one Verilator image in ``build/tb/vl_psk8_mix``.

The cover points of these tests (``srg_cover_psk8_mix``) follow each frame's
modulation from the ports. An ``ISI_EST`` write that completes without
``PSLVERR`` sets its profile's ``MODULATION``, and a descriptor takes the
value of the profile it names. The modulation of an equalizer pass is known
when the frames in the loop share one, and at a back-to-back start it is the
other one of the pass before.

==================================  ================================================
Cover point                         Case
==================================  ================================================
``cov_psk8_mix_admit_to_psk8``      An 8PSK frame admitted after a QPSK frame
``cov_psk8_mix_admit_to_qpsk``      A QPSK frame admitted after an 8PSK frame
``cov_psk8_mix_mod_write_refused``  A refused ``ISI_EST`` write that would change
                                    ``MODULATION`` of a profile with a frame in a slot
``cov_psk8_mix_old_mod_kept``       A frame ends whose profile now has the other
                                    modulation
``cov_psk8_mix_switch_to_psk8``     An 8PSK pass back to back with a QPSK pass
``cov_psk8_mix_switch_to_qpsk``     A QPSK pass back to back with an 8PSK pass
``cov_psk8_mix_abort_psk8_pass``    An abort in an 8PSK pass
``cov_psk8_mix_qpsk_after_abort``   The first pass after that abort is a QPSK pass
``cov_psk8_mix_early_behind_psk8``  A frame converges on its first pass with an
                                    older 8PSK frame in the loop
``cov_psk8_mix_abort_two_frames``   An abort in an 8PSK pass with two or more slots
                                    in use
``cov_psk8_mix_abort_mixed_loop``   An abort in an 8PSK pass with a QPSK frame in the
                                    loop
``cov_psk8_mix_reset_psk8_pass``    Reset in an 8PSK pass
``cov_psk8_mix_offer_after_reset``  An APB access and a descriptor offered in the
                                    cycle in which ``rst_n`` rises after that reset
``cov_psk8_mix_decoded_preamble``   An 8PSK frame with a preamble ends in the loop
``cov_psk8_mix_three_slots``        Three slots in use by both modulations while a
                                    sample is offered
==================================  ================================================

8PSK passes of the equalizer
----------------------------

The ``eq-*`` tests also run ``srg_eq`` in 8PSK against the model's
``srg_eq_pass_bits``, through the DPI functions ``eq_dpi_frame8`` and
``eq_dpi_run8``. A frame of ``N`` coded bits gets random taps and samples,
and a later pass gets random a-priori codes, half of them small when the
extra taps are drawn. The testbench compares all ``N`` written codes with
the model, and every code of ``m_context8`` in a valid step with the
pass-start word of its symbol (zero before the frame and on a first pass).
Each word of the frame must be written once and no word outside it, and no
word may be read after the pass wrote it. ``eq_psk8`` is high in the start
cycle and random after it, and the mode register must stay high until the
pass ends. An abort case fails if the pass ends before its abort. The QPSK
passes that start in the cycle after an 8PSK abort or ``eq_done`` are
compared with the model like every other QPSK pass. ``N`` = 4,640 and
16,384 run only at full size, because the reduced build takes at most
2,048 bits.

8PSK steps of the LLR unit
--------------------------

``srg_llr_step_chk`` (``dv/checkers/srg_llr_chk.sv``) is bound into every
``srg_llr`` in the ``llr-*``, ``eq-*`` and top-level tests. Its assertions
are:

==========================  ========================================================
Assertion                   Fails when
==========================  ========================================================
``a_second_after_first``    An 8PSK second cycle comes without its first cycle
``a_first_after_second``    An 8PSK first cycle comes while the step before it still
                            lacks its second cycle
``a_mode_steady``           ``psk8`` changes while a step is in the unit
==========================  ========================================================

The ``eq-*`` tests reach the first two through ``srg_eq``, and the 8PSK
top-level tests through the whole block.

8PSK checkers
-------------

Four checkers hold the 8PSK rules that the QPSK checkers gate off in 8PSK
or check against the RTL's own frame size. ``srg_psk8_select_chk``,
``srg_psk8_frame_chk`` and ``srg_psk8_pass_chk`` are bound by
``dv/unit/eq/eq_psk8_bind.sv``, which the ``eq-*`` tests and the top-level
testbench both read. ``srg_psk8_slot_chk`` is bound into ``srg_top`` by
``dv/tb/srg_tb_bind.sv``. The files are ``dv/checkers/srg_psk8_select_chk.sv``,
``dv/checkers/srg_psk8_frame_chk.sv`` and ``dv/checkers/srg_psk8_mode_chk.sv``.

=====================  ========================  ====================================================
Assertion              Checker, bound into       Fails when
=====================  ========================  ====================================================
``a_select_five``      ``srg_psk8_select_chk``,  A state metric after cycle 1 of an 8PSK step is not
                       ``srg_acs_fwd`` and       the best, by the 12-bit wrapped compare, of the
                       ``srg_acs_bwd``           partial and the four half-turned candidates
``a_select_hold``                                The state metrics change at the end of cycle 0
``a_select_spread``                              The metrics of the 8PSK states lie more than
                                                 ``L8 x 511`` apart at the start of a step
``a_select_gap``                                 The five candidates of a state lie more than
                                                 ``(L8 + 1) x 511`` apart
``a_slot_words``       ``srg_psk8_frame_chk``,   An 8PSK pass reads a slot word at or beyond
                       ``srg_bcjr_ctl``          ``ceil(S/16)``
``a_read_words``                                 An 8PSK pass reads an exchange word at or beyond
                                                 ``N/32``
``a_write_no_pad``                               An 8PSK pass writes a word that holds a position at
                                                 or beyond ``N``, the pads ``N`` and ``N+1`` included
``a_prior_known``                                A step uses a code whose word the pass did not read
                                                 before it wrote the word
``a_prior_start``                                The codes of bits ``3n`` to ``3n+2`` in the tag, or
                                                 the pair on ``m_prior``, differ from the pass-start
                                                 codes
``a_context_start``                              A code of ``m_context8`` in the first cycle of a step
                                                 differs from the pass-start code of its symbol
``a_write_returned``                             An exchange word is written before ``srg_llr`` has
                                                 returned all 32 of its codes in the pass
``a_write_codes``                                A written word differs from the codes returned for
                                                 its positions
``a_pass_mode``        ``srg_psk8_pass_chk``,    From the first busy cycle through ``eq_done`` or
                       ``srg_eq``                ``eq_abort``, the mode register or the mode input of
                                                 any unit of the equalizer differs from ``eq_psk8``
                                                 in the start cycle
``a_mode_of_pass``     ``srg_psk8_slot_chk``,    An equalizer pass runs in another mode than the
                       ``srg_top``               ``MODULATION`` of its descriptor's ISI profile at
                                                 admission
=====================  ========================  ====================================================

The select checker forms every candidate of a step itself, from the metrics
held in cycle 0 and the branch metrics of each cycle, placed as in the
branch position table of :doc:`architecture` (8PSK, Branch positions). A
partial kept wrongly therefore shows in the result of cycle 1. States above
``SRG_PSK8_STATES`` must hold their values.

The frame checker sizes the frame from ``NB`` and ``ZDIV`` at the pass start.
Code ``i`` of symbol ``m`` is position ``3m+i`` in word ``(3m+i)/32``, so a
symbol that straddles two words takes each code from its own word. The
pass-start value of a word is the data of its first read in the pass, taken
only when the pass had not written the word before that read. Pad positions
read as index 15 with sign 0, symbols before the frame as zero and every
other code of a first pass as zero. The prior codes are compared in both
cycles of a step and the context in the first, the cycle that ``srg_cancel``
reads. The comparison is made where the stream uses the codes, so it also
covers the hand-off entries and the boundary copy.

The other checkers keep their share of these rules. The read rules of
``srg_cancel_chk`` hold in both modes, ``mode_at_start`` and ``mode_steady``
of ``srg_eq_chk`` check the mode register, ``srg_regs_chk`` and
``srg_mod_chk`` hold the lock and the slot snapshot of ``MODULATION`` (8PSK
modulation at ingress), and in the top-level tests ``srg_ileave_chk`` bounds
the exchange addresses of both modes by the header. The top-level testbench
binds the checkers of this section as well, so they also run on the 8PSK
frames of the ``tb-psk8*`` tests.

Each new assertion was seen to fail on a deliberate test bug, planted in a
throwaway copy of the RTL under ``build/`` and run with ``make
test-eq-reduced-sim`` or the top-level test named below. The copies are not
kept in the repository.

============================================================  ==================  ==============================================
Deliberate test bug                                           Test                New assertions that failed
============================================================  ==================  ==============================================
``srg_acs_psk8_state`` drops the partial in cycle 1           ``eq-reduced-sim``  ``a_select_five``
``srg_acs_psk8_state`` loads the metrics in cycle 0           ``eq-reduced-sim``  ``a_select_hold``, ``a_select_five``
``srg_acs_fold`` keeps the larger candidate                   ``eq-reduced-sim``  ``a_select_gap``, ``a_select_spread``,
                                                                                  ``a_select_five``
``srg_bcjr_psk8`` fetches one group past the frame            ``eq-reduced-sim``  ``a_slot_words``, ``a_read_words``,
                                                                                  ``a_prior_start``, ``a_context_start``
``srg_bcjr_psk8`` reads word ``N/32`` in place of pad codes   ``eq-reduced-sim``  ``a_read_words``, ``a_prior_start``
``srg_bcjr_psk8`` writes word ``N/32``                        ``eq-reduced-sim``  ``a_write_no_pad``, ``a_write_returned``,
                                                                                  ``a_write_codes``
``srg_bcjr_psk8`` issues no exchange read                     ``eq-reduced-sim``  ``a_prior_known``, ``a_select_five``
Pad code of index 14                                          ``eq-reduced-sim``  ``a_prior_start``
Context symbols in reverse order                              ``eq-reduced-sim``  ``a_context_start``
Engine 0's last warm-up rereads words that engine 1 wrote     ``eq-reduced-sim``  ``a_prior_start``, ``a_context_start``
A word is written when position 1 is in, not position 0       ``eq-reduced-sim``  ``a_write_returned``
Codes 1 and 2 swapped when a symbol wraps from position 31    ``eq-reduced-sim``  ``a_write_codes``
``u_llr1`` takes its mode from ``eq_psk8``                    ``eq-reduced-sim``  ``a_pass_mode``, ``a_write_returned``,
                                                                                  ``a_write_codes``
``srg_top`` inverts the slot's bit into ``eq_psk8``           ``tb-smoke``        ``a_mode_of_pass``
============================================================  ==================  ==============================================

With the bug that issues no read, the branch metrics take unknown a-priori
codes, so ``a_select_five`` also fails on unknown metrics. When the warm-up
rereads the words in place of the boundary copy, ``a_read_unwritten`` and ``a_reread_same`` of ``srg_cancel_chk``
fail as well.

8PSK step order and aborts
--------------------------

Four assertions require that cycle 0 of an 8PSK step is followed at once by
its cycle 1. An abort in cycle 0 ends the step there (:doc:`architecture`,
8PSK stream schedule), so each assertion lets a cycle 0 go without its cycle
1 exactly when the drop of its own unit is asserted in that cycle 0.

========================  ===========================  ============================================
Assertion                 Checker, bound into          Drop term, read with cycle 0
========================  ===========================  ============================================
``a_second_cycle``        ``srg_bcjr_psk8_chk``,       ``eq_abort`` or ``rst_n`` low, which clear
                          ``srg_bcjr_psk8``            the group information at the next edge
``a_second_follows``      ``srg_cancel_step_chk``,     The unit's own reset (``unit_rst_n``)
                          ``srg_cancel``
``psk8_second_cycle``     ``srg_bmu_step_chk``,        The unit's own reset (``unit_rst_n``)
                          ``srg_bmu_pipe``
``fold_pair``             ``srg_eq_fold_chk``,         The unit's own reset (``unit_rst_n``)
                          ``srg_acs_fwd``,
                          ``srg_acs_bwd``
========================  ===========================  ============================================

The drop term is part of the antecedent, not of ``disable iff``. The
simulator reads the condition of ``disable iff`` after the clock edge, so a
one-cycle abort registered with cycle 0, as ``srg_loop`` drives it, was not
seen there, and the 8PSK abort tests of the top level failed. In a small
test of both simulators, Verilator disabled the same attempt. The unit
testbenches drive ``eq_abort`` at the falling edge, where both simulators
see it with cycle 0, so they did not show the difference.

A deliberate test bug in a throwaway copy under ``build/`` drops cycle 1 of
step 5 of every group in ``srg_bcjr_psk8``, with no abort. ``make
test-eq-reduced-sim`` on that copy failed in its first 8PSK pass, before any
8PSK abort of the test, with ``a_second_cycle`` (110 times),
``a_second_follows`` (110), ``psk8_second_cycle`` (110) and ``fold_pair``
(54 in the forward and 56 in the backward recursions), along with the
output comparisons. The Verilator image of ``make test-eq-reduced-vl`` on
the same copy, run with ``+test=psk8``, which aborts no pass, failed the same
four. The copy is not kept in the repository.

The other assertions of these checkers that look at more than one cycle do
not need the drop term. You can check each against the rule that the unit
reset of an abort in cycle A acts at the edge that ends cycle A, so every
value sampled in cycle A or before it is the value of the running pass. The
assertions that read one cycle of the unit's own signals are not listed.

=============================================  ==========================  ==============================================
Assertions                                     Checkers                    Why an abort in the antecedent cycle is safe
=============================================  ==========================  ==============================================
``a_first_cycle``, ``psk8_first_cycle``,       ``srg_bcjr_psk8_chk``,      The consequent is in the antecedent cycle or
``a_first_precedes``, ``a_mode_steady``,       ``srg_bmu_step_chk``,       the one before it (``$past``, ``$stable``),
``fold_order``, ``fold_mode``,                 ``srg_cancel_step_chk``,    which the reset has not yet reached
``store_order``, ``ext_range``, ``busy_rise``  ``srg_llr_step_chk``,
                                               ``srg_eq_*_chk``
``busy_after_start``, ``mode_at_start``,       ``srg_eq_chk``              The antecedent already requires
``mode_steady``                                                            ``!eq_abort``
``done_pulse``, ``idle_after_done``,           ``srg_eq_chk``              ``abort_no_done`` keeps ``eq_done`` out of
``idle_after_abort``                                                       the abort cycle, and an abort only lowers
                                                                           ``eq_busy``
``a_select_hold``                              ``srg_psk8_select_chk``     The metric registers have no reset, and
                                                                           cycle 0 holds them, so the metrics of the
                                                                           next cycle follow from cycle 0 alone
``a_second_after_first``,                      ``srg_llr_step_chk``,       The checker's own registers clear on the
``a_first_after_second``, ``a_select_five``,   ``srg_psk8_select_chk``,    unit's ``rst_n``, on ``eq_abort`` or on a
``a_select_gap``, ``bank_swap``,               ``srg_eq_*_chk``,           low ``busy`` in a clocked block, which
``bank_hold``, ``table_run``,                  ``srg_bcjr_psk8_chk``,      reads it at the same edge as the unit
``a_descending``, ``a_pass_mode``              ``srg_psk8_pass_chk``
Every assertion                                ``srg_cancel_chk``,         The state is kept per pass and cleared at the
                                               ``srg_psk8_frame_chk``      next pass start, and every assertion is
                                                                           checked in one cycle
=============================================  ==========================  ==============================================

``psk8_abort_sweep`` (section "8PSK in mixed traffic") puts the
aborts where these antecedents are. A throwaway probe under ``build/``, not
kept in the repository, counted the cycles in which the unit reset of an
abort met them in ``make test-tb-psk8_abort_sweep`` and
``make test-tb-psk8_abort_sweep-reduced``. Both runs passed with no assertion
failure.

=========================================================  ==========  =============
Antecedent met by the abort                                Full build  Reduced build
=========================================================  ==========  =============
8PSK cycle 0 without a clear, forward recursions           6           6
8PSK cycle 0 without a clear, backward recursions          4           5
8PSK cycle 0 entering an LLR unit                          4           5
8PSK cycle 1 entering an LLR unit                          3           4
A step held in a cancellation front end                    26          35
``eq_done`` or ``eq_start`` in the abort cycle             0           0
=========================================================  ==========  =============

The test also shows the gap that the drop term closes. With the four
step-order assertions put back in a throwaway copy under ``build/`` to their
form without it, the reduced build of ``psk8_abort_sweep`` failed with 46
assertion failures and no other error: ``a_second_cycle`` (12),
``a_second_follows`` (12), ``psk8_second_cycle`` (11) and ``fold_pair``
(11).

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

The pair context is QPSK only, so ``a_context_read`` and
``a_context_value`` are gated off in 8PSK, and the read and write rules hold
in both modes. The 8PSK context codes are compared by the ``eq-*``
testbench and by ``srg_psk8_frame_chk`` (8PSK checkers). The checker keeps the data of every exchange read of the pass, which is the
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

The same run then takes ``srg_cancel`` through 8PSK. Each step is driven as
two cycles with ``SRG_EQ_TAG_HALF`` 0 and 1, and both output cycles must
carry the same cancelled sample. The testbench forms that sample from the
formula of :doc:`algorithm` (8PSK cancellation) with the soft symbols of the
model's ``srg_dpi_psk8_soft``, and it compares the soft symbols that the
unit's digits of each context stand for with the same function. The second half carries the step's
sample and context, or random data that the unit must ignore. The 8PSK
cases are every code in each of the 15 code positions on taps at the rails,
pads (code index 15, sign 0) in the last one or two codes of a symbol, taps
and ``h_L`` at -128 and 127 in four patterns with codes at +-31 and samples
at both rails, one tap of 32 or -32 against every sample, and random steps
with bubbles, tap loads and a reset. The run fails unless every code, both
limits of each component and both extremes of each of the ten tap fields
were reached in 8PSK too. It ends with QPSK steps after the 8PSK ones.

The 8PSK references need the model's DPI layer, so the cancellation tests
link the whole model. ``CANCEL_MODEL`` names the folder of the model
sources (``dv/model`` by default).

The cover points of cancellation are:

================================  ==================================================
Cover point                       Case
================================  ==================================================
``cov_cancel_backward_boundary``  A backward step on the lowest word of window 1 or
                                  above, at an offset below ``L+4``, where part of
                                  the context comes from the hand-off
``cov_cancel_engine1_warmup``     A step of engine 1's forward warm-up
``cov_cancel_engine_boundary``    A backward warm-up step of engine 0's last window
                                  on a later pass, whose context comes from the
                                  boundary copy
``cov_cancel_sample_limited``     ``sample_limited`` high in any stream
================================  ==================================================

The first three count a step only when the pass's extra taps in the stream's
front end (``extra_reg``) and the step's context are nonzero and the
cancelled sample (``m_sample``) differs from the input sample (``s_sample``)
of ``SRG_CANCEL_LAT`` cycles before. A hit therefore shows that cancellation
changed a sample at that step. These three are bound into ``srg_eq``, which
sees the pass control and all four front ends, and are counted in the
equalizer unit runs and the top-level runs. ``cov_cancel_sample_limited`` is
bound into ``srg_cancel`` and is also counted in the front end unit run.

Tap estimation
--------------

``pilot-*`` runs ``srg_pilot`` alone (``dv/unit/pilot``) and compares every
estimate with the model's ``srg_dpi_estimate`` and ``srg_dpi_est_word``. The
testbench also computes the estimate once more from the formula of
:doc:`algorithm` and fails when the model differs from it. Inputs change at
the falling edge and outputs are checked at the rising edge, so an abort in
the cycle of ``est_valid`` is seen. ``est_valid`` must be high exactly two
cycles after ``pilot_last``, with the slot, mode and tag of its preamble and
the model's taps, extra taps and ``SAT``, and low in every other cycle after
the first reset. An abort in the cycle of ``pilot_last`` or in the two cycles
after it drops the estimate, and so does a reset in the cycle of
``pilot_last`` or the next. With reset only in the cycle of ``est_valid``,
either outcome is accepted (:doc:`architecture`, Tap estimation). Outside a
transfer the sample, ``pilot_first`` and ``pilot_last`` are random, and
outside a preamble so are the frame's sequence, periods, mode, slot and tag.

=================  ==================================================================
Part               Stimulus
=================  ==================================================================
``periods``        Every ``M`` in every mode, on the reset sequence and random ones
``back_to_back``   Runs of five preambles, each ``pilot_first`` in the cycle after
                   the ``pilot_last`` before it, with and without gaps
``gaps``           Idle cycles within preambles, also right after the first sample
                   and before the last
``short``          Preambles cut after 1, 7, 8, 9, ``P/2`` and ``P-1`` samples, each
                   followed by a full one at once or after idle cycles
``abort``          Abort in every cycle from three before the last pilot to four after
                   it, in mid-preamble, in a gap and with the unit idle
``reset``          Resets of one and three cycles in mid-preamble, in the cycle of the
                   last pilot and in each of the three after it
``sequences``      The reset sequence, its cyclic shifts and quarter turns, zero,
                   constant and random sequences
``rails``          Samples at the rails, and channels whose taps pass the 8-bit range
``random``         1,500 preambles that mix all of the above
=================  ==================================================================

Samples are random words, rail values, or the output of a channel of taps 0
to ``L+4`` driven by the pilot symbols. The test fails unless every ``M``,
mode and slot gave an estimate, components were limited at -128 and at 127
and met both values exactly, sequences with and without perfect
autocorrelation were published, and estimates followed a back-to-back start,
gaps, a cut, an abort and a reset. A run covers about 142,000 cycles and
takes under 2 s in the simulator (``make test-pilot-full-sim``). The
Verilator runs took 30 to 46 s, most of it the build.

The top-level tests of estimation errors and boundaries run on both builds.
Every decoded frame is compared bit for bit with the model, which decodes it
with the taps of its mode, and the estimate registers are read by the read
rule of :doc:`interface`. Where the specification allows either outcome, the
count may take either value, and the words must then be those of the
estimate counted last.

=================  ==================================================================
Test               Case
=================  ==================================================================
``pilot_slots``    Frames A, B and C in the three slots and D's descriptor waiting
                   while A ends: ``tlast`` on A's first data sample in modes 2 and 3
                   with ``M = 1``, on its last pilot, and inside its preamble. B's
                   preamble starts in the cycle after A's ``tlast``, and A's estimate
                   is read while it runs.
``pilot_reject``   Results 4, 1 and 2 on frames that carry a preamble
``pilot_abort``    Abort in mid-preamble, and abort writes that complete from before
                   the last pilot sample to two cycles past the 4-cycle window
``pilot_reset``    Reset in mid-preamble with an APB write and a descriptor offered in
                   the first cycle after it, resets one to three cycles after a last
                   pilot, and the reset values of ``ISI_EST``, ``PILOT_SEQ`` and the
                   estimate registers
``pilot_regs``     Writes to ``ISI_EST`` of a valid profile refused, ``PILOT_SEQ``
                   written while frames are admitted and in the cycle in which a
                   descriptor is taken, the sequence 0x0123ABCD, whose
                   autocorrelation is not perfect
``pilot_sat``      Saturated estimates from frames built with ``--rails``, at noise
                   scale 255, in modes 2 and 3
=================  ==================================================================

In ``pilot_slots`` D's profile sends no preamble, and the test fails unless
the model decodes D differently with A's estimate, so a write of A's
estimate into D's taps cannot pass unseen. It also fails unless B's first
sample follows A's ``tlast`` in the next cycle. ``pilot_abort`` queues the
last pilot sample at a falling edge and moves the abort write across it one
cycle at a time. An abort that completes in the cycle before the last pilot
holds that sample back a cycle, so the sweep reaches offsets -2 and 0 to 6
but never -1. The test fails unless it reached every offset from 0 to 4, one
before and one after. The abort in mid-preamble ends that frame and the
admitted frame behind it, which has no samples yet. Each of the eight sweep
steps ends its one frame, which is still owed most of its data samples and
fails the test if it has taken its last sample. The test therefore expects
10 frames aborted. ``pilot_reset`` drives its late resets at a falling edge
in the same way and requires offsets 1 and 2. ``pilot_regs`` offers a
descriptor from the access cycle of a ``PILOT_SEQ`` write (the testbench's
descriptor race with ``race_seq`` set), and the descriptor must be taken in
the completion cycle with the old sequence.

Run two at a time with ``make -j2`` of the ``result-tb-pilot_*`` targets on
a shared machine, each full-size test took 6 to 12 s and each reduced one 4
to 8 s, and none ran more than 14,100 cycles.

Tap estimation checks
---------------------

``regs-*`` drives the estimate inputs of ``srg_regs`` directly. It reads the
reset values of ``ISI_EST``, ``PILOT_SEQ`` and the estimate registers, and
checks that the ``PILOT_SEQ`` reset value is the Frank sequence of
:doc:`interface`. It writes ``ISI_EST`` of valid and invalid profiles,
writes ``PILOT_SEQ`` with no wait state, and checks that writes to the
estimate registers are refused. One publication pulse must load every
estimate register at the same edge and step ``EST_COUNT`` by one, pulses in
consecutive cycles count each, and the narrow instance shows ``EST_COUNT``
wrapping to zero. On the reduced build the tap 3 field of ``EST_TAPS_HI``
must read zero. ``srg_regs_chk`` adds assertions on the same rules, so they
also run in the top-level tests.

``srg_pilot_chk`` (``dv/checkers/srg_pilot_chk.sv``) is bound into
``srg_pilot`` by ``dv/tb/srg_tb_bind.sv``, so it runs in the top-level tests
only. Its assertions are:

========================  ===========================================================
Assertion                 Fails when
========================  ===========================================================
``a_publish``             ``est_valid`` is low two cycles after ``pilot_last``
                          although no abort came in those three cycles and no
                          reset in the first two
``a_publish_due``         ``est_valid`` is high in any other cycle
``a_publish_known``       ``est_valid`` is unknown out of reset
``a_inputs_known``        ``pilot_valid`` or ``abort`` is unknown out of reset
``a_sample_known``        A sample's qualifiers or snapshot signals are unknown
``a_first_with_valid``    ``pilot_first`` is high without ``pilot_valid``
``a_last_with_valid``     ``pilot_last`` is high without ``pilot_valid``
``a_no_sample_in_abort``  ``pilot_valid`` is high in an abort cycle
``a_snapshot_stable``     ``pilot_seq``, ``pilot_periods``, ``pilot_mode``,
                          ``pilot_slot`` or ``pilot_tag`` changed between
                          ``pilot_first`` and a later sample of the same preamble
``a_last_in_preamble``    ``pilot_last`` comes with no open preamble
``a_last_at_length``      ``pilot_last`` is not on sample ``P-1`` of its preamble
========================  ===========================================================

A preamble cut short by ``tlast`` has no ``pilot_last``, and the checker
cannot see ``tlast``. A snapshot change is therefore held and fails only
when a later sample of the same preamble arrives.

Estimate hold
-------------

An estimate of taps must reach the frame whose preamble gave it, and never a
later frame in the same slot. ``srg_est_chk`` (``dv/checkers/srg_est_chk.sv``)
checks this and the pilot samples that ingress hands to ``srg_pilot``. It is
bound into ``srg_top`` in the top-level tests and into the flow testbench,
where a stand-in takes the place of ``srg_pilot``. Its assertions are:

======================  ============================================================
Assertion               Fails when
======================  ============================================================
``a_pilot_transfer``    A pilot sample comes without a sample transfer, or for a
                        frame whose estimation is off
``a_pilot_flags``       ``pilot_first`` or ``pilot_last`` is high without
                        ``pilot_valid``
``a_pilot_first``       ``pilot_first`` is not on the first pilot sample after a
                        ``tlast``, a ``pilot_last`` or an abort
``a_pilot_last``        ``pilot_last`` is not on pilot sample ``P - 1``
``a_pilot_snapshot``    The sequence, period count, mode, slot or tag changes
                        within one preamble
``a_est_after_last``    ``est_valid`` comes other than two cycles after
                        ``pilot_last``, with its slot and mode, or in an abort cycle
``a_est_published``     ``est_valid`` is missing two cycles after ``pilot_last``
                        with no abort in those three cycles
``a_est_in_ingress``    An estimate in mode 2 or 3 names a slot with no estimate
                        owed, or whose frame has left ingress
``a_fill_held``         A fill leaves for a slot whose estimate is owed
``a_rej_held``          A rejection leaves for a slot whose estimate is owed
``a_taps_written``      The taps of the slot differ from the estimate after a
                        mode 2 or 3 write
``a_extra_written``     The extra taps differ from the estimate after a mode 3
                        write
``a_taps_owned``        The taps of a slot change with no admission and no
                        estimate write
``a_extra_owned``       The extra taps of a slot change with no admission and no
                        mode 3 write
======================  ============================================================

An estimate is owed from the cycle after ``pilot_last`` up to the
``est_valid`` cycle, or until an abort. ``flow-preamble`` and
``flow-preamble-reduced`` drive ingress with frames of every mode and period
count and with ``tlast`` in the preamble, on the last pilot sample, on the
first data sample and after it. They include the case in which three slots
are taken, a fourth descriptor waits, and the oldest frame is rejected at its
first data sample, so the waiting frame takes its slot. The test fails unless
at least two rejections leave in the cycle after their frame's estimate. The
estimator stand-in returns random taps, and the test compares each slot's
taps at the start of its equalizer pass with the estimate or the profile, by
mode.

With the rejection hold taken out of a copy of ``srg_ingress``, a deliberate
test bug, ``flow-preamble`` fails on ``a_rej_held`` and ``a_est_in_ingress``,
and the ``ingress`` task of the flow proof finds a counterexample at step 35.

The cover points of tap estimation are:

================================  ==================================================
Cover point                       Case
================================  ==================================================
``cov_est_published_mode1``       ``est_valid`` in mode 1
``cov_est_published_mode2``       ``est_valid`` in mode 2
``cov_est_published_mode3``       ``est_valid`` in mode 3
``cov_est_saturated``             ``est_valid`` with ``est_sat``
``cov_pilot_complete_m1``         ``pilot_last`` with ``PERIODS`` 0 (``M = 1``)
``cov_pilot_complete_m2``         ``pilot_last`` with ``PERIODS`` 1 (``M = 2``)
``cov_pilot_complete_m4``         ``pilot_last`` with ``PERIODS`` 2 (``M = 4``)
``cov_pilot_complete_m8``         ``pilot_last`` with ``PERIODS`` 3 (``M = 8``)
``cov_pilot_back_to_back``        ``pilot_first`` in the cycle after the ``tlast``
                                  of a frame whose preamble was complete
``cov_pilot_first_after_last``    ``pilot_first`` in the cycle after ``pilot_last``,
                                  where the frame before ended on its last pilot
``cov_pilot_cut_short``           ``tlast`` on a pilot sample before the last
``cov_pilot_tlast_on_last``       ``tlast`` on the last pilot sample
``cov_est_write_rejected``        ``est_valid`` in mode 2 or 3 while the frame's
                                  rejection waits in ingress, so the write has no
                                  effect
``cov_est_write_aborted``         An abort while an estimate of mode 2 or 3 is
                                  owed, which drops the write
``cov_est_hold_reject``           A rejection held back by the hold in a cycle in
                                  which it would otherwise leave
``cov_est_hold_fill``             A fill held back by the hold in a cycle in which
                                  it would otherwise leave
================================  ==================================================

They are bound into ``srg_top`` as ``srg_cover_est`` and read the hold, the
waiting fill and rejections and the frame end inside ``srg_ingress``, so only
the top-level runs count them. A rejection counts as held only when no
rejection of a lower slot would go out first, and a fill only when its
profile copy is over. ``cov_pilot_cut_short``, ``cov_pilot_tlast_on_last``,
``cov_pilot_first_after_last``, ``cov_est_write_rejected`` and
``cov_est_hold_reject`` need a frame that ends inside its preamble, on its
last pilot or on its first data sample, which only ``pilot_slots`` sends.

The hold cannot delay a fill in the block. An estimate is owed only in the
two cycles after ``pilot_last``, and the fill of the same frame comes at
least 32 data samples later. ``cov_est_hold_fill`` is therefore listed in
``dv/known_issues.txt``, and the fill arm of the hold runs in no simulation.

8PSK modulation at ingress
--------------------------

``srg_regs_chk`` checks the lock of ``MODULATION`` in every ``ISI_EST``
word: ``a_est_mod_refused`` fails when a write to ``ISI_EST`` of a valid
profile completes without ``PSLVERR``, and ``a_est_mod_lock`` when such a
write changes the profile's ``MODULATION``. ``a_est_ctrl_reset`` and
``a_est_ctrl_write`` cover the field with the rest of the packed control.

``srg_mod_chk`` (``dv/checkers/srg_mod_chk.sv``) is bound into
``srg_ingress`` by the bind at the end of its file, so it runs in the flow
testbench and in the top-level tests, which list the file. Its assertions
are:

=======================  ============================================================
Assertion                Fails when
=======================  ============================================================
``a_mod_reset``          A slot's modulation snapshot is not QPSK after reset
``a_mod_admit``          A slot's modulation snapshot differs from the
                         ``MODULATION`` of the descriptor's ISI profile at
                         acceptance
``a_mod_steady``         A slot's modulation snapshot changes in any cycle other
                         than the one after an acceptance into the slot
``a_psk8_count_ready``   Data sample 3 or later of an 8PSK frame is stored while
                         the symbol count of its slot is still in the pipeline
``a_psk8_count``         The count register of the head slot differs, at such a
                         sample, from ``S - 1 = ceil(N/3) - 1`` of the slot's
                         header snapshot, computed in the checker by a division
=======================  ============================================================

``regs-*`` writes ``MODULATION`` alone and beside the other fields of
every profile, reads it back and from the packed control, makes two
profiles valid, one with each modulation, and writes each with the other
value, which must return ``PSLVERR`` and change no field while the invalid
profiles take the write. Clearing the valid bits frees the field again, and
a reset clears it.

``flow-psk8``, ``flow-psk8-reduced`` and ``flow-vl-psk8`` run ingress with
four codes whose 8PSK ``S`` is 22, 43, 32 and 374, so ``S mod 16`` is 6,
11, 0 and 6, the three values that occur, and with one QPSK and three 8PSK
ISI profiles, one without a preamble and two with one. Every code and
profile is sent at ``P + S - 1``, ``P + S`` and ``P + S + 1`` samples, first
with no gaps and then with gaps, then eight rounds of random controls,
lengths, gaps and aborts, in which every other round also flips the
``MODULATION`` of a profile under live frames. The testbench computes ``S``
as ``ceil(N/3)`` by a division, expects result 3, a fill or result 4 by the
length, and checks every slot word that the equalizer stand-in reads: the
samples of the frame up to ``S - 1`` and zeros after it in the last word.
The test fails unless fills of all three ``S mod 16`` values and short and
long 8PSK frames with and without a preamble occur. The QPSK frames of the
flow tests ``random``, ``preamble`` and ``abort`` and of the top-level tests
``smoke``, ``reject``, ``pilot_slots``, ``abort`` and ``short`` were traced
at the ingress outputs
(every slot write with its data, admission, fill, rejection, pilot sample
and ready) and match main cycle for cycle.

With the snapshot written from the wrong bit for one slot, a deliberate
design bug, ``flow-psk8`` fails on ``a_mod_admit``, and with the constant
43,691 changed to 43,600 it fails on ``a_psk8_count``. With ``ISI_EST``
writable while its profile is valid, ``regs-sim`` fails on
``a_est_mod_refused`` and ``a_est_mod_lock``.

Exchange codes
--------------

The exchange contexts hold codes, so ``ileave-*`` writes and reads random
codes on both ports, never a negative zero. ``dec-*`` writes the channel
codes of each pass through the equalizer port. The model's
``srg_xc_code(SRG_XC_FROM_EQ, v)`` makes them from the channel values, and
``srg_dec_pass`` runs on their expansions, as the lanes read them. The test
then reads every code back and compares it with
``srg_xc_code(SRG_XC_FROM_DEC, e)`` of the model's extrinsic value ``e``,
bit for bit, so an unknown bit fails as well.

``srg_xcode_chk`` (``dv/checkers/srg_xcode_chk.sv``) is bound into
``srg_ileave``. At the write port of each of the eight sub-banks it asserts
that no code of a written word is a negative zero (sign set, index zero),
with one assertion for each side (``a_eq_no_negative_zero``,
``a_dec_no_negative_zero``). That search reads an unknown bit as 0, so
``a_write_data_known`` asserts that every bit of a word written to a
sub-bank is known, and ``a_write_known`` that the write enables are known.
It runs in the interleaver, decoder and top-level tests. A copy of the
interleaver testbench that writes negative zeros, a deliberate test bug,
fails on both assertions.

``srg_xcode_ref_chk`` (``dv/checkers/srg_xcode_ref_chk.sv``) is bound into
``srg_llr``, ``srg_bmu_pipe`` and ``srg_ldpc_dp`` in the top-level tests. In
every cycle it compares each coder's code with ``srg_xc_code`` and each
expander's value with ``srg_xc_expand`` of the model, for the table that the
instance must use, and it fails a written coder input below -31. An
unknown coder input fails in a cycle in which the side writes
(``a_code_known``). An unknown code fails in a cycle in which the unit uses
the expanded value (``a_expand_known``): a window step in ``srg_llr``, a
valid step in ``srg_bmu_pipe``, and in ``srg_ldpc_dp`` the first read of a
rebuilt column, the extrinsic write and the load sweep. Without the checker,
a coder that rounded one tie up, or an expander with one wrong level, passed
the top-level tests, because they see the codes only through the decoded
bits and status words.

The cover points of the exchange codes are declared once, in
``srg_cover_xcode``, whose ``DECODER`` parameter picks the side. ``SIDE``
is ``dec`` for the 32 lane coders of ``srg_ldpc_dp`` (8 in the reduced
build), counted in the cycle of the exchange write, and ``eq`` for the
coders ``u_code_i`` and ``u_code_q`` of each ``srg_llr``, counted in the
cycle in which they code a valid step. That cycle comes one before
``m_valid``, because the codes are registered before the output.

=================================  ==================================================
Cover point                        Case
=================================  ==================================================
``cov_xcode_SIDE_code_zero``       Code 0 written
``cov_xcode_SIDE_code_pQ``         Code +Q written, for every index Q from 1 to
                                   ``SRG_XCODE_LEVELS - 1``
``cov_xcode_SIDE_code_nQ``         Code -Q written, for the same indices
``cov_xcode_SIDE_tie``             A coder input whose magnitude lies exactly
                                   halfway between two neighbouring magnitudes of
                                   the side's table
``cov_xcode_SIDE_saturated``       A coder input of magnitude 31
=================================  ==================================================

With 4-bit indices this gives 33 points for each side. Only the indices of
the build's code width are declared, so a 3-bit index would leave out the
points for 8 to 15. A tie needs an even sum of two neighbouring magnitudes,
which the tables of ``srg_defs.vh`` give at 8, 10, 12, 14, 23 and 28 for
``SRG_LAMBDA_E`` and at every odd magnitude from 1 to 27 for
``SRG_LAMBDA_D``. The decoder points are also counted in the decoder unit
runs of ``make coverage``.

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
``dv/known_issues.txt`` with the message of the decoder pass check at 8,251
cycles. A failure of any other check of that run fails ``make test``.

==========================  =============================  =============================  ==============================  ==============================
Figure                      ``t10240``                     ``t10240``, cancelling         ``t10240``, preamble            ``n16384``
==========================  =============================  =============================  ==============================  ==============================
Make target                 ``test-tb-throughput``         ``test-tb-cancel_throughput``  ``test-tb-pilot_throughput``    ``test-tb-throughput-n16384``
Tap set                     ``ftn070_m3``                  ``ftn050_m3``                  ``ftn070_m3``, mode 3, M = 8    ``ftn070_m3``
Frames                      5                              4                              5                               12
Input rate, whole run       one sample per 3.19992 cycles  one sample per 3.19990 cycles  one sample per 3.19992 cycles   one sample per 3.19998 cycles
Input rate, after the fill  one sample per 3.20000 cycles  one sample per 3.20000 cycles  one sample per 3.20001 cycles   one sample per 3.199997 cycles
Input stalled               1 cycle                        1 cycle                        1 cycle                         22,087 cycles
Largest source backlog      0 samples                      0 samples                      0 samples                       1,726 samples
Decoder busy, after fill    60.2 %                         57.3 %                         59.3 %                          96.1 %
Equalizer pass              3,112 cycles                   3,112 cycles                   3,112 cycles                    4,840 cycles
Decoder pass, first         2,164 cycles                   2,164 cycles                   2,164 cycles                    4,657 cycles
Decoder pass, middle        2,746 cycles                   2,746 cycles                   2,746 cycles                    6,197 cycles
Decoder pass, final         3,651 cycles                   3,651 cycles                   3,651 cycles                    8,251 cycles
Last sample to status word  27,202 cycles (2.66 N)         27,202 cycles (2.66 N)         27,638 cycles (2.70 N)          57,951 cycles (3.54 N)
==========================  =============================  =============================  ==============================  ==============================

Every run takes frames at 4 outer by 2 inner iterations with no early stop,
and the status word figure is the worst frame's. The equalizer pass,
decoder pass, whole-run rate and status word figures of the three
``t10240`` columns were measured again on main after release 1.3, where the
branch metric pipeline is one cycle longer, and the ``n16384`` column on
the RTL of release 1.4. The other rows of the ``t10240`` columns come from
earlier runs that were not repeated. The figures after the fill
count from the last sample of the first third of the frames (frame 1 of 4 or
5, frame 4 of 12) to the last sample of the run. The decoder's busy share is the
share of those cycles in which a decoder pass runs. The source offers one
sample every 3.2 cycles on average and makes up a stall by offering a sample
every cycle until it is back on schedule. Its backlog is the number of samples
by which it fell behind that schedule.

With a preamble of 8 periods a frame holds 5,256 samples, whose time at the
line rate (16,819.2 cycles) is not a whole number of cycles. The count of
samples after the fill can then fall one short of the line rate on the cycle
grid alone, which gives the 3.20001 above, and the test allows that one
sample. The samples of the preamble count in every rate figure.

At ``N = 16,384`` the input stalls for one cycle in frame 0 and not again
before frame 5 (the sixth). From then on it stalls 5,521 to 5,522 cycles in
every second frame, which puts the source up to 1,726 samples behind, and it
catches up before the next stall. The rate after the
fill therefore meets one sample every 3.2 cycles only for a source that can
hold about 1,700 samples and then deliver them faster than the line rate. The
four decoder passes of a frame take 25,302 cycles together, against 26,214
cycles of input at the line rate.

``tb-start-state`` runs the early and throughput tests from an x start and
from random starts with seeds 2, 3 and 4. Every pass must take the same
number of cycles in every run, and every frame must leave with the same
result, which each run also checks against the model. The 58 passes of the
two tests give identical lengths in all four runs.

``make sram`` elaborates the full size with slang and adds up ``DEPTH``
times ``WIDTH`` of every ``srg_ram_1p`` and ``srg_ram_1r1w`` instance. A
one-port wrapper counts once, without the two-port wrapper inside it, and
arrays that a wrapper keeps in flip-flops count as well. The target prints
the instance path, organization, bits and macros of each memory, then the
total, which must not exceed the specification's limit. It fails if the
elaboration reports an error, if its dump cannot be read, if it finds no
wrapper or cannot read the size of one, or if a macro sits outside every
wrapper. An array written outside the wrappers is not counted. ``make lint``
runs it, which adds about 5 seconds. You can count the reduced build with
``make sram SRAM_BUILD=reduced``, which prints the total without a limit.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal``. Yosys takes
only immediate or one-expression clocked assertions, so each property is also
written as concurrent SVA in a bound checker that runs in simulation.

==========  ================================================  ========================
Proof       Property                                          Method
==========  ================================================  ========================
``modulo``  12-bit modulo compare equals the true compare     k-induction, depth 2,
            under the spread bound, spread bound of the       PDR for the 8PSK single
            recursion for memory 1 and 2, the RTL's           state step
            compare-and-select picks the true minimum,
            the 8PSK five-way select and both cycles of
            the 8PSK fold at memory 1 and 2, both
            cycles of the recursions' 8PSK state
            (``srg_acs_psk8_state``) at memory 1 and 2,
            the 8PSK spread bound at memory 1 and 2
            (single state and row form)
``flow``    Each admitted tag leaves once, in admission       k-induction, depth 3,
            order, slot and context ownership, estimates      covers to depth 12 to 72
            only for slots still in ingress, wait bound of
            the oldest frame, on the three units together
            and on each alone, the 8PSK frame length in
            ingress
``hazard``  No posterior word is read while a write to it is  1-induction in four
            owed, nor written when none is owed, for every    tasks, and a cover
            legal profile of a small size                     to depth 30
==========  ================================================  ========================

The task ``modulo/spread_psk8_m1`` (the whole radix-8 recursion of memory 1
from equal metrics) did not decide within ``FORMAL_TIMEOUT`` (1,800 s). Its
base case passes and its induction step stays with the solver. It is
therefore not a default task of ``modulo.sby``, so ``make formal`` does not
run it, and it is listed as a known issue. Make has a rule only for the
default tasks, so you run it with ``make formal-task-modulo.spread_psk8_m1
FORMAL_TASKS=modulo.spread_psk8_m1``. The same bound follows from ``local_psk8_m1``, because at
memory 1 every state has all eight states as its sources.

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
output. ``joint_cover_long``, ``joint_cover_late`` and ``joint_cover_twice``
show the same for long frames and for decoded frames of one and of two outer
passes, from a steady source of frames of one length with no abort. They
check only from the step set by ``skip`` (36, 61 and 67), because proving
that no earlier step reaches the output takes far longer. The skips of
``joint_cover_late`` and ``joint_cover_twice`` are the first steps at which
their covers are reached, so each of them checks its cover at one step. When
both covers were one task that checked from step 56, it spent most of its
time on the steps where neither was reached.

The estimation control of every ISI profile is free in every cycle, so
frames carry preambles of every mode and period count (``P`` from 24 to
136). Only ``joint_cover_late``, ``joint_cover_twice`` and
``joint_cover_long`` keep estimation off, because their steady source sends
frames of one length. ``srg_pilot`` is replaced by a stand-in that keeps its timing: ``est_valid`` two cycles after
``pilot_last`` with the slot and mode of that sample, dropped by an abort in
either of the two cycles or by reset, and free taps. The correlator's
accumulators have no bearing on the flow properties and would only enlarge
the state, and the timing that the stand-in assumes is checked in every
simulation by ``a_est_after_last`` and ``a_est_published`` of
``srg_est_chk`` (Estimate hold). ``joint`` also proves that every estimate
names a slot that ingress still owns, with invariants that tie the owed
estimate to the stand-in, the preamble counter and the head frame.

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

The tasks ``egress_ind``, ``loop_ind`` and ``ingress`` prove each unit alone
by k-induction of depth 3, with the rules of its neighbours as assumptions.
They add the properties that only one unit has, such as held output words,
rejection results and pass flags, and they do not prove the three units
together. ``ingress`` follows each frame's preamble in its reference: every
pilot sample with its first and last marks, slot, mode and period count,
result 3 for a ``tlast`` in the preamble or on its last sample, no data
sample stored before the preamble ends, no fill or rejection of a slot while
its estimate is owed, and no estimate write without one. The modulation of
each ISI profile is free as well, and an 8PSK frame of the smallest code
ends after ``S = 22`` samples (``ceil(64 / 3)``), a QPSK frame after 32.

The helper invariants of ``ingress`` (``INGRESS_INVARIANTS`` in
``dv/formal/flow/ingress_formal.sv``) tie the reference to the queue, drop
count, head position, preamble counter, pending hand-offs and profile copy
of the unit. For the 8PSK symbol count they state that each of its three
stages holds the value for the slot it carries (the header, ``NB ZDIV = 2``
words, and ``S = 22``), that the count register of a slot holds either its
reset value or ``S - 1``, and that an 8PSK head frame whose register is not
yet written has taken no more samples than the stage its count has reached.
They are assertions of the same task and are proved with the others, so no
property rests on an assumption. The harness takes one code, so the count is
proved for ``N = 64`` only. PDR, which proved this task before the
invariants, took about 650 s in ``make formal-task-flow.ingress`` on a quiet
machine once the symbol count was added, against about 160 s before.

``make formal`` and ``make formal-flow`` run the default tasks three at a
time on a machine of eight cores or more and two at a time on a smaller one
(``FORMAL_JOBS``). ``make formal`` starts the longest tasks of every proof
first (``FORMAL_FIRST`` in ``dv/formal/tests.mk``), so that no long task is
left to run alone at the end. The table gives ``flow/ingress`` and every
task that takes more than 30 s, each run alone by
``make formal-task-PROOF.TASK`` on a shared 8-core machine with a load
average of 10 to 22. Processor time is the figure that SymbiYosys reports,
and the time alone varies by up to a factor of two with the load.

==============================  =======================  ==========  =========
Task                            Method                   Time alone  Processor
==============================  =======================  ==========  =========
``flow/ingress``                k-induction, depth 3     20 s        17 s
``flow/joint_cover_twice``      cover, step 67           70 s        46 s
``flow/joint_cover_late``       cover, step 61           42 s        25 s
``flow/joint_cover_long``       cover, steps 36 to 47    50 s        29 s
``flow/joint``                  k-induction, depth 3     35 s        18 s
``flow/progress``               k-induction, depth 3     37 s        26 s
``hazard/owed``                 1-induction              161 s       107 s
``hazard/cover``                cover, depth 30          74 s        71 s
``hazard/flight``               1-induction              46 s        23 s
``hazard/pass``                 1-induction              37 s        18 s
``hazard/front``                1-induction              36 s        18 s
``modulo/local_psk8_m1``        k-induction, depth 2     192 s       191 s
``modulo/local_psk8_m2``        PDR                      60 s        59 s
``modulo/state_psk8_m1``        k-induction, depth 2     81 s        80 s
``modulo/state_psk8_m2``        k-induction, depth 2     78 s        76 s
``modulo/fold_psk8_m2``         k-induction, depth 2     67 s        66 s
``modulo/fold_psk8_m1``         k-induction, depth 2     53 s        52 s
``modulo/row_psk8_m2``          k-induction, depth 2     59 s        31 s
``modulo/spread_m1``            k-induction, depth 2     46 s        39 s
==============================  =======================  ==========  =========

Every other default task took 1 to 21 s alone. The default tasks took about
940 s of processor time in all. The whole ``make formal FORMAL_JOBS=2``
run took 561 s with a load average of 13 to 16, and 998 s of processor time
by ``time``. Every task passed, and the longest was ``hazard/owed`` (117 s).

Before, ``ingress`` was proved by PDR and one ``joint_cover_late`` task
checked both pass counts from step 56. In the run of ``.ci/run`` on the 8PSK
tree, beside ``make coverage``, they took 1,497 s and 502 s. Run alone by
``make formal-task-flow.ingress`` at a load average of 13 to 23, ``ingress``
ran out of ``FORMAL_TIMEOUT`` (1,800 s), and the old ``joint_cover_late``
took 999 s (514 s of processor time). With k-induction from Bitwuzla the two
``local_psk8`` tasks took 192 s and 498 s alone (191 s and 273 s of
processor time). By PDR, ``local_psk8_m1`` took 79 s alone (77 s of
processor time) but 880 s in a run of ``.ci/run`` beside ``make coverage``,
so it stays with Bitwuzla, which took 97 s in such a run. Only
``local_psk8_m2`` is proved by PDR.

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
counts as equivalent only if its whole unit, with the fault, is then proved
equal to the original unit (see Equivalence proofs below).

A third draw (``--add 12 --since c929255``) added 12 rows on the lines that
are new or changed since release 1.1, in ``srg_pilot``, ``srg_preamble`` and
``srg_regs``, with ``pilot-full-sim``, ``flow-preamble`` and ``regs-sim`` as
their catching tests.

A fourth draw (``--since 67e02b8``) added 12 rows on the lines that are
new or changed since release 1.2, for the exchange codes. Those lines hold
only one control statement, the threshold count of ``srg_xc_coder``, because
most of the changed lines select bits, and the operators skip index ranges.
The draw was therefore run with ``--add 22``, which asks for 11 rows of each
kind and gave the one control row and 11 data rows. Five rows lie in
``srg_xc_coder`` and ``srg_xc_expander``, whose catching test is
``xcode-full-sim``, and seven in the two functions of ``srg_cancel`` that
fill its table of soft levels at elaboration, caught by
``cancel-full-sim``.

Most lines of the codes still had no row, because their whole expression
is a lane or field select. The draw then gained a second list of operators
for such lines (a neighbouring lane, a moved field, a swapped
concatenation) and took one-line port connections as candidates, which
reach the coder and expander instances. A fifth draw (``--add 18 --since
67e02b8``) added 10 rows, m065 to m074, in ``srg_ileave``,
``srg_bmu_pipe``, ``srg_ldpc_dp``, ``srg_llr`` and ``srg_cancel``, some of
them on connections of coder and expander instances. Only one control line of the release had an
operator left, so one row is control. m067 lies in a branch that only the
reduced build elaborates, so its catching test is ``ileave-reduced-sim``.

The draw then gained a third list of operators, reached only on lines that
the first two do not fit:

* a table macro (``SRG_LAMBDA_E``, ``SRG_LAMBDA_D``) becomes the other table
  of the same field widths, also in a localparam that names a table, as in
  ``srg_cancel``
* a plain name on an input port becomes its sibling, a name of the same type
  and range that differs in one part (``ext_i`` and ``ext_q``)
* a bit select with a constant index takes the bit below
  (``value[LLR_W-1]`` becomes ``value[LLR_W-2]``)

Output connections are left out, because an output moved to another net
drives that net twice, which ``make elab`` refuses. A sixth draw, restricted
as the fifth (``--add 18 --since 67e02b8``), added 9 rows, m075 to m083.
Both control lines of the release already had a row, so all 9 are data.
m076, m079 and m083 put a coder or expander on the other table, m078 and
m082 feed a coder of ``srg_llr`` from the other stream, and the other four
move a lane or entry select in ``srg_cancel`` and ``srg_ldpc_dp``. The draw
did not reach the line of ``srg_xc_coder`` that takes the sign
(``negative``), which the third list fits. The line that forms the code
already holds m054, so m054 is still the only row on the sign of the coder.

Copies of the tree with every instance of one kind on the other table, and
with three faults of the coder's sign, were also run against the exchange
code tests. Each fault was caught as the table below gives, where "all six"
stands for the six ``tb-xcode_*`` tests and "scoreboard" for a bit or status
word that differs from the model. ``xcode-full-sim`` passes every table swap,
because its own instances set their tables.

=============================================  ==========================================================
Fault                                          Failing tests and checks
=============================================  ==========================================================
Coders of ``srg_llr`` on ``SRG_LAMBDA_D``      ``eq-full-sim``, and ``a_code_model`` and the scoreboard
                                               in all six
Expanders of ``srg_llr`` on ``SRG_LAMBDA_E``   ``eq-full-sim``, and ``a_expand_model`` and the
                                               scoreboard in all six
Expanders of ``srg_bmu_pipe`` on               ``eq-full-sim``, and ``a_expand_model`` and the
``SRG_LAMBDA_E``                               scoreboard in all six
Lane expanders of ``srg_ldpc_dp`` on           ``dec-smoke-sim``, and ``a_expand_model`` and the
``SRG_LAMBDA_D``                               scoreboard in all six
Lane coders of ``srg_ldpc_dp`` on              ``dec-smoke-sim``, and ``a_code_model`` and the
``SRG_LAMBDA_E``                               scoreboard in all six
Levels of ``srg_cancel`` from                  ``cancel-full-sim``, ``eq-full-sim``, and the scoreboard
``SRG_LAMBDA_E``                               in ``xcode_cancel``, ``xcode_pilot`` and ``xcode_abort``
Sign always 0                                  ``xcode-full-sim``, ``eq-full-sim``, ``dec-smoke-sim``,
                                               and ``a_code_model`` and the scoreboard in all six
Sign also on index 0 (negative zero)           ``xcode-full-sim``, ``dec-smoke-sim``, and
                                               ``a_code_model`` and ``a_dec_no_negative_zero`` in
                                               all six, with no scoreboard error
Sign from bit 4, in ``negative`` or in the     ``xcode-full-sim``, ``eq-full-sim``, and
code alone                                     ``a_code_model`` and the scoreboard in all six
=============================================  ==========================================================

A negative zero expands to 0 and gives soft level 0, so it changes no
output of the block, and in the top-level tests only the two checkers find
it. With ``SRG_LAMBDA_E`` it cannot
occur, because a magnitude of 1 already codes to index 1, so
``eq-full-sim`` passes that fault. The sign from bit 4 changes only values
above 15 and below -16, and ``dec-smoke-sim`` passes it. The sets of
``xcode_saturated``, ``xcode_ties`` and ``xcode_windows`` have no extra
taps, so the levels of ``srg_cancel`` do not change their samples.

A seventh draw (``--add 20 --since 32d79c8``) added 20 rows, m084 to m103,
on the lines that are new or changed since release 1.3 for the 8PSK
trellis. The release changed 128 control and 409 data lines that an
operator fits, so the draw keeps the even split of 10 control and 10 data
rows. It enabled ``srg_bcjr_psk8`` and ``srg_delay``, whose catching test is
``ctl-full-sim`` (the pass control in 8PSK), and ``srg_acs_fold``, whose
catching test is ``acs-full-sim`` and which has no row yet. The three rows of
``srg_ingress`` name ``flow-psk8``, because ``flow-random`` sends QPSK frames
only. The rows of the other units keep ``eq-full-sim``, which runs passes of
both modes.

Fifteen of the 20 rows were killed by their test at the first run. The
other five were handled as the table gives:

=====  ==========================================  ===========================================
Row    Fault                                       Outcome
=====  ==========================================  ===========================================
m089   ``select_first_reg`` of ``srg_acs_bwd``     Waived. The select reaches the metrics only
       reset to 1                                  in a cycle with ``step_reg`` set, and
                                                   ``step_reg`` is reset with it.
m090   ``psk8_pipe_valid_reg`` of ``srg_ingress``  Killed by ``flow-psk8`` with the new
       reset to all ones                           assertion ``a_psk8_last_known``.
m093   Alpha of a branch taken from state          Proved equivalent.
       ``(b ^ 1) >> 2``
m098   Candidates of the states that 8PSK leaves   Killed by ``acs-reduced-sim``.
       unused, with the branch metric subtracted
m101   Clear value of the one-stage delay line     Killed by ``ctl-full-sim`` with its new
       set to all ones                             check of reads outside a pass.
=====  ==========================================  ===========================================

After a reset, m090 writes the sample count of the header of slot 0, which
is unknown after power-on, into the slot's 8PSK last-sample register, which the original resets to all
ones. The next 8PSK descriptor of the slot overwrites it before its fourth
sample, so no output changes, and the assertion of ``srg_ingress_chk`` now
requires the registers of all three slots to be known after reset. m093
flips bit 0 of the branch number, which the shift by two drops. The line of
m098 elaborates only in the reduced build, which has 16 QPSK states and 8
8PSK states, whereas both trellises have 64 states at full size. m101 makes
the pass control read word 511 of the slot and exchange memories after every
reset and abort, while the unit is idle, and the unit test checked the read
addresses only during a pass. The reset value of m089 cannot reach a
register or port, because ``fold_first`` and the step result are gated by
``step_reg``. eqy cuts the unit at ``step_reg``, which also drives the
output ``m_valid``, so every partition takes ``step_reg`` as a free input
and none proves the row, also with ``select_first_reg`` and ``step_reg``
left out of the match points. The row holds the second and last waiver of
the table.

m009 was drawn on the clear of the symbol read request in ``srg_bcjr_ctl``
(``if (!rst_n || eq_abort) begin`` in ``g_sym_now``). That request now runs
through ``srg_delay``, whose clear is written ``if (clear) begin``, so the
row now lands on the nearest line of the same text, the clear of
``info_reg`` of each stream (line 459 of ``srg_bcjr_ctl.v``). With that
clear inverted, ``eq-full-sim`` fails on the cycle limit of its passes and
on ``eq_start`` while busy, so the row is still killed, but it no longer
faults the read request.

Of the 103 rows, 94 are killed, 7 are proved equivalent and 2 are waived
with their reasons in the table (m019 and m089). The verdicts of m001 to
m083, m009 aside, come from their last runs before the 8PSK work reached
main, and these rows have not been run again on the current RTL. Three of
the equivalent rows lie in ``srg_llr``: two ties in a minimum select (m020
and m027) and the state index of m093. The other four change what
``srg_cancel`` does with a magnitude that no entry of ``SRG_LAMBDA_D``
holds, or the clear of the level table that its fill then overwrites:

=====  ===============================================================
Row    Fault that cannot reach the ports
=====  ===============================================================
m038   Digits of soft level 1 (T = 4), which only a magnitude of 1 gives
m057   Soft level of magnitude 3
m061   Clear of ``index_levels`` before every field is written
m069   Soft level of magnitude 1
=====  ===============================================================

m038 was killed before the exchange codes, when every LLR value reached the
level table. The proofs of these four rows read ``srg_defs.vh`` of the tree
under test, so they run again on the tables that the accuracy run fixes. A
row whose entry a new table reaches then survives and needs a test. Every
other row of the later draws is killed by the test in its row of the
table, which is the one ``dv/mutants/catching.txt`` names for its unit
except where the row names another.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row claims equivalence with a file ``dv/mutants/equiv/ID.eqy``, which
holds its argument and any match rules of its own. When the row's test
passes, the runner copies ``rtl/`` of the original tree as the gold design
and ``rtl/`` of the faulted copy as the gate design, and runs eqy with the
row's file placed ahead of the set-up of its unit, ``srg_llr.eqy`` or
``srg_cancel.eqy`` in the same folder. Each set-up reads the unit with
``srg_defs.vh`` and every module it instantiates (``srg_llr_ext``,
``srg_xc_coder`` and ``srg_xc_expander`` for ``srg_llr``), flattens it and
compares all of its outputs. ``srg_cancel`` is proved on the full build and
``srg_llr`` on the reduced build (16 states), because its full-size proof
took 110 s on an idle machine and 187 to 214 s under the load of CI, close to
the limit of a step. The faulted lines of m020 and m027 are the same text in
both builds. The runner refuses to run a
proof unless the row's line in the gold and gate copies holds its old and
new text, and both scripts read the row's file with the row's unit as top.
A proof that fails, gives no answer or runs past ``MUTANT_PROOF_WALL``
leaves the row survived.

The registers and output ports are the match points, so every register
stage is proved on its own. SAT proves most stages within its limit of 10 s,
and PDR takes the rest, among them the sums of products of ``srg_cancel``.
The registers of the original start unknown, so a proof covers every cycle
in which the original's outputs are known. For m038, ``level_reg`` is left
out of the match points and the digits of each product are matched instead,
so the proof follows ``level_reg`` back to the context codes. It holds from
the first clock edge, once ``level_reg`` has been loaded from
``level_next``. Without those rules ``level_reg`` is a free input of the
next stage, which can then see level 1, and the proof fails.

The proof set-up was checked against faults that the tests kill. With a
claim file added in a scratch copy of the folder, eqy reported m039 and m056
(``srg_cancel``) and m070 (``srg_llr``) as not equivalent, and m038 as well
when its own rules were taken out. The reduced-size set-up of ``srg_llr``
also reported m070 as not equivalent, in 25 s.

Run time
~~~~~~~~

The runner takes as many jobs as the machine has cores. You can set
``MUTANT_JOBS`` to run fewer, ``MUTANT_ROWS`` to run only the rows it names
(``MUTANT_ROWS="m075 m076"``), ``MUTANT_WALL`` to change the limit of one
build or test (300 s) and ``MUTANT_PROOF_WALL`` that of one proof (900 s).

The build of each unit and the run of each catching test on an unchanged
copy of the tree are queued first, and the rows take the jobs that these
steps leave free. A row that ends before the unchanged build of its unit and
the unchanged run of its test have passed is reported only once they have.
If any of those steps fails, no further row starts, no proof is run, and
the target fails without a verdict. A free job takes the row that is likely
to run longest, so the run does not end on one long row. The order is:

* a row that claims equivalence, whose test runs in full and is followed by
  its proof
* a waived row, whose test runs in full
* the row whose test ran longest on the unchanged tree, or has run longest
  there so far

The runner sets ``SIM_STOP_AT_ERROR=1`` (``tools/tools.mk``), so a test
ends at its first error and still fails. A killed row of ``eq-full-sim``
therefore stops at the pass that finds the fault instead of running all of
the passes. A test without errors runs to its end as before, so a row that
survives or is proved equivalent is judged on the full test, and no verdict
changes. Note that the log of a killed row holds only its first error. Each
row's line gives the seconds of its build check, its test and its proof.

Most of the time goes into simulation and proofs. On the unchanged tree,
``eq-full-sim`` ran for 52 to 78 s and every other catching test for 19 s
or less. Its testbench builds in about 2.5 s of CPU time, the C model
included, and the tree (3.7 MB) is copied in 0.5 s or less, so the runner
shares no prerequisite between the copies and still copies the whole tree.
The catching tests have no make prerequisites of their own. The
equivalence proofs run one partition at a time on one core.

The figures below come from ``make mutants`` on the shared 8-core machine,
with a one-minute load average of 13 to 27 from other work. The subset is
m002, m003, m016, m017, m020, m057, m084, m088, m089, m094, m098 and m101,
run with ``MUTANT_JOBS=2``. CPU time is user and system time of the target
and every process below it.

==================================  =========  ========  ==========================
Run                                 Wall time  CPU time  Verdicts
==================================  =========  ========  ==========================
Subset, runner of f69ee76           556 s      750 s     9 killed, 2 equivalent,
                                                         1 waived
Subset, this runner                 337 s      458 s     the same
All 103 rows, ``MUTANT_JOBS=3``     901 s      1,737 s   94 killed, 7 equivalent,
                                                         2 waived, as before
==================================  =========  ========  ==========================

In the run of all rows, the seven proofs took 92 to 281 s each and 991 s
together, the tests 910 s together and the build checks 440 s. A killed row
of ``eq-full-sim`` ran its test for 2 to 48 s, against 37 to 72 s for the
four rows whose test passes in full. No row ended in a time-out or a build
error. The build check of ``srg_eq`` takes about 17 s of CPU time, almost
all of it in the Verilator lint, against 2 s or less for most units.
The run of ``.ci/run`` on 8 jobs has not been repeated with this runner.

Earlier figures of the proofs follow. The whole-unit proofs of
``srg_cancel`` (m057, m061) took 64 to 67 s on a quieter machine after the
8PSK front end was added, but gave no answer within 300 s in a run of
``.ci/run`` that shared the machine with a layout, so a proof has a limit of
its own. A proof without an answer within it is still no equivalence. In a
CI run of 83 rows on 8 jobs (load average about 8), each proof of
``srg_cancel`` took 60 to 63 s and each full-size proof of ``srg_llr`` 187
to 214 s. With the reduced-size set-up, ``make mutants MUTANT_ROWS="m020
m027" MUTANT_JOBS=2`` proved each row of ``srg_llr`` in 25 to 26 s, and 42
and 46 s with the 8PSK mode in ``srg_llr`` at a load average of about 17.

Coverage
--------

``make coverage`` builds the unit and top-level testbenches in Verilator with
coverage, runs them, and reports line and branch figures of the unit RTL
against the specification's 90% threshold, with every exclusion and its
reason in ``dv/coverage/exclusions.txt``. It also counts the cover points of
``dv/coverage/srg_cover.sv``, and a point that no run reaches fails the
target unless ``dv/known_issues.txt`` lists it as ``cover:NAME`` with its
reason. CI runs ``make lint test elab mutants`` and then ``make -j2 coverage
formal``, so every proof of the previous section runs there, beside the
coverage runs. On a machine of fewer than eight cores ``make coverage``
runs two jobs in place of five (``COV_JOBS``), so the proofs keep a share of
the cores.

The measured files are ``rtl/srg_*.v`` and ``rtl/srg_*.vh``. The headers are
included because the slot index function in ``srg_slot_entry.vh`` is compiled
into every module that reads a slot or queue entry. A point counts as hit when
any instance of its module reached it in any run, so the four streams of
``srg_cancel`` share one figure. The frame flow scenario ``loop`` runs in the
Verilator coverage build as ``flow-vl-loop``, although its own test runs only
in the simulator. It is the only stimulus in which both contexts wait for the
same unit, which the loop's oldest-first pick needs. Every top-level test
of the full build runs here, the six exchange code tests included, and so
does the random test.

The testbench puts every test that a build compiles into one coroutine,
which Verilator writes as one function. The compiler takes more than linear
time on it, while the RTL, the checkers and the cover module make most of
the rest of a build and are compiled again in each. The top-level tests are
therefore split between three builds (``COV_TB_GROUP_1``, ``COV_TB_GROUP_2``
and ``COV_TB_GROUP_psk8`` in ``dv/coverage/rules.mk``), each compiled with
only its own tests, and make stops if a top-level test is in no group or in
two. The runs of all three builds are merged into one report, as those of
the unit builds are.

The evaluation code of the top-level builds is compiled at ``-O1`` and the
file of the coroutine at ``-O0`` (``dv/coverage/cxx.mk``). A run spends
almost no time in the coroutine, and the optimized evaluation code makes the
runs several times faster. A run of ``psk8_rails`` wrote the same
``coverage.dat`` from an image at ``-O0`` and one at ``-O1``. The
precompiled headers, objects and archives of each build are deleted once its image is linked.

The figures below come from ``make coverage`` in a run of ``.ci/run`` on
main with the 8PSK tests, from a clean clone with the default ``COV_JOBS=5
COV_TB_JOBS=2``, beside ``make formal`` on a quiet 8-core machine, started
at 23:55 UTC on 21 December 2026. Its report failed on two exclusions of
``srg_ingress`` that still named lines moved by the 8PSK symbol count, and
the figures are those of the same run's report after the exclusions were
brought to their lines. The excluded count, the runs and the wall time of
that report are not given here. In the earlier run on main after release
1.3, with the mode still tied to QPSK, 2,287 of 2,287 lines and 1,151 of
1,151 branches were hit, with 165 lines and 56 branch points excluded in 16
entries, in 74 runs of 28 builds and 405 s.

==========================  ===============================================
Figure                      ``make coverage``
==========================  ===============================================
Lines                       2,293 of 2,293 (100.0 %)
Branches                    1,127 of 1,127 (100.0 %)
Cover points                143 of 144 hit, ``cov_est_hold_fill`` listed as
                            a known issue
==========================  ===============================================

The 8PSK lines are reached by the unit testbenches and by the 8PSK
top-level tests, which form the builds ``COV_TB_GROUP_5`` and
``COV_TB_GROUP_psk8_mix``. Every exchange code cover point was hit, with all
six exchange code tests in the run.

The specification's threshold is 90 % of lines and of branches. Every one
of the 66 exchange code points (``cov_xcode_*``) was hit. In the run of
release 1.3 the single build of the top-level testbench was the longest step, and every top-level run
waited for it. Nearly all of it was the compile of the testbench's
coroutine, which Verilator wrote as one function in a file of about 407,000
lines, so more jobs did not shorten it. With all six exchange code tests,
one build would write about 455,000 lines there. The top-level builds are
asked for first, the unit runs fill the other jobs while they compile, and
the top-level runs then start with the highest watchdog limit first. An earlier
run with ``COV_JOBS=2 COV_TB_JOBS=1`` on a machine with a load average of
about 20 to 25 took 2,652 s, of which 1,037 s went to the build of the
top-level testbench on one core. ``build/coverage/cover_tests.txt``
lists the tests that hit each cover point, with their counts.

The exclusions fall into three kinds: constant functions that run only at
elaboration (``srg_bmu_pipe``, ``srg_cancel``, ``srg_llr``,
``srg_ram_1r1w``), the loop
bodies of the profile read pipeline in ``srg_ingress``, which exist only
when ``SRG_PROF_RD_LAT`` is above 1, and the default arm of the LDPC
scheduler's state decode.

Note that Verilator gives continuous assignments no line points, and only
the arms of their conditional operators become branch points. ``srg_eq``,
``srg_dec``, ``srg_acs_pick`` and ``srg_ram_1p`` hold only instances and
assignments, so they have no points at all, and the products and sums of
``srg_cancel`` count only through their conditional arms. The figures
therefore overstate what was exercised. Of the top-level runs, only the
cancellation tests with extra taps (``cancel_windows``, ``cancel_profiles``,
``cancel_abort``, ``cancel_early``, ``cancel_rails`` and
``cancel_throughput``) reach the three context points of cancellation.
``cov_cancel_backward_boundary`` takes offsets up to ``L+3``. Above offset
``L`` some of the context pairs come from the word itself, so a hit there
can come from those pairs alone. The point also does not tell engine 0's
backward stream from engine 1's.

The arms of ``level_digits`` in ``srg_cancel`` for soft levels 1 and 3 count
as hit, but only from the random start state of ``level_reg`` before its
first clock edge (204 hits each). After that edge the register holds only
levels of ``SRG_LAMBDA_D``, which gives neither level, so no frame reaches
those arms. Mutant m038 on one of them is proved equivalent for the same
reason.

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
these three words, and the targets exit with an error unless every loss
passes.

The bit-exact model stores every exchanged LLR as a code, as the block
does. The floating-point model has not changed since the sections of
``dv/accuracy/results.rst`` were written, so the runs take its points from
there (``--carry``) instead of decoding its frames again. The release
section predates the last change of ``float_model.py``, so ``make accuracy``
decodes its smallest floating-point point again (``--recheck``, 2,550 frames
at 3.20 dB on ``t10240``) and fails unless frames, errors and converged
count come out the same. They did. The cancellation and estimation sections
were written after that change. The bit-exact model with 6-bit exchange
storage (``--store-6bit``, model ``fixed-6bit``) decodes the same frames as
the bit-exact model, and the difference of the two crossings is the cost of
the exchange codes, which is reported and not checked.

The tables of the codes were chosen from short runs of the model on
``r05_8192`` with ``ftn080_m3``, the row with the least room under the
limit. Two pairs of tables with a 3-bit index crossed FER 1e-2 about 0.06
to 0.07 dB behind 6-bit storage, and the 4-bit index of the specification
0.015 dB behind it (``dv/accuracy/results.rst``, Choice of the exchange
tables).

The runs of this release gave the figures below, with the tables of every
point in ``dv/accuracy/results.rst``. Every bracketing point of the checked
models holds at least 100 frame errors.

=========================================  ===================================  ===================================  =======
Figure                                     ``t10240``                           ``r05_8192``                         Target
=========================================  ===================================  ===================================  =======
Loss, ``ftn080_m3``                        0.052 dB (0.038 to 0.068 dB), pass   0.095 dB (0.053 to 0.157 dB), pass   ``make accuracy``
Cost of the codes against 6-bit storage    0.007 dB (-0.005 to 0.022 dB)        0.008 dB (-0.039 to 0.052 dB)        ``make accuracy``
Loss with cancellation, ``ftn050_m3``      -0.043 dB (-0.059 to -0.031 dB),     0.083 dB (0.039 to 0.138 dB), pass   ``make accuracy-cancel``
                                           pass
Bit-exact gain of cancellation             0.093 dB (0.071 to 0.106 dB)         0.110 dB (-0.211 to 0.500 dB)        ``make accuracy-cancel``
Loss with tap estimation, mode 3, M = 8    -0.017 dB (-0.042 to -0.004 dB),     0.056 dB (0.025 to 0.103 dB), pass   ``make accuracy-estimate``
                                           pass
Loss against the profile's taps, reported  0.330 dB (0.315 to 0.345 dB)         0.314 dB (0.289 to 0.346 dB)         ``make accuracy-estimate``
Loss at M = 2, reported                    1.024 dB (0.994 to 1.092 dB)         1.179 dB (1.083 to 1.227 dB)         ``make accuracy-estimate``
=========================================  ===================================  ===================================  =======


The bit-exact crossings moved little from release 1.2. With 6-bit storage
the model decodes exactly the frames and counts of the release 1.2 bit-exact
model, point for point, so the cost of the codes is measured on the same
frames. On ``r05_8192`` with ``ftn080_m3`` the floating-point FER stays near
1e-2 from 2.70 to 2.80 dB (1.17e-2, 1.02e-2 and 1.12e-2, each from 100
errors), so its crossing can lie anywhere from about 2.70 to 2.86 dB, which
is wider than the bootstrap interval, since that counts only the two
bracketing points.

On ``r05_8192`` the bit-exact model without extra taps has FER 1.19e-2 at
3.90 dB and 9.80e-3 at 4.00 dB, whose intervals both hold 1e-2, so its
crossing and the bit-exact gain of cancellation have wide intervals. The
floating-point gain on the same frames is 0.089 dB (0.051 to 0.131 dB). On
``t10240`` the bit-exact models with cancellation and with tap estimation
cross FER 1e-2 ahead of the floating-point models. The two models do not
see the same channel: the bit-exact model gets the 8-bit taps and the
builder's noise scale, the floating-point model the unquantized taps and the
exact variance, and Eb/N0 counts at each model's own taps.

The models with the profile's taps and with M = 2 on ``r05_8192`` were
placed by a short run of 20 errors a point and then run to 100 errors, with
the other models of the section taken from the kept batches. At M = 2 the
curve flattens below 1e-2 (6.90e-3 at 5.40 dB, and 7.17e-3 from 20 errors at
5.50 dB), which points to an error floor near that rate on this code. No
point above 5.40 dB was run to 100 errors, so the floor is not measured.
The runs took about 45 minutes for the checked models of ``make accuracy``,
80 for ``make accuracy-cancel`` and 45 for ``make accuracy-estimate``, with 5
jobs on a machine shared with other builds, and the reported models ran
afterwards with 7 jobs, those of ``r05_8192`` 42 minutes with 8 jobs. Near
FER 1e-2 a batch of 30 frames took 5 to 9 s.

8PSK
~~~~

``make accuracy-8psk`` compares the bit-exact model in 8PSK with the
floating-point reduced-state receiver on ``t10240`` and ``r05_8192`` with
the tap set ``ftn080_psk8_m3`` at 4 outer by 2 inner iterations, by the
method and the limit above, and writes the section ``8psk`` of
``dv/accuracy/results.rst``. Both models see the same random stream of
frames. The builder (``--8psk``) maps each frame's ``N`` coded bits in
transmitted order to ``ceil(N/3)`` symbols with pads sent as zeros, draws the
symbols before the frame as 8PSK points from three bits each, and passes
them through taps 0 to 7. Eb/N0 counts three coded bits a symbol. The NumPy
stream must reproduce the builder's samples exactly before the sweep starts.

The floating-point model runs the reduced-state trellis of the specification
over the whole frame: taps 0 to 2 in 64 states and taps 3 to 7 cancelled
from the second pass on with floating-point soft symbols of its own
a-priori LLRs. The bit-exact model decodes with the command line's
``--8psk``. On ``t10240`` the run also decodes the same frames with a
floating-point full-state receiver (model ``float-full``, 512 states with
taps 0 to 3 in the trellis and taps 4 to 7 cancelled). The cost of the state
reduction is the reduced-state crossing minus the full-state one, which is
reported and not checked.

A batch of 30 frames of ``t10240`` near FER 1e-2 takes about 7 s in the
reduced-state receiver, 10 s in the bit-exact model and 50 to 80 s in the
full-state receiver on one core, so the full-state model sets the length of
the run. No full run of ``make accuracy-8psk`` has been made, so this guide
gives no 8PSK figure. The harness has run end to end on 300 frames a model
at one point of ``t10240``, with the 8PSK builder and command line, and its
stream check found the builder's samples reproduced exactly. The points of ``PSK8_POINTS_CODE`` come from a sweep
of the floating-point model of 60 to 90 frames a point, and those of the
other models are set beside them, so a full run may have to add points
before every crossing is bracketed.

The accuracy runs do not run in CI. ``ACCURACY_CODES`` picks the codes and
``ACCURACY_POINTS_CODE`` their points. Batch results are kept in
``build/accuracy/batches`` under a hash of the model sources, so a stopped
run resumes where it stopped. ``ACCURACY_MINUTES`` stops a run after that
many minutes and writes the results it reached, and ``ACCURACY_MINUTES=0``
only writes them from the kept batches. ``CANCEL_CODES``, ``CANCEL_ISI`` and
``CANCEL_POINTS_CODE`` do the same for ``make accuracy-cancel``, which runs
one code after the other and writes each into a section of its own
(``cancellation CODE``), so you can rerun one code and keep the others.
``ACCURACY_MINUTES`` then applies to each code in turn. ``ESTIMATE_CODES``,
``ESTIMATE_ISI``, ``ESTIMATE_MODE``, ``ESTIMATE_PERIODS`` and
``ESTIMATE_POINTS_CODE`` do the same for ``make accuracy-estimate``, which
writes one section for all its codes. ``PSK8_CODES``, ``PSK8_ISI`` and
``PSK8_POINTS_CODE`` do the same for ``make accuracy-8psk``, which writes
one section too. The four targets share the batch folder, so run one at a
time.
