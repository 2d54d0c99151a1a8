Interface
=========

Srirangam-FTN (``srg_top``) takes QPSK or 8PSK samples of faster-than-Nyquist
frames and their descriptors, runs the iterative equalizer and LDPC decoder
on each frame, and returns the decoded information bits and one status word per
frame. Software loads code and ISI profiles and controls the block over APB.
The computation itself is defined in :doc:`algorithm`.

Ports
-----

The block has one clock and one reset. APB runs on the same clock.

======================  ===  =====  ========================================
Port                    Dir  Width  Description
======================  ===  =====  ========================================
``clk``                 in   1      Clock, 320 MHz
``rst_n``               in   1      Synchronous reset, active low
``s_axis_sym_tvalid``   in   1      Sample stream
``s_axis_sym_tready``   out  1
``s_axis_sym_tdata``    in   16     I in [7:0], Q in [15:8], signed
``s_axis_sym_tlast``    in   1      Last sample of a frame
``s_axis_desc_tvalid``  in   1      Descriptor stream
``s_axis_desc_tready``  out  1
``s_axis_desc_tdata``   in   64     Descriptor
``m_axis_bits_tvalid``  out  1      Decoded information bits
``m_axis_bits_tready``  in   1
``m_axis_bits_tdata``   out  32     Bit ``r`` is information bit ``32w + r``
``m_axis_bits_tlast``   out  1      Last word of a frame
``m_axis_stat_tvalid``  out  1      Status stream
``m_axis_stat_tready``  in   1
``m_axis_stat_tdata``   out  64     Status word
``s_apb_psel``          in   1      APB slave
``s_apb_penable``       in   1
``s_apb_pwrite``        in   1
``s_apb_paddr``         in   13     Byte address, bits [1:0] ignored
``s_apb_pwdata``        in   32
``s_apb_prdata``        out  32
``s_apb_pready``        out  1
``s_apb_pslverr``       out  1
``irq``                 out  1      OR of the enabled interrupt status bits
======================  ===  =====  ========================================

All streams follow AXI4-Stream. A transfer takes place in a cycle where
``tvalid`` and ``tready`` are both high. Once the block raises an output
``tvalid`` it holds the word and ``tvalid`` until the transfer.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, in the
cycle in which it rises, and in the cycle after the edge that first samples
it high, every ``tready`` and ``pready`` is low and no transfer is accepted.
Output ``tvalid`` and ``irq`` are registered and are low from the first edge
that samples ``rst_n`` low. The ready outputs are gated by ``rst_n`` directly,
so they are low in the first cycle of a reset too. A transfer offered in the first cycles after reset is
accepted later.

Reset discards every frame, partial or admitted, clears the control,
interrupt and counter registers, ``CHECK_ERR``, the extra taps, the
estimation controls (``ISI_EST``) and the published estimate, loads
``PILOT_SEQ`` with its reset value, and marks every profile invalid. Other
profile contents are not cleared, but they cannot be used until software
validates them again. An estimate that is being accumulated or rounded when
reset is asserted is never published.

Descriptors
-----------

Each frame is announced by one 64-bit descriptor. Reserved bits are ignored.

=======  =========  ========================================
Bits     Field      Meaning
=======  =========  ========================================
[15:0]   ``TAG``    Returned in the status word
[17:16]  ``CODE``   Code profile, 0 to 3
[21:20]  ``ISI``    ISI profile, 0 to 3
[31:24]  ``SCALE``  Noise scale ``sigma``, 0 to 255
[34:32]  ``OUTER``  Maximum outer iterations minus one
[37:36]  ``INNER``  LDPC iterations per outer pass minus one
=======  =========  ========================================

Descriptors and sample frames pair strictly in order: the ``k``-th
descriptor accepted belongs to the ``k``-th sample frame, where a sample frame
ends at ``tlast``. This holds for every frame, including rejected and aborted
ones, whose samples are taken and dropped.

A descriptor is accepted only while ``CTRL.ENABLE`` is 1, ``CTRL.FLUSH`` is
0, one of the three frame slots is free, fewer than three sample frames are
owed to frames that are not aborted, and fewer than 13 are owed to aborted
frames. Slots are taken in admission order and freed in the same order, when
the frame's status word is transferred. Samples are accepted only for a
frame whose descriptor has been accepted, so ``s_axis_sym_tready`` stays low
while no such frame exists.

Frame length and rejection
--------------------------

The code profile and the ISI profile fix the number of data samples, at
``S = N/2`` when the ISI profile selects QPSK and at ``S = ceil(N/3)`` when
it selects 8PSK (see 8PSK frames). A frame
whose ISI profile has estimation on (``ISI_EST.ESTIMATE`` not 0 in the
snapshot) also carries a preamble of ``P`` pilot samples ahead of its data
(see Tap estimation), and its expected length is ``P + S``. Otherwise
``P = 0``. A frame is rejected, with no bits and a status word giving the
reason, in these cases:

======  ======================================  ===============================================
Result  Case                                    Samples
======  ======================================  ===============================================
1       The code profile named is not valid     Taken and dropped up to and including ``tlast``
2       The ISI profile named is not valid      Taken and dropped up to and including ``tlast``
3       ``tlast`` arrives before sample         The frame ends at ``tlast``
        ``P + S``
4       Sample ``P + S`` arrives without        Dropped up to and including the next ``tlast``
        ``tlast``
======  ======================================  ===============================================

Validity is judged when the descriptor is accepted. When both profiles are
invalid, result 1 is reported. A frame rejected with result 1 or 2 has no
preamble, whatever its ISI profile holds, and all of its samples are
dropped.

Outputs
-------

Frames leave in admission order. For a decoded frame, the block sends its
``K/32`` information words on ``m_axis_bits`` with ``tlast`` on the last,
and then its status word on ``m_axis_stat``. The status word is presented
only after the frame's last bits word has been transferred. The first bits
word of a frame is presented only after the status word of the frame ahead
has been transferred. A rejected or aborted frame sends only its status
word, still in admission order.

Status word:

=======  =============  ===================================================
Bits     Field          Meaning
=======  =============  ===================================================
[15:0]   ``TAG``        From the descriptor
[18:16]  ``RESULT``     0 decoded, 1 bad code profile, 2 bad ISI profile,
                        3 short frame, 4 long frame, 5 aborted
[19]     ``CONVERGED``  1 when every parity check is satisfied
[23:20]  ``OUTER``      Outer iterations used, 1 to 8
[26:24]  ``INNER``      LDPC iterations used in the last outer pass, 1 to 4
[44:32]  ``UNSAT``      Unsatisfied parity checks at stop
=======  =============  ===================================================

Fields other than ``TAG`` and ``RESULT`` are zero unless ``RESULT`` is 0.
Other bits are zero.

Registers
---------

Registers are 32 bits wide. A read of an address that is not listed returns
zero with ``PSLVERR``, and a write to it changes nothing and returns
``PSLVERR``. A write to a read-only register returns ``PSLVERR``. Bits
outside a register's fields are ignored on write and read as zero.

``PREADY``, ``PSLVERR`` and ``PRDATA`` are driven from registers. A register
access completes in its first access cycle, with no wait state, and a write
takes effect at the end of that cycle. A read returns the value the register
holds in its setup cycle. A read of ``CODE_ENT`` takes one wait state, and
while a profile copy runs (up to 260 cycles for each accepted
descriptor) it waits for the copy to end. A write to ``CODE_ENT`` never
waits. The waits and timing of ``PROF_VALID`` writes are described under
profile validity.

=========  ====================  ======  ========================================
Offset     Name                  Access  Description
=========  ====================  ======  ========================================
0x000      ``ID``                RO      0x53524701
0x004      ``CTRL``              RW      [0] ``ENABLE``, [1] ``ABORT`` (reads 0),
                                         [2] ``FLUSH``
0x008      ``STATUS``            RO      [0] ``IDLE``, [6:4] slots in use
0x00C      ``IRQ_STATUS``        W1C     [0] ``FRAME_DONE``, [1] ``REJECT``,
                                         [2] ``EMPTY``
0x010      ``IRQ_ENABLE``        RW      Same bits as ``IRQ_STATUS``
0x014      ``PROF_VALID``        RW      [3:0] code profiles, [11:8] ISI profiles
0x018      ``CHECK_ERR``         RO      Checks failed by the last validation
0x020      ``CNT_ADMITTED``      RC      Descriptors accepted
0x024      ``CNT_DECODED``       RC      Frames with result 0
0x028      ``CNT_CONVERGED``     RC      Frames with result 0 and ``CONVERGED``
0x02C      ``CNT_REJECTED``      RC      Frames with result 1 to 4
0x030      ``CNT_ABORTED``       RC      Frames with result 5
0x034      ``CNT_ITERS``         RC      LDPC iterations of decoded frames
0x040+4p   ``CODE_HDR[p]``       RW      Code profile ``p`` header
0x060+8q   ``ISI_TAPS_LO[q]``    RW      Taps 0 and 1 of ISI profile ``q``
0x064+8q   ``ISI_TAPS_HI[q]``    RW      Taps 2 and 3 of ISI profile ``q``
0x080+8q   ``ISI_EXTRA_LO[q]``   RW      Extra taps 0 and 1 of ISI profile ``q``
0x084+8q   ``ISI_EXTRA_HI[q]``   RW      Extra taps 2 and 3 of ISI profile ``q``
0x0A0+4q   ``ISI_EST[q]``        RW      [1:0] ``ESTIMATE``, [5:4] ``PERIODS``,
                                         [8] ``MODULATION`` of ISI profile ``q``
0x0B0      ``PILOT_SEQ``         RW      Pilot sequence, 16 symbols
0x0C0      ``EST_TAPS_LO``       RO      Estimated taps 0 and 1
0x0C4      ``EST_TAPS_HI``       RO      Estimated taps 2 and 3
0x0C8      ``EST_EXTRA_LO``      RO      Estimated taps ``L+1`` and ``L+2``
0x0CC      ``EST_EXTRA_HI``      RO      Estimated taps ``L+3`` and ``L+4``
0x0D0      ``EST_INFO``          RO      [15:0] ``TAG``, [16] ``SAT``
0x0D4      ``EST_COUNT``         RO      Estimates published
0x400+     ``CODE_ENT[p][e]``    RW      Entry ``e`` of code profile ``p``, at
0x400p+4e                                0x400 + 0x400p + 4e
=========  ====================  ======  ========================================

``IDLE`` is 1 when no slot is in use and no sample frame is owed to an
accepted descriptor. ``STATUS[6:4]`` has one bit per slot. Bit ``4 + k`` is
slot ``k``, and slots are taken in the order 0, 1, 2 from reset. A slot bit
is set from the cycle after its descriptor transfer and cleared from the
second cycle after its status word transfer. ``IDLE`` is 0 from the cycle
after a descriptor transfer, and 1 again from the second cycle after the
last status word transfer or from the cycle after the last owed ``tlast``,
whichever is later.

Counters are 32 bits, saturate at 0xFFFFFFFF, and are cleared by a write of
any value (access RC). A counter takes a descriptor event one cycle after
its transfer and a status word event two cycles after it. A descriptor
transferred in the cycle in which the clearing write completes or in the
cycle before, and a status word transferred in that cycle or in either of
the two cycles before, are therefore counted after the clear. ``CNT_ITERS``
adds ``(OUTER - 1) * I + INNER`` for each decoded frame, where ``I`` is the
frame's LDPC iterations per pass.

Control
~~~~~~~

``ENABLE`` gates the acceptance of descriptors. Frames already accepted carry
on when it is cleared.

Writing 1 to ``ABORT`` aborts every admitted frame that is not committed. A
frame is committed once the block has raised ``m_axis_bits_tvalid`` for its
first bits word, or ``m_axis_stat_tvalid`` for its status word if it has no
bits. An aborted frame ends at once and sends a status word with result 5 in
its turn. The samples still owed to aborted frames are dropped, each frame up
to and including its ``tlast``, before any sample is stored for a later
descriptor. Committed frames finish normally, so no word on an output is
withdrawn or changed and no tag leaves twice. A frame committed no later than
the cycle in which the ``CTRL`` write completes finishes normally. A frame
committed in the cycle after may end either way, and a frame not committed
by then is aborted. A descriptor accepted in the cycle in which the
``CTRL`` write completes may be aborted or may finish normally, and
descriptors accepted later are not affected.

Setting ``FLUSH`` stops the acceptance of descriptors. Admitted frames finish
normally. While ``FLUSH`` is 1 and ``IDLE`` is 1, ``IRQ_STATUS.EMPTY`` is set
in every cycle. Clearing ``FLUSH`` resumes acceptance. An abort and a flush
can be combined in any order with the same outcome.

Interrupts
~~~~~~~~~~

``FRAME_DONE`` is set two cycles after a status word is transferred, and
``REJECT`` two cycles after a status word with result 1 to 4 is
transferred. ``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE``
is set. A write of 1 clears a bit, and a set event in the same cycle wins
over the clear. A status word transferred in the cycle in which the write
completes, or in either of the two cycles before, therefore leaves its bits
set.

Code profiles
-------------

Header word ``CODE_HDR[p]``:

=======  =========  ===================================================
Bits     Field      Meaning
=======  =========  ===================================================
[3:0]    ``ZDIV``   ``Z / 32``, 1 to 8
[10:4]   ``NB``     Block columns ``n_b``, 2 to 64
[15:11]  ``MB``     Block rows (layers) ``m_b``, 1 to 16, below ``n_b``
[17:16]  ``ILV``    Interleaver ``m``: 0 for 1, 1 for 2, 2 for 4
[22:18]  ``SCALE``  Normalization ``alpha`` in sixteenths, 1 to 16
[31:23]  ``NENT``   Number of entries, 1 to 256
=======  =========  ===================================================

Entry word ``CODE_ENT[p][e]``:

======  =========  =========================
Bits    Field      Meaning
======  =========  =========================
[5:0]   ``COL``    Block column
[13:6]  ``SHIFT``  Cyclic shift, below ``Z``
[14]    ``LAST``   Last entry of its layer
======  =========  =========================

ISI profiles
------------

``ISI_TAPS_LO[q]`` holds tap 0 I in [7:0], tap 0 Q in [15:8], tap 1 I in
[23:16] and tap 1 Q in [31:24]. ``ISI_TAPS_HI[q]`` holds taps 2 and 3 in the
same way. Taps are signed. The reduced build uses taps 0 to 2 and ignores
tap 3, whose field is still stored and read back.

``ISI_EXTRA_LO[q]`` and ``ISI_EXTRA_HI[q]`` hold the four extra taps in the
same layout. Extra tap ``j`` is tap ``L+1+j`` of the channel: taps 4 to 7 at
the full size and 3 to 6 at the reduced size, where the tap 3 field of
``ISI_TAPS_HI`` is still ignored. The block cancels their interference with
soft symbols from the decoder (:doc:`algorithm`). Unlike the other profile
contents, the extra taps are reset to zero, so software that never writes
them gets no cancellation. They follow the same valid-bit rule as the taps
and are copied with them when a descriptor is accepted.

``ISI_EST[q]`` turns tap estimation on for frames of profile ``q`` and
selects their modulation.

=======  ==============  ======================================================
Bits     Field           Meaning
=======  ==============  ======================================================
[1:0]    ``ESTIMATE``    0 no preamble, 1 preamble with the estimate published
                         only, 2 taps 0 to ``L`` of the frame replaced by the
                         estimate, 3 taps 0 to ``L+4`` replaced (taps and
                         extra taps)
[5:4]    ``PERIODS``     Pilot periods ``M`` of the preamble: 0 for 1, 1 for
                         2, 2 for 4, 3 for 8
[8]      ``MODULATION``  0 QPSK, 1 8PSK (see 8PSK frames)
=======  ==============  ======================================================

``ISI_EST`` is reset to zero, so software that never writes it sends no
preamble and decodes QPSK. It follows the valid-bit rule of the taps, so a
write while the profile's valid bit is set returns ``PSLVERR`` and changes
no field, ``MODULATION`` included. It is copied with the taps when a
descriptor is accepted, so a frame keeps the modulation of its snapshot.

Profile validity
----------------

Each profile has a valid bit in ``PROF_VALID``. A write to the header, entries,
taps or extra taps of a valid profile returns ``PSLVERR`` and changes
nothing. Writing 0
to a valid bit invalidates the profile at once. Writing 1 to a clear bit runs
the checks below on a code profile, and the write completes (``PREADY`` high)
when they end, within 300 cycles plus the cycles of any profile copy that runs
meanwhile. The bits that pass are set. If any check fails, the failing profile
stays invalid, ``CHECK_ERR`` holds the failed checks and the write returns
``PSLVERR``. ``CHECK_ERR`` is written only by a write that sets a clear code
profile bit. When one write sets several code bits, the profiles are checked
one after another (each within 300 cycles and the copies that run meanwhile),
``CHECK_ERR`` gets the OR of the failing masks, and the profiles that pass are
set. Every bit change of a ``PROF_VALID`` write is made at the clock edge that
raises ``PREADY``, so it holds from the cycle in which the write completes.
ISI profiles have no checks, and clearing an ISI bit never waits, because the
taps are copied in the cycle the descriptor is accepted.

===  ========================================================================
Bit  Check that failed
===  ========================================================================
0    ``ZDIV`` is 0 or above 8
1    ``NB`` is below 2 or above 64
2    ``MB`` is 0, above 16 or not below ``NB``
3    ``N = NB x ZDIV x 32`` is above the build's maximum
4    ``NENT`` is 0 or above 256
5    ``ILV`` is 3, or ``m`` does not divide ``NB``
6    ``SCALE`` is 0 or above 16
7    An entry's ``COL`` is not below ``NB``
8    An entry's ``SHIFT`` is not below ``Z``
9    A layer has more than 32 entries
10   The number of layers is not ``MB``, or the last entry checked lacks
     ``LAST`` (always, when ``NENT`` is 0)
11   A block column appears twice in one layer
12   A block column below ``NB`` and below 64 appears in no layer
===  ========================================================================

Every check uses the raw field values, so one fault can set several bits
(``ZDIV`` of 0 also fails the shift check of every entry, for example). The
entries checked are 0 to ``NENT - 1``, at most 256 of them. Entries after the
last ``LAST`` mark count for bits 9, 11 and 12 but form no layer.

Each frame takes a snapshot of its descriptor and of both profiles when its
descriptor is accepted. APB writes after that never reach the frame. The copy
of a code profile takes up to 260 cycles. A write of 0 to the valid bit of a
profile that is being copied waits (``PREADY`` low) until the copy ends, so
the frame gets the whole profile. A descriptor accepted before a write that
clears the valid bit of its code profile completes sees the profile as
valid, and the write waits for its copy. A write that clears a code bit
never completes in the cycle after a descriptor is accepted, so it also
takes one wait state when a descriptor is accepted in its setup cycle. No
descriptor is accepted in the cycle in which such a write completes.

Tap estimation
--------------

A frame whose ISI profile has ``ESTIMATE`` set carries a pilot preamble, and
the block estimates taps 0 to ``L+4`` of the channel from it. The sample
frame is then the ``P = 8 + 16 M`` pilot samples followed by the ``S`` data
samples, with ``tlast`` on the last data sample. Pilot samples are not
stored and are not decoded. The preamble arrives at the sample rate like the
data, so a frame with a preamble needs ``P`` more sample cycles while its
decoding work is unchanged.

Preamble symbol ``i`` (``i = 0 .. P-1``) is symbol ``(i + 8) mod 16`` of the
frame's pilot sequence, so the first 8 symbols repeat the end of the
sequence as a cyclic prefix. ``PILOT_SEQ`` holds the 16 symbols, symbol
``m`` in bits ``[2m+1:2m]`` as the QPSK symbol index ``u = b_I + 2 b_Q``
of :doc:`algorithm`, in both modulations. Its reset value, 0x78CCB400, is
the 16-symbol Frank sequence ``(1 + j) j^(a b)`` for symbol ``4a + b``,
whose periodic autocorrelation is zero at every nonzero shift. ``PILOT_SEQ`` can be written
at any time, with no wait. It is copied into the slot when a descriptor is
accepted, so a write affects only frames accepted after the cycle in which
it completes. Any sequence is accepted. For a sequence whose periodic
autocorrelation is not zero at every nonzero shift, the block computes the
estimate by the same formula, but it is then not the least-squares estimate
of the taps and mixes the taps with one another.

The estimate is computed as :doc:`algorithm` defines. When a frame's last
pilot sample has been transferred, the block publishes the estimate within 4
cycles, and in mode 2 or 3 writes it into the frame's own copy of the taps
at the same clock edge. The frame is then decoded with those taps. A frame
in mode 1 publishes the estimate and is decoded with the profile's taps.

Estimate registers
~~~~~~~~~~~~~~~~~~

The published estimate is read from ``EST_TAPS_LO``, ``EST_TAPS_HI``,
``EST_EXTRA_LO``, ``EST_EXTRA_HI`` and ``EST_INFO``. The tap registers use
the layout of ``ISI_TAPS_LO``, ``ISI_TAPS_HI``, ``ISI_EXTRA_LO`` and
``ISI_EXTRA_HI``, so each holds two taps, I in the low byte of a half word.
At the reduced size the tap 3 field of ``EST_TAPS_HI`` reads zero, and the
extra registers hold taps 3 to 6. ``EST_INFO.TAG`` is the tag of the frame
whose preamble gave the estimate, and ``EST_INFO.SAT`` is 1 when any
component of the estimate was limited to the 8-bit range. ``EST_COUNT``
counts published estimates and wraps from 0xFFFFFFFF to 0. Every estimate
register changes at one clock edge, when an estimate is published, and all
read zero after reset.

To read a consistent estimate, read ``EST_COUNT``, then the other estimate
registers, then ``EST_COUNT`` again. The values belong to one estimate when
both counts are equal. Otherwise read again.

Outcomes
~~~~~~~~

An estimate is published when the frame's preamble is complete, that is
when its last pilot sample has been transferred, even if the frame is later
rejected. The write into the frame's taps belongs to the frame. A frame
leaves intake, to be decoded or to send its rejection, only after its
estimate has been written or dropped, so the write never reaches a frame
accepted later into the same slot.

=========================================  ===========  ===================
Case                                       Published    Written to the taps
=========================================  ===========  ===================
Preamble complete, frame decoded           Yes          Mode 2 or 3
Rejected with result 1 or 2 at acceptance  No           No
``tlast`` before the last pilot sample     No           No
(result 3)
``tlast`` on the last pilot sample         Yes          No (frame rejected)
(result 3)
``tlast`` on a data sample before          Yes          No effect (frame
sample ``P + S`` (result 3)                             rejected)
Sample ``P + S`` without ``tlast``         Yes          No effect (frame
(result 4)                                              rejected)
Abort completed before the last pilot      No           No
sample is transferred
Abort completed within 4 cycles after the  Either       No effect (frame
last pilot sample                                       aborted)
Abort completed later                      Yes          Mode 2 or 3, no
                                                        effect if the frame
                                                        is aborted
Reset                                      No           No
=========================================  ===========  ===================

A preamble has no effect on the decoding of any other frame. The next
frame's preamble may start in the cycle after the ``tlast`` of the frame
before, with no idle cycle.

8PSK frames
-----------

A frame whose ISI profile snapshot has ``MODULATION`` set is an 8PSK frame.
Each of its data samples is one 8PSK symbol, in the format of the sample
port, and carries three coded bits. The block equalizes it with a
reduced-state trellis over taps 0 to ``L-1`` and cancels taps ``L`` to
``L+4`` with soft symbols (:doc:`algorithm`, 8PSK). The descriptor, the code
profiles, the decoder and the two outputs are the same in both modulations,
so you can keep QPSK and 8PSK profiles resident and pick one for each frame
with the descriptor's ``ISI`` field. A frame whose profile has
``MODULATION`` 0 is decoded exactly as in release 1.3, bit for bit. Its
equalizer passes take one cycle more than in release 1.3, because the branch
metric pipeline is one cycle longer in both modulations.

Data sample ``n`` carries the coded bits ``3n``, ``3n+1`` and ``3n+2`` in
transmitted order, mapped to a point by the label table of
:doc:`algorithm`. An 8PSK frame has ``S = ceil(N/3)`` data samples, for
example 3,414 at ``N = 10,240``. When ``N`` is not a multiple of 3, the
last sample also carries one pad bit (``N mod 3 = 2``) or two
(``N mod 3 = 1``) after bit ``N-1``. You must send the pad bits as 0,
because the block decodes them as zeros of the greatest reliability.

The length checks and results 3 and 4 (Frame length and rejection) count
the ``S`` data samples of 8PSK, plus the ``P`` pilot samples of a preamble.
Results 1 and 2 are decided at acceptance and drop every sample of the
frame in both modulations.

The pilot preamble is QPSK in both modulations. Its samples are the QPSK
points of the ``PILOT_SEQ`` indices, ``P`` is unchanged, the estimate is
computed and published as in Tap estimation, and ``ESTIMATE`` keeps its
meaning on the tap fields. In an 8PSK frame, mode 2 therefore replaces the
trellis taps 0 to ``L-1`` and the cancelled tap ``L``, and mode 3 replaces
all of taps 0 to ``L+4``.

Latency and throughput
----------------------

The throughput case is a code with ``N = 10,240``, rate 0.8 and 113 entries,
in which no two neighbouring layers share a block column (the last and first
layers included), run at 4 outer by 2 inner iterations with no early stop.
The block then accepts one sample every 3.2 cycles on average, each
equalizer pass and each decoder pass takes at most ``0.4 N`` cycles, and
each status word leaves within ``4.8 N`` cycles of the frame's last sample.

The 8PSK throughput case is the same code, run at 4 outer by 2 inner
iterations with no early stop, with an ISI profile that selects 8PSK. The
block then keeps pace with a source that offers one sample every 6.4
cycles, three quarters of the coded bit rate of the QPSK case, and its input
never falls more than 64 samples behind the source's schedule. Each equalizer pass takes at most ``0.45 N`` cycles, each
decoder pass at most ``0.4 N`` cycles, and each status word leaves within
``4.25 N`` cycles of the frame's last sample.

In other settings the work of a frame can exceed ``4.8 N`` (at 8 by 4
iterations, or for frames of a few windows where fixed pipeline delays
dominate). There a status word leaves after the frame's own passes, the
output of the frames ahead of it, and its waits for the other frame in the
loop. A pass that has started is never preempted, so before each of its own
passes a frame can wait for one pass of the other frame, older or younger.
These waits add up to at most ``2 (OUTER + 1)`` passes of the other frame.
Before its first pass a frame can also wait for a context, which the frame
ahead of it frees when it ends. The same holds for 8PSK frames outside their throughput
case, with the 8PSK passes.
