.. ============================================================================
.. formal.rst : formal proofs of ownership, order and progress
.. ============================================================================

Formal Proofs
=============

The block's ownership, ordering and progress rules are proved with
SymbiYosys on harnesses in dv/formal. Each harness instantiates the RTL of
one unit, drives its inputs freely within the contracts stated below, and
checks the properties written at the end of the RTL modules together with
properties of its own. Every property is a clocked assertion of one
expression, so it is also a concurrent assertion that the Verilator
testbenches check in every unit and top-level test. ``make formal`` runs
every proof, prints its engine, mode, depth, result and run time, and fails
when any proof is not a pass, an undecided or timed-out proof included.

Proofs
------

The proofs run by ``make formal`` are listed in the following table. An
induction proof (mode prove, engine smtbmc with yices) is unbounded, and
its depth is the induction length k. A PDR proof (abc pdr) is unbounded and
has no depth. A bounded proof (mode bmc) holds only up to its depth. The
run times were measured on one core of an 8-core machine shared with other
jobs.

=========== ======================== ========== ======= =========== ================
Proof       Harness                  Engine     Mode    Depth       Run time
=========== ======================== ========== ======= =========== ================
cwbuf-own   cpd_cwbuf_formal         yices      prove   k = 6       21 s
ctl-order   cpd_ctl_order_formal     abc pdr    prove   none        undecided, 30 min
ctl-axil    cpd_ctl_axil_formal      yices      prove   k = 4       2 s
take        cpd_take_formal          yices      prove   k = 2       2 s
formal-pi   cpd_outer_pi_formal      yices      bmc     40          28 s (both sizes)
formal-dbuf cpd_dbuf_own_formal      yices      prove   k = 4       15 s
=========== ======================== ========== ======= =========== ================

ctl-order has not been decided. Its base case passes at depth 3. The
induction step (yices at k = 2, 3 and 8, bitwuzla at k = 2) was stopped
after 2 to 10 minutes without a result, and abc pdr after 30 minutes or
more on each of three versions of the harness. Bounded runs of depth 16 and 24
with yices reached steps 8 and 9 in about two minutes and were stopped
there. ``make formal`` stops
each proof after 900 seconds (``FORMAL_TIMEOUT``) and fails until this proof
closes, and CI reports it as a known failure. The record order is also
checked in every simulation by the assertions a_start_order and
a_send_order in cpd_ctl. The inner-alpha proof of the alpha buffer schedule below runs on its own
(``make formal-proof-inner_alpha``) and is not part of ``make formal``.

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
codeword accepted before it ends. Event records (dropped, truncated, header
error) are pushed freely, soft resets and stream backpressure are free, and
at most 8 codewords wait in the queue, the number that the half-buffers,
decoder and decision buffers can hold. Because the design only moves the
tags, consecutive tags on the stream mean that every codeword leaves exactly
once and in acceptance order. The properties below are proved.

====================== ===================================================
Property               Statement
====================== ===================================================
a_order                Codeword records leave with consecutive tags. Across
                       a soft reset, the records started before it finish,
                       and the next one is the first codeword accepted after
                       it
a_status_first         Every record opens with its status beat
a_event_single         An event record is one beat with tlast
a_codeword_length      A codeword record ends after 87, 131 or 175 data
                       beats, as its rate gives
a_result_matches       A result is taken only for the codeword at the head
                       of the queue
a_tvalid_hold,         The stream holds tvalid and the beat under
a_payload_stable       backpressure
a_hold_before_release  A decision buffer is released only while held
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

formal-pi proves, at N = 60 and N = 120 with coefficients that meet the same
conditions as the full size, that two different choices of engine, step and
bit position give different addresses, that the backward pass retraces the
forward one, and that every address is below N. The proof is bounded at
depth 40, which is past the end of both passes at either size. The harness
state no longer changes after that, so the bound covers every reachable
state.

Alpha buffer schedule
^^^^^^^^^^^^^^^^^^^^^

inner-alpha holds cpd_inner with data-free RAM stand-ins, since the
property depends on the window schedule only. It tracks which alpha buffer
entries have been written by the last chunk of a forward step and not yet
read by the backward pass. It proves that a write enable held high (the
fault of mutant 7 in the mutant table) would write only entries that no
later read needs, and that every read finds an entry written since the last
read, soft reset or i_rst_n. The forward recursion does not read the alpha
buffer, so both versions write the same data and return the same data on
every read, and the mutant would be equivalent at the ports of cpd_inner.
The proof has not closed: abc pdr was stopped after 30 minutes at frame 26
without a result.
