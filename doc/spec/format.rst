.. ============================================================================
.. format.rst : burst format and the code
.. ============================================================================

Burst Format and Code
=====================

Burst layout
------------

A burst is a continuous run of PPM symbols. The frame fields ahead of the
payload always use M=16 symbol timing, which is 16 data slots followed by
4 guard slots, 20 slots a symbol. Acquisition and header decoding therefore
never depend on the payload mode. The fields are listed below in the order
they are sent.

=========== ============ =====================================================
Field       Symbols      Content
=========== ============ =====================================================
Preamble    512          A pulse in slot 0 of every symbol
Sync marker 32           A pulse in slot ``SYNC_TABLE[i]`` of symbol i
Header      128          16 header bits, each sent as 8 identical symbols
Pad         8            No pulse
Payload     N codewords  Back-to-back codewords at the header's M and rate
=========== ============ =====================================================

Slots are numbered from 0 at the start of a symbol. Slots M to 1.25·M − 1 are
guard slots and never carry a pulse.

Sync marker
-----------

The sync marker table is given below, symbol 0 first. Its entries avoid
slot 0 and slot 8, so it does not correlate with the preamble or the header.
Against any shift of itself, with preamble symbols before it, at most 2 of
its 32 pulses coincide.

.. code-block:: text

   10 15  9  3  6  2  5  9 14 15 15 12  5  4  7 13
   11  7 14  3 11  7 12 13  4 10  5 14 15  3  9  3

Header
------

The header carries 11 information bits in an extended Hamming (16,11)
codeword. The information bits are defined in the following table.

======== ============= ========================================================
Bits     Field         Encoding
======== ============= ========================================================
i[1:0]   PPM order     0 is M=16, 1 is M=32, 2 is M=64, 3 is M=128
i[3:2]   Code rate     0 is 1/3, 1 is 1/2, 2 is 2/3, 3 is reserved
i[10:4]  Count         Number of codewords in the payload, less one
======== ============= ========================================================

The codeword has positions p = 0 to 15. The information bits i[0] to i[10]
are placed in that order at positions 3, 5, 6, 7, 9, 10, 11, 12, 13, 14 and
15. The parity bit at position k, for k = 1, 2, 4 and 8, is the XOR of the
bits at every other position p in 1 to 15 with p AND k nonzero. Position 0
holds the XOR of positions 1 to 15, so the XOR of all 16 bits is zero.
Position 0 is sent first and position 15 last.

Each header bit is sent as 8 symbols with the pulse in slot 0 for a zero and
in slot 8 for a one. The receiver sums the counts of slot 0 over the 8
symbols into z0 and those of slot 8 into z1, and decides a one when z1 > z0.

Decoding forms the syndrome S, the XOR of the position numbers p in 1 to 15
whose bit is one, and the overall parity Q, the XOR of all 16 bits. The
outcomes are listed below.

======== ======== ============================================================
Q        S        Outcome
======== ======== ============================================================
0        0        No error
1        any      Single error at position S (position 0 when S = 0), corrected
0        nonzero  Uncorrectable
======== ======== ============================================================

A header is in error when it is uncorrectable, when its rate code is 3, or
when its PPM order is above the build's MAX_M.

Payload and codeword
--------------------

A codeword is 16,800 coded bits. At PPM order M it holds 16,800/log2(M)
symbols, which is 4,200, 3,360, 2,800 or 2,400 symbols at M = 16, 32, 64 or
128. The payload carries the number of codewords given by the header (or the
forced mode) back to back, with no gap or marker between them.

The user data length K depends on the code rate r as shown below.

====== ============= ============== ==============
Rate   User bits K   Trellis steps  Data beats
====== ============= ============== ==============
1/3    5,566         5,600          87
1/2    8,366         8,400          131
2/3    11,166        11,200         175
====== ============= ============== ==============

Encoder chain
-------------

CRC
^^^

The CRC is CRC-32/MPEG-2: polynomial 0x04C11DB7, initial value 0xFFFFFFFF,
no reflection and no final XOR. The user bits u[0] to u[K−1] enter a 32-bit
register R in order. For each bit x, f = R[31] XOR x, R is shifted left by
one, and R is XORed with the polynomial when f is one. The CRC is the final
R. It is appended most significant bit first, giving the block
b[0..K+31] = u[0..K−1], R[31], ..., R[0]. Running the same register over all
K+32 bits of an error-free block leaves R = 0. The check value of the ASCII
string ``123456789``, each byte sent most significant bit first, is
0x0376E6E7.

Scrambling
^^^^^^^^^^

The block is XORed with a PRBS15 sequence, so that user data of any regular
pattern does not map to long runs of one PPM symbol. A 15-bit register Q
starts at 0x7FFF for every codeword. For k = 0 to K+31, s[k] = Q[14] XOR
Q[13], Q is shifted left by one with s[k] entering Q[0], and
w[k] = b[k] XOR s[k]. Two zero tail bits follow, w[K+32] = w[K+33] = 0,
so the trellis input w has L = K+34 steps. The tail is not scrambled.

Convolutional code
^^^^^^^^^^^^^^^^^^

The outer code is a 4-state feed-forward code of rate 1/3 with generators
1+D², 1+D+D² and 1+D+D² (5, 7 and 7 in octal). The state before step t is
(w[t−1], w[t−2]), numbered 2·w[t−1] + w[t−2], and starts at 0. Step t gives
the three bits p0 = w[t] XOR w[t−2], p1 = w[t] XOR w[t−1] XOR w[t−2] and
p2 = p1. The tail leaves the trellis in state 0.

Puncturing keeps the bits listed in the following table. The kept bits of
one step are adjacent in the coded sequence c[0..16799], in the order p0,
p1, p2.

====== ============================ ==========================
Rate   Kept at even step t          Kept at odd step t
====== ============================ ==========================
1/3    p0, p1, p2                   p0, p1, p2
1/2    p0, p1                       p0, p1
2/3    p0, p1                       p1
====== ============================ ==========================

Note that the odd step of rate 2/3 keeps p1, not p0. With p0 kept instead,
the input pattern 1, 0, 1, 0, ... would leave every kept bit zero after its
first steps, which makes the punctured code catastrophic.

Interleaver
^^^^^^^^^^^

Coded bit c[x] is placed at d[π(x)] with
π(x) = (11·x + 210·x²) mod 16800. This is a permutation, because 11 is
coprime to 16,800 and 210 contains every prime factor of 16,800.

Accumulator and PPM mapping
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The accumulator gives a[j] = a[j−1] XOR d[j] with a[−1] = 0, starting at the
first bit of every codeword and left unterminated. With m = log2(M), symbol
i carries the accumulator bits a[m·i] to a[m·i + m − 1], the first being the
most significant bit of the symbol value v[i]. The pulse of symbol i is sent
in slot v[i].
