.. ============================================================================
.. control.rst : burst sequencing, records, errors and resets
.. ============================================================================

Control, Records and Errors
===========================

Time base
---------

The time base is a 32-bit counter that starts at 0 when i_rst_n is released
and increments every cycle. Its low 13 bits are the window number. An event
presented in a cycle where the time base reads T must carry window number
T mod 8192 in timestamp bits [19:7]. The time base is reset only by i_rst_n.
It keeps running through a soft reset, because the front end numbers its
windows in step with it and cannot see the soft reset.

Burst sequencing
----------------

cpd_ctl runs the burst state machine. With forced timing the host programs
the NCO rate word, the slot phase and the start time on the time base, and
then arms the start. The NCO loads at the start time and the burst proceeds
from its header. With acquisition, cpd_acq presets the NCO and reports the
end of the sync marker, and the burst proceeds from its header in the same
way.

The header is followed by the pad, during which the decoded mode (or the
forced mode) is applied, and then by the payload. The burst ends normally
when its declared number of codewords has been received. The state machine
then returns to acquisition, or with forced timing to idle, or to the armed
state when a further start is pending.

One armed start can be pending at any time, including during a burst. It
survives loss of signal and the normal end of a burst.

Early end of a burst
^^^^^^^^^^^^^^^^^^^^

A burst ends early when one of the events below occurs in its payload
before the declared codewords have arrived.

* Loss of signal, as defined by cpd_track.
* A new preamble found by the fold of cpd_acq.
* The time of the pending armed start.

The partial codeword is discarded, its half-buffers are freed and a
truncated record is queued. After loss of signal the state machine returns
to acquisition, or with forced timing to idle or to the armed state. After a
new burst start the new burst begins at once, from the armed timing or from
the fold result that was just found, so the burst that ended the old one is
received.

The early end is decided in the cycle after the last beat of the old frame
has reached cpd_cwbuf, on the outputs of cpd_cwbuf in that cycle. For loss
of signal this is the cycle of o_los. A new burst start loads the NCO in the
cycle in which the forced start fires or the acquisition preset arrives, and
the decision falls two cycles later. cpd_ctl therefore makes it one cycle
after the frame pulse of a forced start and two cycles after a preset.

Up to and including the cycle of the decision, the acceptances, drops and
burst end reported by cpd_cwbuf belong to the old burst. When the last
codeword of the old burst completes (o_burst_done) in that time, the burst
ends normally and no truncated record is queued. A drop reported in that
time queues its dropped record, and the burst then ends without a further
record. Otherwise the truncated record names the codeword given by
o_cw_index in the cycle of the decision, which is the next codeword when one
is accepted in that cycle. The abort that frees the partial codeword
reaches cpd_cwbuf in the following cycle, after the last beat of the old
frame and ahead of the first beat of the new one.

Codeword acceptance and drops
-----------------------------

A codeword is accepted when its half-buffers have filled completely, in the
cycle after its last beat. It is offered to the decoder once its channel
estimate is complete. An early end of the burst in the cycle of an
acceptance comes after it, so the codeword's record precedes the truncated
record. When a codeword's first symbol arrives and
the half-buffers it needs are not free, that codeword and the rest of its
burst are dropped and a dropped record is queued. When this happens at the
burst's first codeword the whole burst is dropped. The input never stalls.

Records
-------

Records leave on the AXI4-Stream in one ordered queue. Accepted codewords
leave exactly once, in acceptance order, and event records are placed among
them in the order their events occurred.

A codeword record is one status beat, with tuser set, followed by
ceil(K/64) data beats, with tlast on the last one. User bit b[n] is placed in
data beat n div 64 at bit n mod 64. Bits past K−1 in the last beat are zero.
An event record is one status beat with tuser and tlast set.

The status beat fields are defined in the following table.

======== ============== =======================================================
Bits     Field          Content
======== ============== =======================================================
3:0      Type           0 codeword, 1 dropped, 2 truncated, 3 header error
4        CRC            CRC pass of the delivered decisions (codeword only)
5        Overflow       Event records were lost before this record
6        Early          The decode ended by early stopping (codeword only)
7        Reserved       Zero
11:8     Iterations     Iterations whose decisions are delivered (codeword)
13:12    M              PPM order code of the burst
15:14    Rate           Rate code of the burst
22:16    Codeword       Codeword number within the burst
23       Reserved       Zero
31:24    Burst          Burst number, low 8 bits
47:32    nb             Background estimate (codeword only)
63:48    ns             Signal estimate (codeword only)
======== ============== =======================================================

CRC, Early, Iterations, nb and ns are zero in an event record. For a
dropped record the codeword number is that of the first dropped
codeword. For a truncated record it is that of the discarded partial
codeword. For a header error record the mode fields hold the header as
decoded and the codeword number is zero. Burst numbers count every burst
whose header was decoded, in error or not, from 0 after i_rst_n.

Errors and limits
-----------------

The outcome of each error or limit case is given below.

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
Event with the wrong window number              Dropped and counted
More than 15 photons in a slot                  Count saturates at 15
Header in error                                 Burst ignored, header error
                                                record, counter
Sync not found within its search window         Back to acquisition, counter
Early end of a burst                            Truncated record, as above
No free half-buffer at a codeword start         Rest of the burst dropped,
                                                dropped record, counter
Event record queue full                         Record lost, counter, overflow
                                                flag in the next record
No background or very weak signal               Floored estimates, saturated
                                                metric table, decode proceeds
Forced M above MAX_M                            Write refused, error flag
=============================================== ===============================

Resets
------

i_rst_n is synchronous and active low. It resets every register, counter and
queue, and the time base. While it is asserted the AXI4-Lite port accepts no
transfer and the AXI4-Stream output holds tvalid low.

The soft reset bit returns every unit of the receive path and the decoder to
its reset state and every half-buffer to free. It keeps the registers, the
counters and the time base. Events presented while it is set are ignored.
The output stage finishes every record it has started before the soft reset
starts, and keeps the decision buffer of each codeword record among them
until its last beat. Every other queued record and every codeword in flight is
discarded, and a counter gives the number of accepted codewords discarded.
The exactly-once rule holds between resets.

The soft reset register of cpd_ctl is copied at the boundary of every unit
it resets. cpd_ctl gives the next state of its register on o_srst_nxt, and
cpd_ingest, cpd_track, cpd_acq, cpd_chest, cpd_cwbuf, cpd_inner, cpd_outer,
cpd_seq and cpd_dbuf each register it from their i_srst_nxt, as does every
engine of cpd_inner. Every copy therefore rises and falls on the same edge
as the register of cpd_ctl, and the fan-out of each copy stays inside the
block that holds it, where that block's own timing run covers it. The
soft reset of cpd_dbuf spares the decision buffers held by records in the
output stage (Decoder chapter, Ownership). The next state is decoded from
the AXI4-Lite write in the cycle in which it is accepted, so its path from
the AXI4-Lite inputs to every copy crosses the block and is timed in the
joined synthesis run.
