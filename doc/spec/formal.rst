.. ============================================================================
.. formal.rst : formal proofs of ownership, order and progress
.. ============================================================================

Formal Proofs
=============

The block's ownership, ordering and progress rules are proved with
SymbiYosys on harnesses in dv/formal. Each harness instantiates the RTL of
one unit, drives its inputs freely within the contracts stated below, and
checks the properties written at the end of the RTL modules together with
properties of its own. The RTL properties are clocked assertions of one
expression, so the Verilator testbenches check them as concurrent assertions
in every unit and top-level test. A harness states its own properties and
helper invariants as immediate assertions, which hold in every state after
the first reset. The soft reset enters a harness as a free next state on
i_srst_nxt, as at the unit ports, and a harness that holds two units asserts
that their copies of it are equal. ``make formal`` runs every proof, prints
its engine, mode, depth, result and run time, and fails when any proof is
not a pass, an undecided or timed-out proof included. Each proof is stopped
after 300 seconds (``FORMAL_TIMEOUT``), and ``FORMAL_JOBS`` proofs run at a
time (1 by default, since a prove run takes two solver processes).

Proofs
------

The proofs run by ``make formal`` are listed in the following table. An
induction proof (mode prove, engine smtbmc) is unbounded, and its depth is
the induction length k. A bounded proof (mode bmc) holds only up to its
depth. The run times were measured one proof at a time on an 8-core machine
heavily loaded by other jobs, and include the model build. The whole target
took 156 seconds before the two ingest proofs were added, and they were timed
on their own.

============ ======================== ================== ======= =========== ==========
Proof        Harness                  Engine             Mode    Depth       Run time
============ ======================== ================== ======= =========== ==========
cwbuf-own    cpd_cwbuf_formal         yices              prove   k = 6       13 s
ctl-order    cpd_ctl_order_formal     bitwuzla, --syn    prove   k = 2       72 s
ctl-axil     cpd_ctl_axil_formal      yices              prove   k = 4       3 s
take         cpd_take_formal          yices              prove   k = 2       3 s
dbuf-own     cpd_dbuf_own_formal      yices              prove   k = 4       7 s
pi-n60       cpd_outer_pi_formal      yices              bmc     40          8 s
pi-n120      cpd_outer_pi_formal      yices              bmc     40          11 s
inner-alpha  cpd_inner_alpha_formal   yices              prove   k = 14      38 s
ingest-slots cpd_ingest_formal        yices              prove   k = 3       8 s
ingest-pack  cpd_ingest_flow_formal   abc bmc3           bmc     14          50 s
============ ======================== ================== ======= =========== ==========

The RAMs in the harnesses are replaced by the stand-ins in dv/formal/stub,
which keep the ports and read latency and return free (cpd_ram_1r1w) or zero
(cpd_ram_sp) data, since no property depends on stored values. The
inner-alpha proof also runs on its own (``make formal-proof-inner_alpha``),
as the equivalence proof of mutant 7.

Count buffer ownership
^^^^^^^^^^^^^^^^^^^^^^

The harness holds the whole of cpd_cwbuf at MAX_M = 128, with the count RAMs
replaced by a data-free stand-in, since no property depends on the counts.
Beats, header, abort, soft reset and i_rst_n are free. The decoder holds at
most one codeword, from its take to its free, and reads counts only while it
holds one. The estimate of a codeword arrives before the next codeword
completes. A burst start can fall on a payload beat, although the header
and pad keep it from doing so in the block. The properties below are
proved.

====================== ===================================================
Property               Statement
====================== ===================================================
a_write_owner          A count RAM is written only in a FILLING half, or in
                       a half that was FILLING one cycle earlier (a write
                       decided in the cycle of a release)
a_read_owner           A count RAM is read only in a DECODING half
a_one_user             No count RAM is written and read in one cycle
a_fill_decode_apart    No write lands in the half the decoder reads
a_ring_order           From the oldest codeword on, the halves are DECODING,
                       FULL, FILLING and FREE, in that order around the ring
a_take_pointer,        The take and claim pointers sit at the borders of
a_claim_pointer        those groups
a_pairs_together       Both halves of a two-half codeword are in one state
a_second_claim_own     A second half is claimed only by a live two-half
                       codeword, for the half after its own first half
a_claim_free,          A claim takes a free half, a release returns a
a_release_filling,     filling one, and a free returns the oldest decoding
a_free_decoding        codeword
a_read_owned           The read select names the decoding codeword
a_release_once,        A start or abort takes the beat of its cycle, so a
a_no_claim_at_start    release never meets a claim
a_full_offered         While any half is FULL, a descriptor is offered
====================== ===================================================

The harness adds helper invariants that tie the fill position, the pending
estimate and the decoder to the half-buffer states, and it proves them with
the rest.

Record order
^^^^^^^^^^^^

The harness holds cpd_ctl_queue and cpd_ctl_out. Accepted codewords take
consecutive tags as their codeword number, and a decoder model returns one
result per accepted codeword, in acceptance order, each held until taken and
naming a decision buffer that is not held. A soft reset discards every
codeword accepted before it ends and not yet taken from the queue, and the
decoder model moves on to the first codeword accepted after it. Event
records (dropped, truncated, header error) are pushed freely, soft resets,
i_rst_n and stream backpressure are free, and at most 8 codewords wait in
the queue, the number that the half-buffers, decoder and decision buffers
can hold.

A codeword record starts when its result is taken and carries that result's
tag. Every codeword record is at least 88 beats long and the beat path holds
4, so the status beat of one codeword has left before the next can start.
The harness therefore keeps only the tag of the last codeword started and
whether its status beat is still to leave. The properties below are proved.
With the decoder model they give exactly one record for every accepted
codeword, in acceptance order, except for the codewords a soft reset
discards.

====================== ===================================================
Property               Statement
====================== ===================================================
a_result_matches       A result is taken only for the codeword at the head
                       of the queue
a_order                A codeword status beat carries the tag of the last
                       codeword started, and leaves only once
a_one_pending          No codeword starts while the status beat of the one
                       before it is still to leave
a_status_first         Every record opens with its status beat
a_event_single         An event record is one beat with tlast
a_codeword_length      A codeword record ends after 87, 131 or 175 data
                       beats, as its rate gives
a_tvalid_hold,         The stream holds tvalid and the beat under
a_payload_stable       backpressure
a_hold_before_release  A decision buffer is released only while held
====================== ===================================================

Induction closes at k = 2 with the helper invariants below, each of which
relates one queue entry or one beat to its neighbour. The harness writes a
tag beside every queue entry (the tag of the first codeword at or after
it), which turns the order of the whole queue into a relation between
adjacent entries.

====================== ===================================================
Invariant              Statement
====================== ===================================================
a_queue                A queued codeword carries the tag written beside
                       it, the head entry's tag is the next result's, each
                       entry's tag plus one for a codeword is the next
                       entry's, and the newest entry leads to the next
                       codeword to be accepted
a_queued               The queued codewords are those accepted and not
                       yet taken, at most 8, beside at most 8 events
a_queue_pointers       The queue pointers differ by its level
a_path                 The beats in the read pipeline and the beat FIFO,
                       oldest first, continue the record at the port, and
                       with the reads still to be issued form whole
                       records on held buffers
a_levels               The beat FIFO pointers differ by its level, and the
                       FIFO and the read pipeline hold at most 4 beats
a_read_range           The read address stays within the record
====================== ===================================================

The same order is checked in simulation by a_start_order and a_send_order at
the end of cpd_ctl, which keep the tags of the codewords accepted and not yet
started, and of those started and not yet sent.

Progress
^^^^^^^^

With a master that takes every response at once, an AXI4-Lite read is
answered at most 2 cycles after its address is presented, and a write at
most 2 cycles after the later of its address and data (proof ctl-axil, on
cpd_ctl_axil). A ready output is low only while a response waits on the
master, or while a write waits for its other half.

A FULL half-buffer is offered to the decoder in the same cycle
(a_full_offered, proof cwbuf-own), and an offered codeword is taken in that
cycle by an idle sequencer with a free decision buffer and no result waiting
(a_take_bound, proof take, on cpd_seq). The take therefore happens within 0
cycles of those conditions. a_full_taken at the end of cpd_top checks the
composed rule in simulation.

Interleaver permutation
^^^^^^^^^^^^^^^^^^^^^^^

pi-n60 and pi-n120 prove, at N = 60 and N = 120 with coefficients that meet the same
conditions as the full size, that two different choices of engine, step and
bit position give different addresses, that the backward pass retraces the
forward one, and that every address is below N. The proof is bounded at
depth 40, which is past the end of both passes at either size. The harness
state no longer changes after that, so the bound covers every reachable
state.

Alpha buffer schedule
^^^^^^^^^^^^^^^^^^^^^

inner-alpha holds cpd_inner with the RAM stand-in and free-output engine
stand-ins, since the property depends on the window schedule only. It
tracks, at the ports of the alpha buffer, which entries have been written by
the last chunk of a forward step and not yet read by the backward pass. It
proves that a write enable held high (the fault of mutant 7 in the mutant
table) would write only entries that no later read needs, and that every
read finds an entry written since the last read, soft reset or i_rst_n. The
forward recursion does not read the alpha buffer, so both versions write the
same data and return the same data on every read, and the mutant is
equivalent at the ports of cpd_inner. The end of a phase reaches the
schedule through the register of the LLR route, and it is assumed to reach
it only after the schedule has stopped and never in the clear cycle, which
a_done_after_run at the end of cpd_inner_schedule checks in every simulation
of the real engines.

The two token pipelines are 13 stages long, so the write and the read that
reach the buffer in one cycle come from one cycle of the schedule. The helper
invariant a_needed gives the needed entries from those two tokens alone
(for window s at step j, the entries of window s below j and those of window
s - 1 down to the backward step), and induction closes at k = 14, past the
pipeline length. Three more invariants keep the schedule counters in range
while a phase runs.

Slot assignment and beat packing
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

ingest-slots holds cpd_ingest with cpd_track (harness cpd_ingest_formal).
The loop of cpd_track is replaced by the stand-in in dv/formal/stub, whose
outputs are free in every cycle. Its steps are assumed to be the rate word
plus a frequency term within ±2^14 NCO units and, for the step that applies
a correction, minus a correction within ±2^20 NCO units, which are the
limits of the loop filter. A correction can therefore land in any window,
not only in the first window of a symbol, and loss of signal can end a frame
at any symbol. Events are free on every lane, with any tick and any window
number. A rate word is assumed to lie within ±100 ppm of nominal when it is
armed or preset. Phases, start times, arm pulses, presets, frame pulses,
stops, modes, the soft reset and i_rst_n are free, with i_rst_n low in the
first cycle.

The properties at the end of cpd_ingest and cpd_ingest_pack are written with
implication, which the proof flow does not read, so the harness states each
of them again as one expression with the same disable condition. The
properties below are proved by induction.

====================== ===================================================
Property               Statement
====================== ===================================================
a_no_late_event        No event lands past the slot after the first slot
                       that the window leaves open
a_done_range           A window completes at most 9 slots
a_open_count           The open slot holds the events of one window at most
a_carry_short          Only a window that completes 7 slots carries events
                       into slot 1 of the next window
a_beat_aligned         The slot buffer is read at multiples of 8
====================== ===================================================

Induction closes at k = 3 with the helper invariants below, which hold the
NCO state of cpd_track within the limits of the timing chapter. With them
every window completes 7 to 9 slots, and the stages of cpd_ingest follow from
the two windows before.

====================== ===================================================
Invariant              Statement
====================== ===================================================
h_rate, h_ft_rate      The rate register and an armed rate word lie within
                       ±100 ppm of nominal
h_step                 The step lies within those limits widened by
                       ±2^14 NCO units
h_payload_m,           The payload order, the order of the window and that
h_data_len             of the next symbol are 16, 32, 64 or 128, and the
                       symbol length is 1.25·M
h_position             The integer part of Φ is below the symbol length
h_done                 The completed-slot count is 0 or 7 to 9
====================== ===================================================

The other two properties of cpd_ingest_pack, a_no_overflow (the buffer of 32
counts never overflows) and a_guard_once (a symbol's guard sum is taken
before the next symbol ends), depend on how fast slots complete over a whole
symbol. The buffer gains at most one slot in a window of 9 slots and drains
during the guard slots, so an inductive invariant would have to bound the
NCO advance over up to 17 windows. No such invariant has been written, and
neither property is inductive at k = 6, where the induction step starts from
a buffer state that no run reaches. ingest-slots leaves them out, and
ingest-pack checks them, with a_beat_aligned, to a bounded depth only.

ingest-pack holds cpd_ingest on cpd_ingest_flow_formal, in which a free
window source takes the place of cpd_track. The source follows the NCO rules
of the timing chapter with every choice left open. The first window of a
symbol takes any step from 0x07EF_8B93 to 0x0810_746D and sets a plain step
within ±(100 ppm + 2^14 NCO units) for the windows after it. The PPM order
and beat enable of every symbol, loads with any phase, stops and soft resets
are free. The source presents no events, because the three properties read
slot flags only. It reaches a payload symbol of any order within 3 windows
of a load, where cpd_track needs 136 symbols.

The deeper runs below were made outside ``make formal``, with the same
harnesses, on the loaded machine. A run with the order held adds one
assumption that fixes the PPM order of every symbol that begins after the
load window. The pdr run used an earlier form of the source that took a free
step in every window, with short steps in the first window of a symbol only,
which allows every sequence of the form above. None of the runs found a
failure or proved a_no_overflow or a_guard_once.

=========================== ========= ========================== ==========
Harness                     Engine    Result                     Run time
=========================== ========= ========================== ==========
cpd_ingest_formal           abc bmc3  All 14 assertions hold to  19 min
                                      depth 33
cpd_ingest_flow_formal      abc bmc3  The three properties hold  20 min
                                      to depth 19, and depth 20
                                      did not finish
cpd_ingest_flow_formal,     abc bmc3  The three properties hold  18 min
order held at 16                      to depth 40
cpd_ingest_flow_formal,     abc bmc3  The three properties hold  20 min
order held at 32                      to depth 27, and depth 28
                                      did not finish
cpd_ingest_flow_formal,     abc bmc3  The three properties hold  11 min
order held at 128                     to depth 40
cpd_ingest_flow_formal      abc pdr   a_beat_aligned proved, the 40 min
                                      other two undecided when
                                      stopped
=========================== ========= ========================== ==========

From i_rst_n, depth 33 on cpd_ingest_formal covers a start, the lead-in and
about 10 symbols of 20 slots, with presets, stops and soft resets at any
cycle, but no payload symbol. On cpd_ingest_flow_formal the slots of a load
window reach the buffer 4 cycles after the load, so depth 14 covers about 9
windows of slots (up to 72) and depth 19 about 14 windows (up to 113). That
is several symbols at M=16 or M=32, but less than one payload symbol at
M=128. With the order held at 128, depth 40 covers about 35 windows (up to
282 slots), a whole symbol of 160 slots with the symbols on either side. A
cover run found no trace within depth 14 in which the buffer holds more than
16 counts, so the bounded check of a_no_overflow in ``make formal`` stays
well below the limit of 32.
