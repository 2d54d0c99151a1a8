Bit-exact algorithm
===================

This chapter defines every value that leaves the block, to the bit. The
reference model in ``dv/model`` is written from it, and the RTL must match
the model on every frame. Where the RTL computes a value in another way (for
example modulo state metrics or a deferred syndrome check), the result must
still equal the one defined here.

All shifts written ``>>`` are arithmetic shifts of two's-complement integers,
so they round toward minus infinity. ``clamp(x, lo, hi)`` limits ``x`` to the
closed range. The block is built in two sizes, which differ only in the ISI
memory ``L`` and in limits.

===============================  =========  ============
Build parameter                  Full size  Reduced size
===============================  =========  ============
ISI memory ``L``                 3          2
Taps                             4          3
Trellis states                   64         16
Branches per step                256        64
8PSK trellis memory ``L8``       2          1
8PSK trellis states              64         8
8PSK branches per step           512        64
8PSK cancelled taps              3 to 7     2 to 6
Decoder lanes                    32         8
Maximum ``N`` (bits)             16,384     2,048
===============================  =========  ============

Each ISI profile selects QPSK or 8PSK for its frames (``MODULATION``,
:doc:`interface`). The sections before 8PSK define QPSK frames, and the
decoder, the interleaver, the exchange codes and the outer loop serve both
modulations. The last section, 8PSK, defines what differs for an 8PSK
frame.

Frame and bit order
-------------------

A frame carries one codeword of ``N`` coded bits as ``S = N/2`` QPSK symbols.
Coded bits are numbered in transmitted order ``j = 0 .. N-1``. Symbol ``n``
carries bit ``2n`` on I and bit ``2n+1`` on Q. A bit value of 0 maps to +1
and a bit value of 1 maps to -1.

A symbol is indexed by ``u = b_I + 2 b_Q`` (0 to 3), and
``x(u) = (1 - 2 b_I) + j (1 - 2 b_Q)``.

Received samples are ``y_n = (yI_n, yQ_n)``, signed 8-bit integers. Taps
``h_k`` are signed 8-bit integers in units of half a sample step, so the
channel is modelled as ``2 y_n = sum_{k=0..L} h_k x_{n-k}`` plus noise, with
symbols before the frame unknown.

Log-likelihood ratios (LLRs) are positive when bit 0 is more likely. The
equalizer and the decoder compute the LLRs they pass to each other as 6-bit
signed integers limited to -31 to +31, in units of one half, and the block
stores them between the two as codes (see Exchange codes). Branch and state
metrics are costs in units of one quarter, and smaller is more likely.

Branch metrics
--------------

A branch at step ``n`` is indexed by ``b = sum_{k=0..L} 4^k u_{n-k}``. It
leaves state ``b >> 2`` (the ``L`` symbols before ``n``) and enters state
``b mod 4^L`` (the ``L`` symbols up to ``n``). Symbol ``k`` of branch ``b``
is ``u_k(b) = (b >> 2k) & 3``.

The ISI profile holds taps ``h_k = (hI_k, hQ_k)``, signed 8-bit, and the
descriptor holds the noise scale ``sigma``, unsigned 8-bit.

Energy table, computed once each time a frame enters the equalizer::

    SI_b = sum_k ( hI_k * xI(u_k(b)) - hQ_k * xQ(u_k(b)) )
    SQ_b = sum_k ( hI_k * xQ(u_k(b)) + hQ_k * xI(u_k(b)) )
    e_b  = (sigma * (SI_b^2 + SQ_b^2)) >> 12

Per sample, the products with the conjugated taps, the correlation terms
(four for each tap, so 16 at the full size and 12 at the reduced size) and
the sample energy::

    cI_k   = yI * hI_k + yQ * hQ_k
    cQ_k   = yQ * hI_k - yI * hQ_k
    t_k(u) = (sigma * (cI_k * xI(u) + cQ_k * xQ(u))) >> 10
    v      = (sigma * (yI^2 + yQ^2)) >> 10

Channel metric of branch ``b``, never negative::

    m_b = max(0, v - sum_k t_k(u_k(b)) + e_b)

This is ``sigma * |2y - S_b|^2 / 4096`` with three separate rounding points.
Metrics are natural-log costs when ``sigma = 2048 / var``, where ``var`` is
the noise variance of one sample component in squared sample steps.
The common term ``v`` is included before the limit, so the most likely
branches stay small and only unlikely branches reach the limit.

The a-priori LLRs ``A_2n`` and ``A_2n+1`` of the new symbol's two bits enter
as penalties. A bit of value ``c`` with a-priori LLR ``A`` costs
``pen(c, A) = max(0, -A)`` when ``c = 0`` and ``max(0, A)`` when ``c = 1``.
The branch metric is::

    gamma_n(b) = min(511, m_b + 2 * (pen(b_I, A_2n) + pen(b_Q, A_2n+1)))

where ``b_I`` and ``b_Q`` are the bits of ``u_0(b)``. Branch metrics are
therefore 9-bit unsigned (7 integer and 2 fraction bits). On a frame's first
outer pass every a-priori LLR is zero.

Interference cancellation
-------------------------

The trellis models taps 0 to ``L``. Each ISI profile also holds four extra
taps ``g_j = (gI_j, gQ_j)``, ``j = 0 .. 3``, signed 8-bit in half sample
steps, which stand for taps ``L+1+j`` of the channel. Their interference is
cancelled with soft symbols made from the a-priori LLRs of the pass, so the
channel is modelled as::

    2 y_n = sum_{k=0..L} h_k x_{n-k} + sum_{j=0..3} g_j x_{n-L-1-j} + noise

The soft value of a bit with a-priori LLR ``A`` is ``xs(A) = T(A)`` for
``A >= 0`` and ``-T(-A)`` for ``A < 0``, where ``T`` is a table of 32
entries in sixteenths::

    T(a) = round(16 * tanh(a / 4)),  a = 0 .. 31

=====  ==============================================================
``a``  ``T(a)``
=====  ==============================================================
0-7    0, 4, 7, 10, 12, 14, 14, 15
8-15   15, 16, 16, 16, 16, 16, 16, 16
16-31  16
=====  ==============================================================

``tanh(a / 4)`` is the mean of a bit's symbol value when ``A`` counts half
units. The soft symbol of symbol ``n`` is ``xsI_n = xs(A_2n)`` and
``xsQ_n = xs(A_2n+1)``. A symbol before the frame has a soft symbol of zero.

Every a-priori LLR is the expansion of a code of table ``LAMBDA_D`` (see
Exchange codes), so a soft value depends on the code alone. A code with index
``q`` gives::

    xs = T(LAMBDA_D[q])    when its sign bit is 0
    xs = -T(LAMBDA_D[q])   when its sign bit is 1

The table of Exchange codes lists ``T(LAMBDA_D[q])``. Only those soft
values and their negatives occur.

The interference, in sixteenths of a half sample step::

    II_n = sum_{j=0..3} ( gI_j * xsI_{n-L-1-j} - gQ_j * xsQ_{n-L-1-j} )
    IQ_n = sum_{j=0..3} ( gI_j * xsQ_{n-L-1-j} + gQ_j * xsI_{n-L-1-j} )

and the cancelled sample, with half of it rounded up::

    y'I_n = clamp(yI_n - ((II_n + 16) >> 5), -128, 127)
    y'Q_n = clamp(yQ_n - ((IQ_n + 16) >> 5), -128, 127)

The cancelled sample ``y'_n`` takes the place of ``y_n`` in every formula of
the branch metrics above, the sample energy ``v`` included. The energy table
covers taps 0 to ``L`` only and is unchanged. ``A`` is the a-priori LLR held
at the start of the pass, as everywhere in the pass.

On a frame's first outer pass every ``A`` is zero, so ``y' = y``. A profile
whose extra taps are all zero also gives ``y' = y``, so such a frame decodes
exactly as if the cancellation of this section were left out.

Tap estimation
--------------

A frame whose ISI profile has ``ESTIMATE`` set (:doc:`interface`) begins with
``P = 8 + 16 M`` pilot samples, ``M`` being 1, 2, 4 or 8. The pilot sequence
holds 16 symbol indices ``s_0 .. s_15``, and preamble symbol ``i`` is
``p_i = x(s_((i + 8) mod 16))``. The channel model above holds for the
preamble too, so samples 8 to ``P-1`` see a periodic input through taps 0 to
``L+4``.

For every tap ``k = 0 .. L+4`` the block correlates the samples
``i = 8 .. P-1`` with the conjugated pilot symbol ``k`` steps earlier::

    cI_k = sum_i ( yI_i * xI(p_(i-k)) + yQ_i * xQ(p_(i-k)) )
    cQ_k = sum_i ( yQ_i * xI(p_(i-k)) - yI_i * xQ(p_(i-k)) )

Each term is plus or minus ``yI_i + yQ_i`` or ``yI_i - yQ_i``. The sums need
17 bits. With a sequence of perfect periodic autocorrelation one period
gives ``16 h_k``, so with ``m = log2 M`` the estimate is::

    hI_k = clamp((cI_k + 8 M) >> (4 + m), -128, 127)
    hQ_k = clamp((cQ_k + 8 M) >> (4 + m), -128, 127)

Halves are rounded up. ``SAT`` is 1 when any of the ``2 (L+5)`` components
was limited. Taps 0 to ``L`` of the estimate are ``h_0 .. h_L`` and its extra
taps are ``g_j = h_(L+1+j)``.

The mode decides what the frame is decoded with:

====  ==============================================================
Mode  Taps used for the frame
====  ==============================================================
0     The profile's taps and extra taps, no preamble
1     The profile's taps and extra taps, the estimate is published only
2     Estimated taps 0 to ``L``, the profile's extra taps
3     Estimated taps 0 to ``L`` and estimated extra taps
====  ==============================================================

The data samples are numbered from 0 after the preamble, so ``y_0`` is
sample ``P`` of the sample frame, and the symbols before ``y_0`` are treated
as unknown exactly as in a frame without a preamble. In mode 3 the estimated
extra taps are cancelled like any extra taps.

Windows and engines
-------------------

A frame of ``S`` symbols has ``W = ceil(S/128)`` windows. Window ``w`` covers
symbols ``128w`` up to ``min(128w + 128, S) - 1``. ``N`` is a multiple of
32, so in a QPSK frame ``S`` is a multiple of 16 and the last window holds
16 to 128 symbols in steps of 16.

Engine 0 takes windows ``0 .. W0-1`` with ``W0 = ceil(W/2)``, and engine 1
takes the rest. A frame of one window uses engine 0 only.

Every a-priori LLR used in an equalizer pass is the expansion of the code
held at the start of that pass, although the pass writes the codes of its
extrinsic LLRs over the same words.

Forward recursion
-----------------

``alpha_n(s)`` is the metric of state ``s`` after symbol ``n``::

    alpha_n(s) = min over b with (b mod 4^L) = s of ( alpha_{n-1}(b >> 2) + gamma_n(b) )

Engine 0 starts with ``alpha_{-1}(s) = 0`` for every state. Engine 1 starts
with ``alpha_{a-17}(s) = 0`` for every state, where ``a = 128 W0`` is its
first symbol, and runs the recursion over the 16 warm-up symbols ``a-16`` to
``a-1`` before its first window. Each engine then runs on without restart
through all of its windows.

Backward recursion
------------------

For window ``[a, e)`` the backward recursion starts at ``f = min(e + 16, S)``
with ``beta_{f-1}(s) = 0`` for every state::

    beta_{n-1}(s') = min over b with (b >> 2) = s' of ( gamma_n(b) + beta_n(b mod 4^L) )

It runs over the warm-up symbols ``e`` to ``f-1`` (none in the frame's last
window) and then over the window, for ``n = f-1`` down to ``a+1``. The
warm-up of engine 0's last window reads samples and a-priori LLRs of engine
1's first window.

LLR and extrinsic output
------------------------

For symbol ``n`` of window ``[a, e)`` and every branch ``b``::

    Lambda_n(b) = alpha_{n-1}(b >> 2) + gamma_n(b) + beta_n(b mod 4^L)

with ``alpha_{-1} = 0`` for the frame's first symbol. For bit ``i`` of the
symbol (``i = 0`` for I, ``1`` for Q)::

    L_i = min over b with bit i of u_0(b) = 1 of Lambda_n(b)
        - min over b with bit i of u_0(b) = 0 of Lambda_n(b)
    E_{2n+i} = clamp((L_i - 2 A_{2n+i}) >> 1, -31, 31)

``E`` is the equalizer's extrinsic LLR, in transmitted order.

State metric width
------------------

The RTL keeps state metrics modulo ``2^12`` and compares two metrics by the
sign of their 12-bit difference. With branch metrics in 0 to 511 every state
reaches every other in ``L`` steps, so the spread of the metrics of one step
is at most ``3 x 511`` and two candidates of one state differ by at most
``4 x 511 = 2044``, which is below ``2^11``. The modulo compare then agrees
with the true compare, and the outputs above are exact. The formal proofs in
``dv/formal`` check both statements at small size. The bound depends only on the
branch metric range. Cancellation changes the sample, not the range of
``y'`` (the same 8-bit range as ``y``) or the limit of 511, so the bound and
the proofs hold with it. An expanded a-priori LLR lies in -31 to 31 like a
6-bit one, so they also hold with exchange codes.

Interleaver
-----------

The code profile sets the column count ``C = m Z / 32`` with ``m`` in
{1, 2, 4}, and ``R = N / C``. Codeword bit ``i`` is transmitted at position::

    pi(i) = (i mod C) * R + (i div C)

The decoder's channel LLR of codeword bit ``i`` is
``lambda_i = store_E(E_pi(i))``. The decoder's extrinsic LLR ``D_i`` of bit
``i`` becomes the equalizer's a-priori LLR ``A_pi(i) = store_D(D_i)`` in the
next outer pass. ``store_E`` and ``store_D`` are defined below.

Exchange codes
--------------

Every LLR that passes between the equalizer and the decoder is stored as a
code of ``SRG_XCODE_IDX_W + 1`` bits, 5 bits in this release. The low
``SRG_XCODE_IDX_W`` bits (4) hold a magnitude index ``q``, and the top bit is
a sign bit. The code stands for ``LAMBDA[q]`` when the sign bit is 0 and for
``-LAMBDA[q]`` when it is 1, where ``LAMBDA`` is a constant table of
``2^SRG_XCODE_IDX_W`` magnitudes (16). ``LAMBDA[0]`` is 0, the entries rise
strictly, and none exceeds 31.

Each direction has its own table. ``LAMBDA_E`` codes the equalizer's
extrinsic LLRs ``E``, which the decoder reads as channel LLRs, and
``LAMBDA_D`` codes the decoder's extrinsic LLRs ``D``, which the equalizer
reads as a-priori LLRs. The decoder reads only codes that the equalizer
wrote, and the equalizer only codes that the decoder wrote, so the reader of
a code always knows its table. The tables of this release are
``SRG_LAMBDA_E`` and ``SRG_LAMBDA_D`` in ``rtl/srg_defs.vh``:

=====  ===============  =============  ===============  =============  ==================
``q``  ``LAMBDA_E[q]``  ``|E|`` coded  ``LAMBDA_D[q]``  ``|D|`` coded  ``T(LAMBDA_D[q])``
                        as ``q``                        as ``q``
=====  ===============  =============  ===============  =============  ==================
0      0                0              0                0-1            0
1      1                1              2                2-3            7
2      2                2              4                4-5            12
3      3                3              6                6-7            14
4      4                4              8                8-9            15
5      5                5              10               10-11          16
6      6                6              12               12-13          16
7      7                7-8            14               14-15          16
8      9                9-10           16               16-17          16
9      11               11-12          18               18-19          16
10     13               13-14          20               20-21          16
11     15               15-16          22               22-23          16
12     18               17-19          24               24-25          16
13     21               20-23          26               26-27          16
14     25               24-28          28               28-29          16
15     31               29-31          31               30-31          16
=====  ===============  =============  ===============  =============  ==================

A value ``v`` in -31 to 31 is coded with a table ``LAMBDA`` as follows. Its
index ``q`` is that of the magnitude nearest to ``|v|``, and the lower of the
two when ``|v|`` lies halfway between them. In integers, ``q`` is the number
of indices ``k`` from 1 to ``2^SRG_XCODE_IDX_W - 1`` with::

    2 |v| > LAMBDA[k-1] + LAMBDA[k]

A magnitude can lie halfway only between two neighbouring entries whose sum
is even. In ``LAMBDA_E`` these are 7 and 9, 9 and 11, 11 and 13, 13 and 15,
21 and 25, and 25 and 31, so 8, 10, 12, 14, 23 and 28 take the lower index.
In ``LAMBDA_D`` every pair of neighbours ties except 28 and 31, so each odd
magnitude from 1 to 27 takes the lower index.

The sign bit is 1 only when ``v`` is negative and ``q`` is not zero. A value
that rounds to index 0 is therefore stored as the all-zero code whatever its
sign, and no negative zero is ever written. With ``LAMBDA_D``, for example,
-1 lies halfway between 0 and 2, takes index 0 and is stored as the all-zero
code. With ``LAMBDA_E``, whose entry 1 is 1, -1 takes index 1 and keeps its
sign. A stored word thus depends on the values alone.

The expansion of a code is ``LAMBDA[q]``, negated when the sign bit is set.
``store(v)`` is the expansion of the code of ``v``, the value that the reader
sees. ``store_E`` uses ``LAMBDA_E`` and ``store_D`` uses ``LAMBDA_D``.

The codes are written and read at these points of the outer loop:

* The equalizer codes each extrinsic LLR ``E`` with ``LAMBDA_E`` as it
  writes it, and the decoder reads ``lambda_i = store_E(E_pi(i))`` in every
  sweep that uses a channel LLR.
* The decoder codes each extrinsic LLR ``D`` with ``LAMBDA_D`` as it writes
  it, and the equalizer's a-priori LLR is its expansion,
  ``A_pi(i) = store_D(D_i)``, in the branch metrics, in the extrinsic output
  and, through the soft values, in the cancellation.

Every other computation of this chapter works on the expanded 6-bit values.

Code
----

A code profile describes a quasi-cyclic code with lifting size ``Z``
(a multiple of 32 up to 256), ``n_b`` block columns and ``m_b`` block rows.
``N = n_b Z`` and ``K = (n_b - m_b) Z``. The profile lists its nonzero blocks
layer by layer, in the order in which the decoder processes them. Each entry
gives a block column ``c`` and a shift ``s``, and the last entry of each layer
is marked. Layer ``l`` is the ``l``-th group of entries in the list, and the
position of an entry within its layer is its edge index ``e`` (0 to 31).

Entry ``(c, s)`` of layer ``l`` connects check ``t`` of the layer
(``t = 0 .. Z-1``) to codeword bit ``c Z + ((t + s) mod Z)``. The code is
systematic, so bits ``0 .. K-1`` are the information bits.

Decoder
-------

The decoder runs layered normalized min-sum. Its values are:

============================  ===========  ========================
Value                         Range        Note
============================  ===========  ========================
Channel LLR ``lambda``        -31 to 31    6 bits, expanded from a
                                           code
Posterior ``P``               -127 to 127  8 bits
Variable message ``Q``        -127 to 127  8 bits
Stored minima ``m1``, ``m2``  0 to 31      already scaled
Check message ``R``           -31 to 31
Scale ``alpha``               1 to 16      sixteenths
============================  ===========  ========================

``sat8(x) = clamp(x, -127, 127)``. The sign of a value is 1 when it is below
zero.

Each check ``t`` of each layer keeps a compressed message: minima ``m1`` and
``m2``, index ``idx`` and sign product ``p``, and each of its edges keeps the
sign ``q_e`` of its last variable message. The old message of edge ``e`` is::

    R_old(e) = (p xor q_e) ? -M : M,   M = (e = idx) ? m2 : m1

In the first LDPC iteration of a frame's first outer pass every ``R_old`` is
zero, whatever the memories hold.

**Initial posterior.** On the first outer pass ``P_v = lambda_v``. On a
later pass ``P_v = lambda_v`` with the new channel LLRs, and then, for each
layer in list order and each entry of the layer in list order, every check
``t`` adds the stored message of its edge::

    P_v = sat8(P_v + R_old(e))

**Layer update.** For each layer in list order and each check ``t``:

1. For each edge ``e`` (entries in list order) with bit ``v``:
   ``Q_e = sat8(P_v - R_old(e))``.
2. With ``a_e = min(|Q_e|, 31)``, starting from ``min1 = min2 = 31`` and
   ``idx = 0``, in edge order: if ``a_e < min1`` then ``min2 = min1``,
   ``min1 = a_e``, ``idx = e``; otherwise if ``a_e < min2`` then
   ``min2 = a_e``.
3. ``m1 = (min1 * alpha) >> 4``, ``m2 = (min2 * alpha) >> 4``, ``p`` is the
   XOR of the signs of all ``Q_e``, and ``q_e`` is the sign of ``Q_e``.
   These replace the stored message.
4. For each edge: ``R_new(e) = (p xor q_e) ? -M : M`` with the new values,
   and ``P_v = sat8(Q_e + R_new(e))``.

A block column appears at most once in a layer, so the checks of a layer touch
distinct bits and the order of the steps above between checks does not matter.

**Decisions and stop rule.** The decision of bit ``v`` is 1 when ``P_v < 0``.
After every LDPC iteration (one pass over all layers) the syndrome of the
decisions is computed. Check ``t`` of layer ``l`` is satisfied when the XOR of
the decisions of its bits is zero. The frame stops at the first iteration
whose decisions satisfy every check.

**Extrinsic output.** At the end of a decoder pass that does not stop the
frame, the extrinsic LLR of bit ``v`` is
``D_v = clamp(P_v - lambda_v, -31, 31)``.

Outer loop
----------

The descriptor gives the maximum number of outer iterations ``O`` (1 to 8)
and the LDPC iterations per outer pass ``I`` (1 to 4). For pass
``p = 1 .. O``:

1. Equalizer pass with a-priori LLRs ``A`` (zero when ``p = 1``, except
   the pad bits of an 8PSK frame), giving ``E``.
2. ``lambda_i = store_E(E_pi(i))``.
3. Decoder pass: initial posterior, then up to ``I`` iterations, each
   followed by the stop check.
4. If the frame has not stopped and ``p < O``, ``A_pi(i)`` is set to
   ``store_D(D_i)``.

A frame that stops in iteration ``i`` of pass ``p`` is converged, with outer
count ``p``, inner count ``i``, no unsatisfied checks, and the decisions of
that iteration. A frame that never stops is not converged, with outer count
``O``, inner count ``I``, the decisions of its last iteration, and the number
of checks (over all layers and all ``t``) that those decisions leave
unsatisfied.

The information bits of a decoded frame are the decisions of bits
``0 .. K-1``. They leave 32 to a word, bit ``r`` of word ``w`` being
information bit ``32w + r``.

8PSK
----

An 8PSK frame is equalized by a reduced-state trellis. The trellis models
taps 0 to ``L-1`` with memory ``L8 = L - 1``, and tap ``L`` joins the four
extra taps in the interference cancellation, so five taps (``L`` to
``L+4``) are cancelled. The decoder, the interleaver, the exchange codes and
the outer loop are those of the sections above, with three coded bits a
symbol in place of two. Where this section does not say otherwise, a
definition above holds unchanged.

Points and labels
~~~~~~~~~~~~~~~~~

An 8PSK symbol is the angle index ``u = 0 .. 7``. Its point is::

    x(u) = sqrt(2) * exp(j (pi/8 + u pi/4))

so ``|x|^2 = 2`` as for the QPSK points, and taps, noise scale and sample
ranges mean the same in both modulations. Every point is
``(+-alpha8, +-beta8)`` or ``(+-beta8, +-alpha8)`` with
``alpha8 = sqrt(2) cos(pi/8) = 1.30656`` and
``beta8 = sqrt(2) sin(pi/8) = 0.541196`` (named so to keep them apart from
the state metrics). Only the frame builder of the reference model uses
``x(u)``, ``alpha8`` and ``beta8``, in floating point. The block uses the
rotated taps and the soft symbol constants defined below.

The three bits of a symbol are ``b0 = 1`` when ``I < 0``, ``b1 = 1`` when
``Q < 0`` and ``b2 = 1`` when ``|I| < |Q|``. As in QPSK, a bit of value 0
stands for +1 in the soft values. The label of ``u`` is
``b0 + 2 b1 + 4 b2``:

=====  ==========  =====================  ==============  =========
``u``  Angle       Point ``(I, Q)``       ``b0 b1 b2``    Label
=====  ==========  =====================  ==============  =========
0      pi/8        (alpha8, beta8)        0 0 0           0
1      3 pi/8      (beta8, alpha8)        0 0 1           4
2      5 pi/8      (-beta8, alpha8)       1 0 1           5
3      7 pi/8      (-alpha8, beta8)       1 0 0           1
4      9 pi/8      (-alpha8, -beta8)      1 1 0           3
5      11 pi/8     (-beta8, -alpha8)      1 1 1           7
6      13 pi/8     (beta8, -alpha8)       0 1 1           6
7      15 pi/8     (alpha8, -beta8)       0 1 0           2
=====  ==========  =====================  ==============  =========

The half-turn ``u + 4`` (mod 8) gives ``x(u + 4) = -x(u)``, flips ``b0``
and ``b1`` and keeps ``b2``.

Each point is a QPSK point turned by ``-pi/8`` or ``+pi/8``::

    x(u) = exp(-j pi/8) xq(u >> 1)   for even u
    x(u) = exp(+j pi/8) xq(u >> 1)   for odd u
    xq(m) = (1 + j) j^m

``xq(m)`` is the QPSK point ``x`` of the QPSK index 0, 1, 3 and 2 for
``m`` = 0, 1, 2 and 3, and ``xq(m + 2) = -xq(m)``.

Frame and bit order
~~~~~~~~~~~~~~~~~~~

A frame of ``N`` coded bits carries ``S = ceil(N/3)`` symbols. The block
computes it as::

    S = ((N + 2) * 43691) >> 17

which equals ``ceil(N/3)`` for every ``N`` that is a multiple of 32 up to
16,384. Symbol ``n`` carries the transmitted bits ``3n`` as ``b0``,
``3n+1`` as ``b1`` and ``3n+2`` as ``b2``. When ``N`` is not a multiple of
3, the last symbol also carries pad bits at positions ``N`` (when
``N mod 3 = 2``) or ``N`` and ``N+1`` (when ``N mod 3 = 1``), which are
transmitted as 0.

The extrinsic and a-priori LLRs of bits ``0 .. N-1`` keep their transmitted
order in the exchange, so symbol ``n`` uses positions ``3n`` to ``3n+2``.
The pad bits are never written. Their a-priori LLR is +31, the expansion of
the ``LAMBDA_D`` code of index 15 and sign bit 0, in every equalizer pass,
the first included. They are the only bits of a first pass whose a-priori
LLR is not zero.

The channel model of Interference cancellation holds with the 8PSK points,
taps 0 to ``L`` and the extra taps ``g_j`` (tap ``L+1+j``)::

    2 y_n = sum_{k=0..L+4} h_k x_{n-k} + noise,   h_{L+1+j} = g_j

Rotated taps
~~~~~~~~~~~~

The correlation terms and the energy table use taps 0 to ``L8`` of the
frame, each turned by ``-pi/8`` (for even symbols) and by ``+pi/8`` (for
odd symbols) and rounded to 9-bit signed integers, halves up::

    hEI_k = (hI_k * 237 + hQ_k * 98 + 128) >> 8
    hEQ_k = (hQ_k * 237 - hI_k * 98 + 128) >> 8
    hOI_k = (hI_k * 237 - hQ_k * 98 + 128) >> 8
    hOQ_k = (hQ_k * 237 + hI_k * 98 + 128) >> 8

237 and 98 are ``cos(pi/8)`` and ``sin(pi/8)`` in units of 1/256
(``SRG_ROT_COS`` and ``SRG_ROT_SIN``). Every component lies in -167 to 167
(tap 127 + 127j gives 166 + 69j as ``hE``). ``hr_k(u)`` is ``hE_k`` for
even ``u`` and ``hO_k`` for odd ``u``. The rotated taps are computed each
time a frame enters the equalizer, with the energy table.

Branch metrics
~~~~~~~~~~~~~~

A branch at step ``n`` is indexed by ``b = sum_{k=0..L8} 8^k u_{n-k}``,
with ``u_k(b) = (b >> 3k) & 7``. It leaves state ``b >> 3`` (the ``L8``
symbols before ``n``) and enters state ``b mod 8^L8`` (the ``L8`` symbols
up to ``n``). A state holds its newest symbol in the low three bits. At the
full size a state is ``u_0 + 8 u_1`` and a branch ``u_0 + 8 u_1 + 64 u_2``.

Per sample, the correlation term of tap ``k`` (0 to ``L8``) and symbol ``u``
(0 to 7), with ``hr = hr_k(u)`` and ``xq = xq(u >> 1)``::

    cI_k(u) = yI * hrI + yQ * hrQ
    cQ_k(u) = yQ * hrI - yI * hrQ
    t_k(u)  = (sigma * (cI_k(u) * xqI + cQ_k(u) * xqQ)) >> 10

The sample energy ``v`` is as for QPSK, and ``y`` is the cancelled sample
``y'`` of 8PSK cancellation below. There are 8 correlation terms a tap, 24
at the full size and 16 at the reduced size. Because
``xq((u + 4) >> 1) = -xq(u >> 1)``, ``t_k(u + 4)`` is the shift of the
negated product. It is not ``-t_k(u)``, which differs from it by one
whenever the product is not a multiple of 1024.

The energy of a branch is read from a table of ``8^L8`` classes (64 at the
full size and 8 at the reduced size). The class of branch ``b`` is formed
from the differences ``d_i = (u_i(b) - u_0(b)) mod 8``, ``i = 1 .. L8``::

    class(b) = d_1 + 8 d_2          (full size)
    class(b) = d_1                  (reduced size)

The entry of a class is computed from its canonical branch, whose symbols
are ``0, d_1, .., d_L8``, with ``d_0 = 0``::

    SI = sum_{i=0..L8} ( hrI_i(d_i) * xqI(d_i >> 1) - hrQ_i(d_i) * xqQ(d_i >> 1) )
    SQ = sum_{i=0..L8} ( hrI_i(d_i) * xqQ(d_i >> 1) + hrQ_i(d_i) * xqI(d_i >> 1) )
    e(class) = (sigma * (SI^2 + SQ^2)) >> 12

and ``e_b = e(class(b))`` for every branch. A turn of every symbol of a
branch by an eighth of a turn keeps its class, but after rounding not always the sum
of its own rotated taps, so the table entry and not the branch's own sum
defines ``e_b``.

The channel metric and the branch metric are::

    m_b        = max(0, v - sum_{i=0..L8} t_i(u_i(b)) + e_b)
    gamma_n(b) = min(511, m_b + 2 * (pen(b0, A_3n) + pen(b1, A_3n+1) + pen(b2, A_3n+2)))

where ``b0``, ``b1`` and ``b2`` are the bits of ``u_0(b)`` and ``pen`` is
the penalty of QPSK. ``A`` is the expansion of the code held at the start
of the pass, +31 for a pad bit.

Recursions
~~~~~~~~~~

The forward and backward recursions are::

    alpha_n(s)     = min over b with (b mod 8^L8) = s of ( alpha_{n-1}(b >> 3) + gamma_n(b) )
    beta_{n-1}(s') = min over b with (b >> 3) = s' of ( gamma_n(b) + beta_n(b mod 8^L8) )

The windows, the engine split and the start values are those of QPSK, with
``W = ceil(S/128)`` and ``W0 = ceil(W/2)``. Engine 1 starts with
``alpha_{a-17}(s) = 0`` at ``a = 128 W0`` and runs forward over the warm-up
symbols ``a-16`` to ``a-1``. The backward recursion of window ``[a, e)``
starts at ``f = min(e + 16, S)`` with ``beta_{f-1}(s) = 0``.

``S`` of an 8PSK frame need not be a multiple of 16, so the last window can
hold fewer than 16 symbols (11 at ``N = 416`` and at ``N = 4,640``). The
backward warm-up of the window before it then runs over the symbols that
remain, ``e`` to ``S-1``, from equal metrics at the frame end, as the last
window itself does. When that window is engine 0's last, its warm-up reads
only the symbols of engine 1's window that exist. No sample at or after
``S``, and no exchange position at or after ``N`` other than the pads
defined above, enters any value of the frame.

LLR and extrinsic output
~~~~~~~~~~~~~~~~~~~~~~~~

For symbol ``n`` and every branch ``b``::

    Lambda_n(b) = alpha_{n-1}(b >> 3) + gamma_n(b) + beta_n(b mod 8^L8)

with ``alpha_{-1} = 0``. For bit ``i`` of the label of ``u_0(b)``
(``i`` = 0, 1, 2)::

    L_i = min over b with bit i = 1 of Lambda_n(b)
        - min over b with bit i = 0 of Lambda_n(b)
    E_{3n+i} = clamp((L_i - 2 A_{3n+i}) >> 1, -31, 31)

``E`` is coded with ``LAMBDA_E`` as for QPSK. Only the positions ``0 .. N-1``
are written, and the values of pad positions are dropped.

State metric width
~~~~~~~~~~~~~~~~~~

Every state reaches every other in ``L8`` steps, so the spread of the
metrics of one step is at most ``L8 x 511`` and two candidates of one state
differ by at most ``(L8 + 1) x 511``, which is ``3 x 511 = 1,533`` at the
full size and below ``2^11 = 2,048``. The 12-bit modulo metrics and
the modulo compare of QPSK therefore hold in 8PSK, and the outputs above are
exact.

Two-cycle step
~~~~~~~~~~~~~~

The RTL takes an 8PSK step in two cycles. The first cycle takes the branches
whose folded symbol (the oldest symbol forward, the newest backward) is 0 to
3, and the second cycle their half-turns, which are all the other branches.
A half-turned branch has the class of the branch it turns, correlation terms
that are the shifts of the negated products, and the penalties of ``b0`` and
``b1`` for the other bit value. Each state keeps the best of its first-cycle
candidates and selects in the second cycle among that value and its four
new candidates, a five-way select. The minimum does not depend on the order in which candidates are
compared, so the metrics equal the one-step definitions above.

In the LLR the backward stream's first cycle holds the symbols ``u_0`` = 0
to 3 (``Q > 0``) and its second cycle the symbols 4 to 7. The RTL forms the
minimum of ``Lambda_n`` over the branches of each symbol, four symbols a
cycle, and each bit then takes the minimum of the four symbols on each side.
Bit ``b1`` separates the two cycles exactly. These are the minima defined
above, formed in another order.

8PSK cancellation
~~~~~~~~~~~~~~~~~

The soft value ``xs`` of a bit is that of QPSK, ``+-T(LAMBDA_D[q])`` in
sixteenths. The 8PSK soft symbol of symbol ``n``, from the soft values
``xs0``, ``xs1`` and ``xs2`` of bits ``3n`` to ``3n+2``, is formed from
magnitudes and then signs::

    mI = (|xs0| * (16 * 118 + 49 * xs2) + 1024) >> 11
    mQ = (|xs1| * (16 * 118 - 49 * xs2) + 1024) >> 11
    xsI_n = -mI when the sign bit of the code of bit 3n is 1, else mI
    xsQ_n = -mQ when the sign bit of the code of bit 3n+1 is 1, else mQ

``xs2`` is signed, and every value inside the shifts is positive. A code of
index 0 gives a magnitude of 0, so the sign rule is the same as taking the
sign of ``xs0`` and ``xs1``. The constants are ``c = 118/128`` and
``d = 49/128``, ``cos(pi/8)`` and ``sin(pi/8)`` rounded to the nearest
1/128 (``SRG_PSK8_SOFT_C`` and ``SRG_PSK8_SOFT_D``), so ``mI`` is
``16 |T0| (c + d T2)`` rounded, with ``Ti = xsi / 16``, and the soft symbol
is, up to rounding, the mean of the 8PSK point when the three bits are
independent. ``xsI`` and ``xsQ`` lie in -21 to 21. A symbol before
the frame has a soft symbol of zero.

Interference is cancelled over the five taps ``k = L .. L+4``, tap ``L``
being the frame's tap ``h_L`` and taps ``L+1`` to ``L+4`` the extra taps
``g_0`` to ``g_3``::

    II_n = sum_{k=L..L+4} ( hI_k * xsI_{n-k} - hQ_k * xsQ_{n-k} )
    IQ_n = sum_{k=L..L+4} ( hI_k * xsQ_{n-k} + hQ_k * xsI_{n-k} )
    y'I_n = clamp(yI_n - ((II_n + 16) >> 5), -128, 127)
    y'Q_n = clamp(yQ_n - ((IQ_n + 16) >> 5), -128, 127)

``|II_n|`` and ``|IQ_n|`` are at most 26,880, so they fit the 16 bits of
QPSK cancellation. No sample of the frame uses the soft symbol of the last
symbol, so the pad bits never enter the
cancellation. On a first pass every other ``A`` is zero, so ``y' = y`` and
tap ``L`` acts as noise on that pass.

Tap estimation in 8PSK
~~~~~~~~~~~~~~~~~~~~~~

The pilot preamble of an 8PSK frame is a QPSK preamble, defined and
estimated as in Tap estimation, and the modes keep their meaning on the
taps. In modes 2 and 3 the estimated taps 0 to ``L`` replace the frame's
taps 0 to ``L``, so they set both the trellis taps (0 to ``L-1``) and the
cancelled tap ``L``.
