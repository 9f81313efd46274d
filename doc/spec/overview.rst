.. ============================================================================
.. overview.rst : block overview
.. ============================================================================

Overview
========

Cannes-SCPPM is a burst demodulator and iterative serially concatenated PPM
(SCPPM) decoder for photon-counting optical crosslinks. It takes detection
events from a photon-counting front end, assigns them to slots against a
tracking NCO, frames each burst, buffers whole codewords of slot counts and
decodes them. Information bits leave on a 64-bit AXI4-Stream, one record
per codeword. Control, status and counters sit on a 32-bit AXI4-Lite port.

The block runs on one clock at 333 MHz, which is the 2.664 Gslot/s slot rate
over 8 slots a cycle. It handles PPM orders 16, 32, 64 and 128 with a guard
time of a quarter symbol, and code rates 1/3, 1/2 and 2/3. Codewords are
16,800 coded bits and are decoded with up to 8 iterations.

.. code-block:: text

    i_fe_* --+--> cpd_ingest --beats--+--> cpd_cwbuf --counts--> cpd_inner <--> LLR memory <--> cpd_outer
             |        ^ NCO           +--> cpd_track                 ^ metric table                  | decisions
             |        +---------------+    (NCO, loop, lock)         |                               v
             |                        +--> cpd_chest ----------------+                    decision buffers
             +--> cpd_acq (fold, sync) --> NCO preset                  cpd_ctl: burst FSM, records,
                                                                       AXI4-Lite, AXI4-Stream

The units are listed in the following table.

============ =================================================================
Unit         Function
============ =================================================================
cpd_ingest   Slot assignment of up to 8 events a cycle, 4-bit saturating
             counts, guard dropping, symbol-aligned beats of 8 data slots
cpd_acq      Preamble fold over 9 rate hypotheses, NCO preset, sync marker
             correlation, new-preamble watch during the payload
cpd_track    32-bit NCO, second-order early-late loop, lock, loss of signal
cpd_chest    Per-codeword ns and nb estimates and the channel metric table
cpd_cwbuf    Four half-buffers of slot counts, header decoding, descriptors
cpd_inner    Accumulate-PPM APP decoder, 16 engines
cpd_outer    4-state BCJR decoder, 16 engines, decisions, CRC, early stop
cpd_ctl      Burst state machine, decode sequencing, registers, records
============ =================================================================

The top module is cpd_top. Its parameter EN_ACQ (default 1) includes
cpd_acq, and MAX_M (128 or 64, default 128) sets the largest PPM order and
the size of the count buffers.
