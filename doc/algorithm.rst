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

====================  =========  ============
Build parameter       Full size  Reduced size
====================  =========  ============
ISI memory ``L``      3          2
Taps                  4          3
Trellis states        64         16
Branches per step     256        64
Decoder lanes         32         8
Maximum ``N`` (bits)  16,384     2,048
====================  =========  ============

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
32, so ``S`` is a multiple of 16 and the last window holds 16 to 128
symbols in steps of 16.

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

1. Equalizer pass with a-priori LLRs ``A`` (zero when ``p = 1``), giving
   ``E``.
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
