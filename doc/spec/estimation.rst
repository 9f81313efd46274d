.. ============================================================================
.. estimation.rst : channel estimate and metric table
.. ============================================================================

Channel Estimation
==================

cpd_chest measures the signal and background of every codeword from its own
slot counts and turns them into the 16-entry channel metric table that the
inner decoder uses for that codeword. It also gives the signal estimate ns
(photons per pulse) and the background estimate nb (photons per slot) for
the status record. The estimate needs no divider. The ratio ns/nb is formed
in the log domain and a 256-entry table gives the metric slope.

Sums
----

For each codeword cpd_chest forms two sums over all of its symbols.

* S_d, the sum of the counts of every data slot.
* S_g, the sum of the counts of every guard slot, taken from the guard sum
  that comes with the last beat of each symbol.

A codeword of N symbols at PPM order M has N·M data slots and N·M/4 guard
slots. With ns signal photons per pulse and nb background photons per slot,
S_d is close to N·(ns + M·nb) and S_g to N·M·nb/4, so

   ns/nb = (M/4)·(S_d − 4·S_g)/S_g

Both sums are held in 24 bits, which cannot overflow at 15 counts a slot.
The sums restart at the first beat of every codeword.

Floors
^^^^^^

The ratio is formed from the floored values

   X = max(S_d − 4·S_g, 1)

   Y = max(S_g, 1)

so that both logarithms below are defined for every codeword. A codeword
with no background photons is treated as having one guard-slot count. Its
table then has a large slope (T[1] = 42 at M=16 and ns = 2) and every
higher entry saturates at 63. A codeword whose data sum does not exceed
four times its guard sum has no measurable signal. Its table index is
forced to 0 (see below), which gives a table of zeros.

Log-domain ratio
----------------

Logarithms are in units of 1/64 octave. For an integer V ≥ 1, p is the
position of its leading one and f is the 6 bits that follow it, bits p−1
down to p−6 of V, with bits below bit 0 read as zero. Then

   L(V) = 64·p + MANT[f]

   MANT[f] = round(64·log2(1 + (2·f + 1)/128)),  f = 0 to 63

MANT takes the centre of the mantissa interval, and its last entry is 64.
With m the PPM order code (M = 16·2^m),

   D = L(X) − L(Y) + 64·(m + 2)

is 64 times log2(ns/nb). D is a signed 13-bit value. The table index is

   q = min(255, max(0, ((D + 4) >> 3) + 64))

where >> is an arithmetic shift. When S_d ≤ 4·S_g, q is 0 whatever D is.
Index q stands for log2(ns/nb) =
(q − 64)/8, so the table covers ratios from 2^−8 to just under 2^24 in
steps of an eighth of an octave.

Metric slope and table
----------------------

The slope of the metric is λ = 4·ln(1 + ns/nb), which is ln(1 + ns/nb) in
the decoder's units of 1/4 nat. It is held as an unsigned 12-bit value with
6 fraction bits. The slope table is

   LAMBDA[q] = min(4095, round(256·ln(1 + 2^((q − 64)/8)))),  q = 0 to 255

Its first entry is 1 and it saturates at 4095 from q = 249 on.

The channel metric table of the codeword is

   T[k] = min(63, (k·LAMBDA[q] + 32) >> 6),  k = 0 to 15

which is round(k·λ) clamped to the 6-bit unsigned range of the decoder's
channel metric entry. T[0] is always 0.

Signal and background estimates
-------------------------------

The status estimates are 16-bit unsigned values. ns has 8 fraction bits
(0 to 255.996 photons per pulse) and nb has 12 fraction bits (0 to 15.9998
photons per slot). They are formed from X and Y with one multiply each by a
constant of the mode.

   ns = min(65535, (X·CNS[m] + 2^18) >> 19)

   nb = min(65535, (Y·CNB[m] + 2^17) >> 18)

The constants are CNS = round(2^27/N) and CNB = round(2^32/(N·M)), listed
in the following table.

====== ======= =========== ===========
M      N       CNS         CNB
====== ======= =========== ===========
16     4,200   31,957      63,913
32     3,360   39,946      39,946
64     2,800   47,935      23,967
128    2,400   55,924      13,981
====== ======= =========== ===========

The floors do not show in the estimates. X = 1 gives ns = 0 and Y = 1 gives
nb = 0 in every mode.

Accuracy
--------

The slope was compared with the exact 4·ln(1 + (M/4)·X/Y) over 1.2 million
random pairs of X and Y spread evenly in log2 over the full range, in every
mode, for every ratio where the exact slope is below the table's largest
value. The results are given below.

========================================== ==================
Quantity                                   Worst case
========================================== ==================
Slope error, in units of 1/4 nat           0.27
Slope error relative to the slope, λ ≥ 1   6.1%
Table entry T[k] against round(k·λ exact)  3
========================================== ==================

The eighth-octave step of the index gives most of the error. The larger
entry differences occur only at high k, where counts are rare.

Timing
------

The estimate of a codeword is complete 9 cycles after its last beat reaches
cpd_chest. In that cycle o_est_valid is asserted for one cycle with the
metric table and both estimates, which stay unchanged until the next
estimate. cpd_cwbuf passes beats to cpd_chest one cycle after it receives
them, so the estimate of a codeword is ready 10 cycles after its last beat
at the input of cpd_cwbuf.

Ports
-----

cpd_chest has the ports listed below, besides i_clk, i_rst_n and i_srst_nxt.
Its inputs come from cpd_cwbuf and its outputs go back to it.

=============== ====== ========================= =============================
Port            Dir    Type                      Function
=============== ====== ========================= =============================
i_beat          in     beat_t                    Payload beat of a codeword
i_cw_first      in     logic                     Beat is the first of a codeword
i_cw_last       in     logic                     Beat is the last of a codeword
i_m_code        in     m_code_e                  PPM order of the codeword
o_est_valid     out    logic                     Estimate complete (pulse)
o_metric        out    metric_table_t            T[0] to T[15]
o_ns            out    logic [15:0]              ns estimate
o_nb            out    logic [15:0]              nb estimate
=============== ====== ========================= =============================

i_cw_first, i_cw_last and i_m_code are read only with a valid beat. A soft
reset clears the sums and cancels an estimate in progress.
