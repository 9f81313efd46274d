.. ============================================================================
.. decoder.rst : SCPPM decoder arithmetic and schedule
.. ============================================================================

Decoder
=======

Decoding is a serial turbo schedule on one codeword at a time. Each iteration
runs an inner phase (cpd_inner, the accumulate-PPM APP decoder) and then an
outer phase (cpd_outer, the convolutional BCJR decoder). The two share one
LLR memory in place. Both use max-log-MAP with a correction table, 16 engines
and windows of 32 steps on one position-locked schedule.

Number formats
--------------

Every metric is an integer in units of 1/4 nat. Sums and differences are
formed at a width that cannot overflow, and saturation is applied only where
this section names it. The formats are listed in the following table.

============================== ======== ======================================
Quantity                       Width    Range
============================== ======== ======================================
LLR in the LLR memory          6        −31 to 31 (−32 is never written)
Channel metric table entry     6        0 to 63, unsigned
State metric (α, β)            10       −512 to 511, saturated
Inner branch metric γ          10       −217 to 280
Inner reduced metric Γ         10       −217 to 310
Inner candidate metric μ       12       no saturation
Outer branch metric γ          8        −93 to 93
Outer candidate metric μ       12       no saturation
============================== ======== ======================================

An LLR is L = ln P(bit = 0) − ln P(bit = 1). A branch metric adds the LLR of
each of its bits that is zero, and nothing for a bit that is one.

sat6(x) clamps x to −31 to 31. satSM(x) clamps x to −512 to 511.

max*
^^^^

The two-input max* is

   max*(a, b) = max(a, b) + CORR[min(\|a − b\|, 8)]

with the correction table below, which is ln(1 + e^(−d/4)) in units of 1/4
nat, rounded to the nearest integer and cut to zero from d = 8 on.

========== === === === === === === === === ====
d          0   1   2   3   4   5   6   7   ≥ 8
CORR[d]    3   2   2   2   1   1   1   1   0
========== === === === === === === === === ====

A tree over an ordered list x[0..n−1], where n is a power of two, is x[0]
for n = 1 and otherwise max*(tree of the first n/2, tree of the last n/2).
An accumulation over a sequence of partial results y[0], y[1], ... starts
with the first one present and replaces the accumulator A with max*(A, y[c])
for each later one. Because max* depends only on the difference of its
inputs, subtracting a constant from every input subtracts it exactly from
the result.

State metrics are normalized to state 0 after every update: the new metrics
x(S) become satSM(x(S) − x(0)), so the metric of state 0 is always 0. A
known state is initialized to 0 and every other state to −128. A uniform
initialization sets every state to 0.

Segments and windows
--------------------

Each SISO splits the codeword into 16 segments, one per engine, and engine e
works on segment e.

The outer segments are 1,050 coded bits each. Engine e takes trellis steps
e·S to e·S + S − 1, with S = 350, 525 or 700 at rate 1/3, 1/2 or 2/3. Because
the puncturing period is one step at rates 1/3 and 1/2 and two steps at rate
2/3, every segment starts at the same puncturing phase and holds exactly
1,050 kept bits. Coded bit x of the codeword belongs to engine
x div 1050.

The inner segments are 1,050 accumulator bits each at M = 32, 64 and 128,
which is 210, 175 and 150 symbols. At M=16 even engines take 263 symbols and
odd engines 262. Engine e then starts at bit 1050·e for even e and at bit
1050·e + 2 for odd e, and the last symbol of an even engine ends 2 bits into
the next engine's range.

A segment of S steps (trellis steps or symbols) is cut into W = ceil(S/32)
windows. Window w holds local steps 32·w to 32·w + 31, and the steps past
S − 1 in the last window are idle. The window counts are listed in the
following table.

======================= =========== ==========
SISO and mode           Steps S     Windows W
======================= =========== ==========
Outer, rate 1/3         350         11
Outer, rate 1/2         525         17
Outer, rate 2/3         700         22
Inner, M=16             263 or 262  9
Inner, M=32             210         7
Inner, M=64             175         6
Inner, M=128            150         5
======================= =========== ==========

Schedule
^^^^^^^^

A phase runs W + 1 window slots, numbered n = 0 to W, on every engine at
once. Window slot n runs the forward recursion of window n (for n < W) and
the backward recursion with the extrinsic output of window n − 1 (for
n ≥ 1). A step takes one cycle in the outer SISO and q = M/16 cycles in the
inner SISO, so a window slot lasts 32 or 32·q cycles.

In sub-slot j = 0 to 31 of window slot n, the forward recursion handles
local step 32·n + j and the backward recursion handles local step
32·(n − 1) + 31 − j. A step past the end of the segment is idle.

The forward recursion carries α through every window of a segment. The
backward recursion of window w starts from the boundary metric described
under next-iteration initialization.

LLR memory access
^^^^^^^^^^^^^^^^^

The LLR memory holds one 6-bit LLR for each position of d, at address j for
d[j]. Its organization follows from the address.

========= ===================================
Field     Value
========= ===================================
Bank      address div 1050
Lane      address mod 6
Row       (address mod 1050) div 6
========= ===================================

The outer SISO reads the LLRs of every kept bit of a forward step at that
step's cycle, at address π(x) for coded bit x. The backward recursion writes
the extrinsic LLRs of every kept bit of its step at that step's cycle. The
inner SISO reads the LLRs of the bits of a forward symbol, bits 0 to
min(3, m−1) in the symbol's first cycle and bits 4 to m−1 in its second.
The backward recursion writes extrinsics in the same pattern. Under this
schedule no (bank, lane) takes more than one read and one write in a cycle,
for every M and rate. The first inner phase of a codeword reads no LLRs and
uses zero priors.

A phase ends only when its last write has completed, so the next phase reads
the values just written.

Registers between units
^^^^^^^^^^^^^^^^^^^^^^^

The engines of each SISO, the LLR memory and the shared inner buffers are
spread over the whole decoder. The three paths below would otherwise cross
it with no register, so each is registered where it leaves one unit or RAM,
and the schedules allow for the cycle. The registers and the cycles that
they add to a phase are listed in the following table.

=========================================== ================================= ============
Path                                        Register                          Added cycles
=========================================== ================================= ============
LLR memory read data to the outer engines   after the lane pick in cpd_outer  1 (outer)
Inner engine requests to the LLR memory     at the output of the inner route  2 (inner)
Inner window and α buffer data to engines   at the input of every engine      1 (inner)
=========================================== ================================= ============

The inner route register delays the prior reads by a cycle, which both
recursion pipelines take up, and the last write of a phase by a cycle, so
the phase ends a cycle later. The inner buffers are read a cycle ahead of
their use. The backward pipeline runs two cycles behind the forward
pipeline, so the α entry of the last step of a window is read one cycle
after it is written and never in the same cycle.

Inner SISO
----------

The inner SISO decodes the accumulator and the PPM mapping on a 2-state
trellis with one trellis step per symbol. The state is the last accumulator
bit. For start state s and symbol value v with bits a[0..m−1] (a[0] most
significant), the input bits are d[0] = a[0] XOR s and
d[k] = a[k] XOR a[k−1] for k ≥ 1. The end state is e = v AND 1.

Branch metrics
^^^^^^^^^^^^^^

For symbol i with slot counts k[v] and priors L[0..m−1] of its d bits,

   γ(s, v) = T[k[v]] + Σ over k with d[k] = 0 of L[k]

where T is the codeword's 16-entry channel metric table.

The symbol's slots are handled in chunks of 16, chunk c holding
v = 16·c to 16·c + 15, one chunk a cycle. For each start state s and end
state e, the chunk's partial result is the tree over the 8 values γ(s, v)
of the chunk with v AND 1 = e, in ascending order of v. Γ(s→e) is the
accumulation of the partial results over the chunks in order.

Recursions
^^^^^^^^^^

The forward and backward recursions are

   α[i+1](e) = max*(α[i](0) + Γ(0→e), α[i](1) + Γ(1→e))

   β[i](s) = max*(Γ(s→0) + β[i+1](0), Γ(s→1) + β[i+1](1))

each followed by normalization to state 0.

Extrinsic output
^^^^^^^^^^^^^^^^

For symbol i the candidate metric of start state s and value v is

   μ(s, v) = α[i](s) + γ(s, v) + β[i+1](v AND 1)

For bit k and value b, the chunk's partial result is the tree over the
candidates (s, v) of the chunk with d[k] = b, listed with s = 0 first and v
ascending within each s. A chunk holds 16 or 32 such candidates, or none, in
which case it has no partial result. A[b] is the accumulation of the partial
results over the chunks in order. The extrinsic LLR written for bit k is

   sat6(A[0] − L[k] − A[1])

Outer SISO
----------

The outer SISO runs the 4-state trellis of the convolutional code, one step
a cycle. A transition is identified by its start state S and input u, in
the order 2·S + u. It leads to state 2·u + (S div 2) and carries the coded
bits p0, p1 and p2 of the encoder.

For the kept bits j of step t with input LLRs L[j] read from the LLR memory,

   γ(S, u) = Σ over kept j with p[j] = 0 of L[j]

The forward and backward recursions are

   α[t+1](S') = max* over the two transitions into S' of α[t](S) + γ(S, u)

   β[t](S) = max*(γ(S, 0) + β[t+1](next(S, 0)), γ(S, 1) + β[t+1](next(S, 1)))

each followed by normalization to state 0. The candidate metric of a
transition is μ(S, u) = α[t](S) + γ(S, u) + β[t+1](next(S, u)).

For kept bit j and value b, A[b] is the tree over the 4 candidates with
p[j] = b in transition order, and the extrinsic LLR written for bit j is
sat6(A[0] − L[j] − A[1]).

For the input bit, U[b] is the tree over the 4 candidates with u = b in
transition order. The hard decision is one when U[0] − U[1] < 0 and zero
otherwise.

Initialization
--------------

Next-iteration initialization carries boundary metrics from one phase of a
SISO to the next phase of the same SISO within a codeword.

* The backward recursion of window w < W − 1 of engine e starts from the
  β that the same engine computed at the first step of window w + 1 in the
  previous phase.
* The backward recursion of the last window of engine e < 15 starts from the
  β that engine e + 1 computed at the first step of its segment in the
  previous phase.
* The forward recursion of engine e > 0 starts from the α that engine e − 1
  computed after the last step of its segment in the previous phase.

In the first phase of each SISO for a codeword, every one of these is
uniform. Engine 0 always starts its forward recursion in the known state 0.
Engine 15 of the outer SISO always starts its backward recursion in the
known state 0, because the tail terminates the trellis. Engine 15 of the
inner SISO starts its backward recursion uniform, because the accumulator
is unterminated.

Decisions, CRC and early stopping
---------------------------------

Every outer phase writes the hard decisions of steps 0 to K+31 into the
codeword's decision buffer. The CRC pass descrambles them with the sequence
s[k] of section 2 and runs the CRC register over the K+32 bits. The pass
succeeds when R = 0.

The CRC pass over the decisions of iteration i runs during the inner phase
of iteration i + 1. With early stopping enabled, a success ends the decode
when that inner phase ends, and the decisions of iteration i are delivered
with the iteration count i. Otherwise the decode runs to the iteration
limit, the CRC pass runs after the last outer phase, and its result is the
status CRC flag. The delivered data are the descrambled bits b[0] to
b[K−1].

The decoder frees a codeword's count buffers after its last inner phase and
takes the next codeword only when a decision buffer is free.

Decision buffers
^^^^^^^^^^^^^^^^

There are two decision buffers, and each is one 1R1W RAM behind the RAM
wrapper. A buffer holds the decisions as decoded, still scrambled, in
codeword order. The decision of step t is bit t mod 64 of word t div 64,
where t = e·S + local step for engine e and segment length S. No other copy
of the decisions exists. The buffers are listed in the following table.

=================== ============================================
Property            Value
=================== ============================================
Buffers             2
Words               175 of 64 bits, 11,200 bits a buffer
Words used          88, 132 and 175 at rates 1/3, 1/2 and 2/3
Synthesis           3 fakeregfile_64x64 a buffer
=================== ============================================

Each outer engine collects the decisions of two windows in a 64-bit word,
local steps 64·k to 64·k + 63, and the 16 engines hand their words over
together at the end of every second window slot and at the end of the
phase. Each engine holds its word in its own output register from the
hand-over cycle, in which i_dec_wr_en is asserted, until the next
hand-over, and the decision buffer reads the words there without a copy of
its own. Because a segment starts at bit e·S, which is not a multiple of
64, the word of engine e lands in two neighbouring RAM words. The drain
therefore takes the engines in order and makes two masked read-modify-writes
for each, one for each RAM word, which leaves the bits of the neighbouring
step words and segments as they are. The drain takes 32 cycles, starting
in the hand-over cycle, and its last write follows 2 cycles later.
Hand-overs are at least 32 cycles apart, so the drain has read every word
of one hand-over before the next one replaces them. The last drain of a
phase ends about 32 cycles after the phase.

The CRC pass starts with the next inner phase, or after the last outer
phase, and waits until the drain of its buffer has ended. It then reads
words 0 to ceil((K+32)/64) − 1 at one word a cycle, XORs each with the next
64 bits of s[k], masks the bits past K+31 and steps the CRC register by 64
bits a cycle. At rate 2/3 a final pass ends about 210 cycles after it starts,
of which about 32 are spent waiting for the drain.

The output reads the words of a record in order from word 0, one a cycle,
with a latency of 2 cycles. Each word is descrambled with the same sequence
s[k], restarted at word 0, and bits past K−1 read as zero.

The final CRC pass of a codeword runs alongside the next codeword's first
inner phase. After the last outer phase the sequencer starts the pass and
returns to idle, so it can take the next codeword if the other decision
buffer is free and the result queue has room. The result is queued when the
pass ends. The next codeword's first CRC pass cannot start before its
second inner phase, more than 700 cycles later, so the two passes never
meet. The decoder busy counter counts the cycles in which the sequencer
holds a codeword and not the final pass.

Ownership
^^^^^^^^^

A decision buffer is free, owned by the decoder, or held by the output. The
decoder takes a free buffer with a codeword, writes it in its outer phases
and reads it in its CRC passes, and passes it to the output with the result.
The output holds it from the start of the record and frees it after the
last beat. The buffer that the decoder writes, at the hand-over or in a
drain, is never the one that the CRC pass or the output reads in the same
cycle. A soft reset frees every buffer except those held by records that
have started, and each of those is freed after its record's last beat even
when the beat leaves during the soft reset.
