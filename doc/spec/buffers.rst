.. ============================================================================
.. buffers.rst : count buffers, header decoding and descriptors
.. ============================================================================

Count Buffers and Header
========================

cpd_cwbuf stores the slot counts of whole codewords for the inner decoder.
The storage is 64 single-port RAMs of 128-bit words, grouped as four
half-buffers H0 to H3 of 16 RAMs each. A codeword takes one half-buffer or
two adjacent ones, depending on its PPM order. Half-buffers are claimed in
ring order as codewords arrive and are freed in the same order after
decoding, and each is owned by exactly one side at a time, the fill path or
the decoder. cpd_cwbuf also decodes the burst header, counts the codewords
of the payload, hands each complete codeword to the decoder with a
descriptor and serves the decoder's count reads.

Organisation
------------

RAM r of half-buffer h is written Hh.Rr below. The RAM depth D depends on
the build, as shown in the following table.

========= =============== ============== ===============
MAX_M     RAM depth D     RAMs           Bits
========= =============== ============== ===============
128       300             64             2,457,600
64        175             64             1,433,600
========= =============== ============== ===============

Count word
^^^^^^^^^^

A count word holds 32 slot counts of 4 bits. Slot j of a word is at bits
4·j + 3 down to 4·j. Each beat of 8 data slots fills a quarter of a word, and
quarter n holds word slots 8·n to 8·n + 7 with lane 0 of the beat in slot
8·n. At M=16 word w of a segment holds local symbols 2·w (slots 0 to 15) and
2·w + 1 (slots 16 to 31). At M=32 a word holds one symbol. At M=64 symbol i
of a segment is words 2·i and 2·i + 1, and at M=128 it is words 4·i to
4·i + 3.

Segments
^^^^^^^^

The codeword is split into the 16 inner segments of the decoder chapter, and
segment e holds the symbols of inner engine e. At M = 32, 64 and 128 every
segment is 210, 175 or 150 symbols. At M=16 even segments are 263 symbols
and odd segments 262, so segment e starts at codeword symbol 525·e/2 for
even e and at 525·(e − 1)/2 + 263 for odd e.

Beat b of a segment, counted from 0, goes to segment word b div 4 at
quarter b mod 4. The last word of a segment is written even when it is not
full, and its unused quarters are zero. This happens only in the even
segments at M=16, whose 132nd word holds one symbol.

Placement
^^^^^^^^^

A codeword whose segments fit in D words takes one half-buffer, and a larger
one takes two. The following table gives the segment length and the number
of half-buffers for every mode.

======== ============== =============== ===============
M        Segment words  MAX_M = 128     MAX_M = 64
======== ============== =============== ===============
16       132 or 131     1               1
32       210            1               2
64       350            2               2
128      600            2               not supported
======== ============== =============== ===============

In a one-half codeword in half-buffer h, segment e is stored in Hh.Re with
segment word w at address w.

A two-half codeword starts in half-buffer h and continues in h' =
(h + 1) mod 4. Segments 0 to 7 are stored in h and segments 8 to 15 in h'.
Segment e uses the RAM pair 2·(e mod 8) and 2·(e mod 8) + 1 of its
half-buffer. Segment words 0 to D − 1 are at the same addresses in the
first RAM of the pair, and words D and up are at address w − D in the
second. At MAX_M = 128 and M=128, segment 3 is therefore in Hh.R6 (words 0
to 299) and Hh.R7 (words 300 to 599), and segment 11 in Hh'.R6 and Hh'.R7.

Header
------

The header field is decoded as the format chapter defines. Beats whose
field is the header are counted in symbols of 2 beats. For header bit p the
counts of slot 0 (lane 0 of the symbol's first beat) and of slot 8 (lane 0
of its second beat) are summed over symbols 8·p to 8·p + 7 into z0 and z1,
and the bit is one when z1 > z0. A beat of any other field restarts the
symbol count, so a header is decoded only from 128 consecutive header
symbols. A pulse on i_abort also restarts it, because after a forced start
the new header follows the abandoned one with no beat in between.

The extended Hamming decoding of the format chapter then gives the mode.
o_hdr_done is asserted for one cycle 2 cycles after the last beat of the
128th header symbol, with the results listed below.

================= ===========================================================
Output            Value
================= ===========================================================
o_hdr_ok          The header is not in error (format chapter) and the mode
                  is usable
o_hdr_corrected   A single error was corrected
o_hdr_mode        The decoded mode after correction, or the forced mode
o_mode_valid      Asserted with o_hdr_done when o_hdr_ok is set
o_mode            Equal to o_hdr_mode
o_burst_num       Number of this burst, valid from o_hdr_done on
================= ===========================================================

When the header is uncorrectable, o_hdr_mode holds the received information
bits unchanged.

With i_fm_en set in the cycle of the decision, the forced mode i_fm_mode
replaces the decoded header. o_hdr_ok is then set unless the forced rate
code is 3 or its PPM order is above MAX_M, and o_hdr_corrected is clear.

Burst numbers start at 0 after i_rst_n and increase by one at every
o_hdr_done, whether the header is in error or not. A soft reset does not
change them.

Payload
-------

After o_hdr_done with o_hdr_ok, the payload starts with the next beat of
the payload field. Its codewords are counted from 0 and each has 16,800/log2(M)
symbols of M/8 beats. The burst ends after the last beat of codeword
count_minus1, and payload beats after that are ignored. A header that is in
error starts no payload.

Half-buffer states
^^^^^^^^^^^^^^^^^^

Each half-buffer is in one of the states below. The fill path writes only
FILLING half-buffers and the decoder reads only DECODING ones, so each RAM
has one user in every cycle.

=========== ==================================================================
State       Meaning
=========== ==================================================================
FREE        Holds no codeword
FILLING     Claimed by the codeword being received, or received and waiting
            for its channel estimate
FULL        Holds a complete codeword that has not been handed to the decoder
DECODING    Holds a codeword that the decoder has taken
=========== ==================================================================

The transitions are listed in the following table.

=============================== ============= ============================
Event                           From          To
=============================== ============= ============================
Claim                           FREE          FILLING
Channel estimate of the         FILLING       FULL
codeword ready
Descriptor handshake            FULL          DECODING
i_hb_free                       DECODING      FREE
Abort, or drop at segment 8     FILLING       FREE
Soft reset                      any           FREE
=============================== ============= ============================

Allocation
^^^^^^^^^^

An allocation pointer names the next half-buffer to claim. It starts at H0
and advances by one at every claim, modulo 4. A one-half codeword claims its
half-buffer at its first beat. A two-half codeword claims its first
half-buffer at its first beat and its second one only at the first beat of
segment 8, which is half a codeword later. Deferring the second claim is
needed for bursts with no gap between them. An M=128 burst, then a burst of
one M=16 codeword, then another M=128 burst leaves only one free
half-buffer when the second M=128 burst starts, while the last codeword of
the first burst is still decoding. The second half is free by the time
segment 8 arrives, so nothing is dropped.

A claim succeeds when the half-buffer at the pointer is FREE. It also
succeeds when that half-buffer is freed by i_hb_free in the same cycle.

The decoder takes codewords in the order they were filled, so half-buffers
are freed in ring order. A release by abort or drop returns the pointer to
the first half-buffer of the released codeword, so the ring stays in order.

An abort or a burst start that falls on a payload beat takes priority over
the beat, which is neither written nor allowed to claim. The release then
returns exactly the half-buffers that the codeword holds, which are both
halves once its second claim has been made. A second claim due in that beat
is not made, so no half-buffer is left FILLING.

Acceptance
^^^^^^^^^^

A codeword is accepted when its last beat has been received.
o_cw_accept is asserted the cycle after that beat reaches cpd_cwbuf, with
o_cw_burst_num and o_cw_num, and o_cw_index moves to the next codeword in
the same cycle. Its half-buffers become FULL when its channel estimate is
ready, 10 cycles after the last beat, and its descriptor is offered from the
following cycle. The status record is therefore queued ahead of any event
that follows the last beat.

Drops
^^^^^

When a claim fails, the codeword that needed it and every later codeword of
the burst are dropped. o_drop is asserted the cycle after the beat that
made the claim, with o_drop_cw_num set to that codeword's number. At a
failed first claim nothing is written. At a failed claim at segment 8 the
codeword's first half-buffer is released. A drop at codeword 0 drops the
whole burst. The symbols of dropped codewords are still counted, so the
burst ends at its declared length.

o_burst_done is asserted the cycle after the last beat of the last codeword
of the burst, whether that codeword was accepted or dropped. For an accepted
last codeword it comes with o_cw_accept.

Descriptors
-----------

The descriptor of a codeword is written when its estimate is ready. The
fields of cw_desc_t are filled as listed below.

=========== ===================================================================
Field       Value
=========== ===================================================================
hb          First half-buffer of the codeword
two_half    Set when the codeword takes two half-buffers
m_code      PPM order code
rate        Rate code
burst_num   Burst number
cw_num      Codeword number within the burst
metric      Channel metric table T[0] to T[15] (estimation chapter)
ns          Signal estimate
nb          Background estimate
=========== ===================================================================

o_desc_valid is set while the oldest codeword not yet handed to the decoder
is FULL, with its descriptor on o_desc. The transfer takes place in a cycle
where o_desc_valid and i_desc_ready are both set. o_desc_valid, once set,
stays set and o_desc stays unchanged until the transfer, except on a soft
reset. From the cycle after the transfer the codeword's half-buffers are
DECODING and the count reads go to them.

A pulse on i_hb_free frees the half-buffers of the oldest DECODING
codeword. The decoder may take the next descriptor before it frees the
previous codeword. Count reads always go to the codeword taken last.

Count reads
-----------

Inner engine e reads segment e of the codeword taken last. A request on
port e (i_cb_rd_en[e] with segment word i_cb_rd_addr[e]) in cycle t gives
the word on o_cb_rd_data[e] in cycle t + 2 (CB_RD_LAT). Requests on
different ports never meet on one RAM, because each segment has RAMs of its
own. The data of a request for a word beyond its segment is undefined.

Abort and soft reset
--------------------

A pulse on i_abort ends the burst. The partial codeword, if there is one,
is discarded and its FILLING half-buffers are freed, and payload beats are
ignored until the next header. A codeword whose last beat arrived before
the abort is kept and becomes FULL as usual. When the abort and the last
beat of a codeword arrive in the same cycle the codeword is discarded. When
the abort comes in the cycle of o_cw_accept, the codeword is kept and the
abort finds no partial codeword. An abort outside a payload only cancels a
payload that is about to start.

While its copy of the soft reset is set, cpd_cwbuf is held in its reset
state. Every half-buffer is FREE, the pointers return to H0, no descriptor
is offered, a pending estimate is dropped and the header search restarts.
Only the burst number is kept. RAM contents are not cleared.

Ports
-----

cpd_cwbuf has the ports listed below, besides i_clk, i_rst_n and i_srst_nxt.
The port widths use the package constants.

=================== ==== ====================== ==================================
Port                Dir  Type                   Function
=================== ==== ====================== ==================================
i_beat              in   beat_t                 Beats from cpd_ingest
i_fm_en             in   logic                  Forced mode enable
i_fm_mode           in   mode_t                 Forced mode
i_abort             in   logic                  Burst ended early (pulse)
o_hdr_done          out  logic                  Header decided (pulse)
o_hdr_ok            out  logic                  Header usable
o_hdr_corrected     out  logic                  Single error corrected
o_hdr_mode          out  mode_t                 Decoded or forced mode
o_mode_valid        out  logic                  Mode for cpd_track (pulse)
o_mode              out  mode_t                 Mode for cpd_track
o_cw_accept         out  logic                  Codeword accepted (pulse)
o_cw_burst_num      out  logic [15:0]           Burst of the accepted codeword
o_cw_num            out  logic [6:0]            Number of the accepted codeword
o_drop              out  logic                  Rest of burst dropped (pulse)
o_drop_cw_num       out  logic [6:0]            First dropped codeword
o_burst_done        out  logic                  Burst complete (pulse)
o_cw_index          out  logic [6:0]            Codeword now filling
o_hb_state          out  hb_state_e [4]         State of H0 to H3
o_burst_num         out  logic [15:0]           Number of the current burst
o_desc_valid        out  logic                  Descriptor offered
o_desc              out  cw_desc_t              Descriptor
i_desc_ready        in   logic                  Decoder takes the descriptor
i_hb_free           in   logic                  Free the oldest DECODING codeword
i_cb_rd_en          in   logic [16]             Count read request per engine
i_cb_rd_addr        in   logic [16][10]         Segment word per engine
o_cb_rd_data        out  logic [16][128]        Count word per engine
o_est_beat          out  beat_t                 Payload beat for cpd_chest
o_est_first         out  logic                  First beat of a codeword
o_est_last          out  logic                  Last beat of a codeword
o_est_m_code        out  m_code_e               PPM order of the codeword
i_est_valid         in   logic                  Estimate ready (pulse)
i_est_metric        in   metric_table_t         Channel metric table
i_est_ns            in   logic [15:0]           ns estimate
i_est_nb            in   logic [15:0]           nb estimate
=================== ==== ====================== ==================================

Only codewords that are not dropped are passed to cpd_chest. The parameter
MAX_M (128 or 64) sets D and the largest accepted PPM order.
