.. ============================================================================
.. interface.rst : ports, registers and output stream of cpd_top
.. ============================================================================

Interface
=========

The block is instantiated as cpd_top. It runs on the single clock i_clk,
and every input is sampled and every output changes on its rising edge. The
block has four port groups: the clock and reset, the front-end event inputs,
an AXI4-Lite slave for control and status, and an AXI4-Stream master for the
output records. The widths below are those of the package cpd_pkg.

Parameters
----------

The build options are given in the following table.

========== ======== ========== =================================================
Parameter  Values   Default    Effect
========== ======== ========== =================================================
EN_ACQ     0, 1     1          1 includes acquisition. With 0 the block runs
                               with forced timing only
MAX_M      128, 64  128        Largest PPM order accepted. 64 halves the count
                               buffers
========== ======== ========== =================================================

Ports
-----

The ports of cpd_top are listed in the following table. Directions are seen
from the block.

=================== ===== ====== ==============================================
Port                Dir   Width  Description
=================== ===== ====== ==============================================
i_clk               in    1      Clock, 333 MHz
i_rst_n             in    1      Synchronous reset, active low
i_fe_valid          in    8      Event present on lane l
i_fe_ts             in    8x20   Timestamp of lane l, i_fe_ts[l]
i_axil_awvalid      in    1      Write address valid
o_axil_awready      out   1      Write address ready
i_axil_awaddr       in    12     Write byte address
i_axil_awprot       in    3      Ignored
i_axil_wvalid       in    1      Write data valid
o_axil_wready       out   1      Write data ready
i_axil_wdata        in    32     Write data
i_axil_wstrb        in    4      Write byte strobes
o_axil_bvalid       out   1      Write response valid
i_axil_bready       in    1      Write response ready
o_axil_bresp        out   2      Write response, OKAY (0) or SLVERR (2)
i_axil_arvalid      in    1      Read address valid
o_axil_arready      out   1      Read address ready
i_axil_araddr       in    12     Read byte address
i_axil_arprot       in    3      Ignored
o_axil_rvalid       out   1      Read data valid
i_axil_rready       in    1      Read data ready
o_axil_rdata        out   32     Read data
o_axil_rresp        out   2      Read response, OKAY (0) or SLVERR (2)
o_axis_tvalid       out   1      Output beat valid
i_axis_tready       in    1      Output beat ready
o_axis_tdata        out   64     Output beat
o_axis_tlast        out   1      Last beat of a record
o_axis_tuser        out   1      Status beat, the first beat of every record
=================== ===== ====== ==============================================

Front end
^^^^^^^^^

The front-end port has no handshake and is never stalled. In each cycle
lane l presents one event when i_fe_valid[l] is high. Bits [6:0] of its
timestamp give the tick within the cycle's window, in 1/16 of a slot, and
bits [19:7] give the window number, which must equal the low 13 bits of the
time base in that cycle. An event with any other window number is dropped
and counted. Events are ignored while i_rst_n is low and while the soft
reset is active.

AXI4-Lite slave
^^^^^^^^^^^^^^^

Addresses are byte addresses of 32-bit registers, and bits [1:0] are
ignored. The slave holds one write and one read at a time.

A write address and write data are accepted independently, each when its
ready is high. o_axil_awready is high while no write address is held and no
write response is pending, and o_axil_wready likewise for the data. The
register takes the new value, and o_axil_bvalid rises, in the cycle after
the later of the two handshakes. Byte strobes apply to every
read-write field, and a byte whose strobe is low keeps its value. An action
bit (soft reset, arm, counter clear) acts only when the byte holding it is
strobed.

o_axil_arready is high while no read response is pending. The read data
are sampled in the cycle the read address is accepted and o_axil_rvalid
rises in the next cycle. A read thus returns a value from before any write
or counter increment in its own acceptance cycle.

The ready outputs depend only on i_rst_n and internal registers, never on
the valid inputs. The responses are given in the following table.

================================ ============ =====================================
Access                           Response     Effect
================================ ============ =====================================
Read or write of a register      OKAY         As the register map states
Write to a read-only register    OKAY         Ignored
Read of a write-only register    OKAY         Reads zero
Read or write in a reserved      OKAY         Reads zero, write ignored
block (table below)
Write of FM_MODE that is refused SLVERR       Ignored, ERROR.FM_REFUSED set
Any other address                SLVERR       Reads zero, write ignored
================================ ============ =====================================

AXI4-Stream master
^^^^^^^^^^^^^^^^^^

The output carries one record after another. The record layout and the
status beat fields are defined in the Records section of the Control,
Records and Errors chapter. o_axis_tuser is high on the status beat, which
opens every record, and low on data beats. o_axis_tlast is high on the last
beat of every record, so an event record is one beat with both set. A
codeword record at rate 1/3, 1/2 or 2/3 has 88, 132 or 176 beats.

The output follows AXI4-Stream. Once o_axis_tvalid is high, it and
o_axis_tdata, o_axis_tlast and o_axis_tuser hold until i_axis_tready is
high. With i_axis_tready held high, the beats of a record leave one a
cycle with no gap, and a record can start in the cycle after the last beat
of the previous one. Backpressure never stalls the input. It can only fill
the buffers, after which codewords are dropped and reported by a dropped
record.

Resets
------

i_rst_n is synchronous and active low, and is sampled like any input. It
resets every register, counter, queue and state machine, and the time base.
No state relies on a power-up value. From the first cycle that i_rst_n is
low until it is high again, o_axil_awready, o_axil_wready, o_axil_arready,
o_axil_bvalid, o_axil_rvalid and o_axis_tvalid are low. In the first cycle
with i_rst_n high the AXI4-Lite slave accepts a write address, write data
and a read address, and the registers hold their reset values.

The soft reset is a pulse. Writing 1 to CTRL.SOFT_RESET holds the receive
path and the decoder (cpd_ingest, cpd_track, cpd_acq, cpd_chest, cpd_cwbuf,
cpd_inner, cpd_outer, the decode sequencer and the decision buffers of
cpd_dbuf, except those held by records in the output stage) in reset for
16 cycles, starting in the cycle after the write is accepted. Writing the
bit again while the pulse runs restarts the 16 cycles. The events below
happen at the soft reset.

* Every half-buffer returns to free, and the pending armed start is cleared.
* The burst state machine returns to idle or search.
* Events presented during the 16 cycles are ignored.
* Every queued record is discarded, and the codeword records among them
  are counted in CNT_CW_DISCARDED. A codeword accepted during the 16 cycles
  is discarded and counted the same way.
* Every record whose status beat has entered the output stage before the
  soft reset starts is finished intact, and each codeword record among them
  keeps its decision buffer until its last beat. Any other record is
  discarded whole, never in part. The output is otherwise idle until the
  soft reset ends.
* Registers, counters, error flags and the time base keep their values,
  and the AXI4-Lite slave keeps working.

In the first cycle after the soft reset ends, the block takes register
accesses and events as usual. The exactly-once rule for codewords holds
between resets.

Time base
---------

The time base is a free-running 32-bit counter. It reads 0 in the first
cycle with i_rst_n high and increments by one every cycle, wrapping from
0xFFFFFFFF to 0. Only i_rst_n resets it. The forced start time is
compared against it, and its low 13 bits are the window number of the
front-end timestamps.

Register Map
------------

The registers are listed in the following table. Access types are RO (read
only), RW (read-write), WO (write only, reads zero), W1C (write 1 to clear)
and W1S (write 1 to start, self-clearing). The counters are given in
section Counters.

======== ============ ====== ============ ======================================
Offset   Name         Access Reset        Description
======== ============ ====== ============ ======================================
0x000    ID           RO     0x43504430   Block identifier
0x004    VERSION      RO     see below    Version and build options
0x008    CTRL         RW     see below    Enables, soft reset, decoder settings
0x00C    ERROR        W1C    0x00000000   Sticky error flags
0x010    FT_RATE      RW     0x08000000   Forced timing rate word
0x014    FT_PHASE     RW     0x00000000   Forced timing slot phase
0x018    FT_START     RW     0x00000000   Forced start time on the time base
0x01C    FT_ARM       WO     0x00000000   Arms one forced start
0x020    FM_MODE      RW     0x00000008   Forced mode
0x030    LOOP_GAIN    RW     0x00000B09   Tracking loop shifts
0x034    LOCK_THR     RW     0x00000200   Lock threshold
0x038    LOS          RW     0x00000218   Loss-of-signal settings
0x040    ACQ_DETECT   RW     0x00100020   Preamble detection settings
0x044    ACQ_SYNC     RW     0x01900E74   Sync marker settings
0x080    STATUS       RO     see below    Burst state, lock, half-buffers
0x084    TIMEBASE     RO     0x00000000   Time base
0x088    BURST_NUM    RO     0x00000000   Number of the current or last burst
0x0F0    CNT_CLEAR    WO     0x00000000   Clears every counter
0x100    CNT_*        RO     0x00000000   Counters, 0x100 to 0x144
======== ============ ====== ============ ======================================

The blocks at 0x03C and 0x048 to 0x07C are reserved for further tracking
and acquisition settings. Every other unlisted address up to 0xFFF is
unmapped.

Identification
^^^^^^^^^^^^^^

ID reads 0x43504430, the ASCII characters "CPD0". VERSION holds the fields
below.

====== ========== =============================================================
Bits   Field      Value
====== ========== =============================================================
7:0    MINOR      0
15:8   MAJOR      1
16     EN_ACQ     The EN_ACQ parameter
23:17  Reserved   0
31:24  MAX_M      The MAX_M parameter, 128 (0x80) or 64 (0x40)
====== ========== =============================================================

Control
^^^^^^^

CTRL holds the fields below. Unlisted bits read zero.

====== ============ ====== ====== =================================================
Bits   Field        Access Reset  Description
====== ============ ====== ====== =================================================
0      ENABLE       RW     0      Bursts are followed only while set
1      SOFT_RESET   W1S    0      Starts the 16-cycle soft reset, reads 1 while
                                  it runs
2      FT_EN        RW     note   Forced timing
3      FM_EN        RW     0      Forced mode, from FM_MODE instead of the header
4      ES_EN        RW     0      Early stopping on a CRC pass
11:8   ITER_MAX     RW     8      Iteration limit, 1 to 8
====== ============ ====== ====== =================================================

FT_EN resets to 0 when EN_ACQ is 1. When EN_ACQ is 0 it resets to 1, reads
1 and ignores writes. A write of 0 to ITER_MAX stores 1, and a write of 9
to 15 stores 8.

While ENABLE is clear, a burst start (the armed forced start, or a preamble
found by acquisition) is not followed. The framing stops at once, no burst
number is used and no record is queued. Clearing ENABLE does not end a
burst in progress, and it does not cancel a pending armed start. A start
that arrives in the payload of such a burst still ends it with a truncated
record.

ES_EN and ITER_MAX are sampled when the decoder takes a codeword, and FM_EN
and FM_MODE at the end of the header field. FT_EN should be changed only
while STATUS.STATE is idle or search.

Error flags
^^^^^^^^^^^

ERROR holds sticky flags. Writing 1 to a bit clears it. When the block sets
a flag in the same cycle as a write clears it, the flag stays set.

====== ============== =========================================================
Bits   Field          Set when
====== ============== =========================================================
0      FM_REFUSED     A write of FM_MODE was refused
1      REC_OVERFLOW   An event record was lost because the queue was full
====== ============== =========================================================

Forced timing
^^^^^^^^^^^^^

FT_RATE, FT_PHASE and FT_START are 32-bit RW registers. The rate word R is
the number of slots per cycle in unsigned 8.24 format, 0x08000000 at
nominal rate. The slot phase P is the NCO position in the same format at
the start window, within a lead-in symbol of 20 slots. FT_START is the value
of the time base in the start window. The ranges of R and P and the timing
of the header that follows are given in the Forced timing section of the
Slot Assignment and Tracking chapter.

A write of 1 to FT_ARM bit 0 arms one start with the values that FT_RATE,
FT_PHASE and FT_START hold at that moment. Later writes to them do not
change a pending start. One start can be pending. An arm written while one
is pending replaces it. A start time S fires in window S when S is at
least a + 2, where a is the time base in the cycle in which the FT_ARM write
is accepted. An earlier S is in the past and fires after the time base
wraps. A pending start survives loss of signal and the end of a burst, and
is cleared when it fires, when FT_EN is cleared, by the soft reset and by
i_rst_n. An arm written while FT_EN is clear or the soft reset runs has no
effect. STATUS.ARM_PENDING shows a pending start.

Forced mode
^^^^^^^^^^^

FM_MODE has the layout of the header information bits.

====== ========== ====== ====================================================
Bits   Field      Reset  Description
====== ========== ====== ====================================================
1:0    M          0      PPM order code, 0 to 3 for M = 16, 32, 64, 128
3:2    RATE       2      Rate code, 0 to 2 for 1/3, 1/2, 2/3
10:4   COUNT      0      Number of codewords in a burst, less one
====== ========== ====== ====================================================

A write whose resulting value has an M above MAX_M (code 3 when MAX_M is
64) or the reserved rate code 3 is refused. FM_MODE keeps its old value,
the response is SLVERR and ERROR.FM_REFUSED is set.

Tracking loop
^^^^^^^^^^^^^

The loop and loss-of-signal settings are given in the following table.
Their meaning is defined in the Tracking loop and Loss of signal sections of
the Slot Assignment and Tracking chapter. They are applied to the next
symbol that cpd_track processes.

========== ====== =========== ====== ==========================================
Register   Bits   Field       Reset  Description
========== ====== =========== ====== ==========================================
LOOP_GAIN  3:0    KP          9      Proportional shift after settling
LOOP_GAIN  11:8   KI          11     Integral shift after settling
LOCK_THR   15:0   THRESHOLD   0x200  Lock threshold on the error average
LOS        7:0    SYMS        24     Dark symbols in a row for loss of
                                     signal, 0 disables it
LOS        11:8   LEVEL       2      A symbol is dark when its pulse count is
                                     below this value
========== ====== =========== ====== ==========================================

Unlisted bits of these registers read zero and ignore writes.

Acquisition
^^^^^^^^^^^

The acquisition settings are given in the following table. Their meaning
is defined in the Peak search, Preset, Sync and Settings sections of the
Acquisition chapter, whose defaults they take at reset. cpd_acq samples
them at the end of every peak search, and ACQ_SYNC.WINDOW at the preset.
The registers exist in both builds and have no effect when EN_ACQ is 0.

========== ====== =========== ====== ==========================================
Register   Bits   Field       Reset  Description
========== ====== =========== ====== ==========================================
ACQ_DETECT 11:0   MIN         32     Least signal for a detection
ACQ_DETECT 23:16  BG_MUL      16     Signal against background, in sixteenths
ACQ_SYNC   7:0    FLOOR       116    Sync floor against the second epoch's
                                     signal, in 1/1024
ACQ_SYNC   15:8   BG_MUL      14     Sync threshold against the background,
                                     in 1/1024
ACQ_SYNC   25:16  WINDOW      400    Sync symbols searched after a preset
========== ====== =========== ====== ==========================================

Unlisted bits of these registers read zero and ignore writes.

Status
^^^^^^

STATUS holds the fields below.

====== ============= =========================================================
Bits   Field         Description
====== ============= =========================================================
2:0    STATE         Burst state, encoded as in the next table
3      LOCK          The tracking loop is locked
4      ARM_PENDING   A forced start is pending
5      SRST_ACTIVE   The soft reset is running
6      OUT_BUSY      A record is on its way out of the stream port
15:8   HB            State of half-buffer h in bits 2h+9:2h+8
20:16  QUEUE         Number of queued records, 0 to 16
====== ============= =========================================================

The burst states are encoded as follows.

===== =========== ============================================================
Value State       Meaning
===== =========== ============================================================
0     IDLE        No burst. Forced timing waits here for the armed start
1     SEARCH      Acquisition searches for a preamble (FT_EN clear)
2     HEADER      Receiving the header
3     PAD         Header accepted, waiting for the first payload symbol
4     PAYLOAD     Receiving the codewords of the burst
5     SYNC        Preamble found and the NCO preset, searching for the sync
                  marker
===== =========== ============================================================

A half-buffer state is 0 free, 1 filling, 2 full or 3 decoding.

BURST_NUM bits [15:0] hold the number of the current burst, or of the last
one when no burst is in progress. Burst numbers start at 0 after i_rst_n,
count every burst whose header is decoded, in error or not, wrap at 65,536 and are kept
through the soft reset. The status beat carries the low 8 bits.

Counters
--------

The counters are 32-bit and read only. Every counter saturates at
0xFFFFFFFF, keeps its value through the soft reset and is reset to zero by
i_rst_n. A write of 1 to CNT_CLEAR bit 0 sets every counter to zero. When a
clear meets an increment in one cycle the counter takes the value of that
increment, so no event is lost. The counters are listed in the following
table.

======= ======================= ===============================================
Offset  Name                    Increment
======= ======================= ===============================================
0x100   CNT_EVENTS              Valid events presented, wrong window included
0x104   CNT_WIN_ERRORS          Events dropped for a wrong window number
0x108   CNT_BURSTS              Burst starts followed (header field reached)
0x10C   CNT_SYNCS               Sync markers found by acquisition
0x110   CNT_SYNC_MISSES         Sync not found within ACQ_SYNC.WINDOW symbols
0x114   CNT_HDR_CORRECTED       Headers accepted after a corrected error
0x118   CNT_HDR_FAILED          Headers in error (header error records)
0x11C   CNT_CW_ACCEPTED         Codewords accepted
0x120   CNT_CW_DECODED          Codeword results taken for output
0x124   CNT_CRC_PASSED          Results with the CRC flag set
0x128   CNT_CRC_FAILED          Results with the CRC flag clear
0x12C   CNT_ITERATIONS          Iterations of each result, added
0x130   CNT_CW_DROPPED          Codewords dropped for lack of a half-buffer
0x134   CNT_BURSTS_DROPPED      Bursts dropped from their first codeword
0x138   CNT_TRUNCATED           Truncated records queued
0x13C   CNT_REC_OVERFLOW        Event records lost to a full queue
0x140   CNT_CW_DISCARDED        Accepted codewords discarded by soft reset
0x144   CNT_DEC_BUSY            Cycles with the decoder busy
======= ======================= ===============================================

A result is taken for output when the output stage starts its record. A
codeword accepted while the soft reset runs is counted in CNT_CW_DISCARDED
and not in CNT_CW_ACCEPTED.
CNT_BURSTS counts a burst when the state machine enters HEADER, including a
burst whose header is then cut short by a soft reset, loss of signal or a
new start. Such a burst takes no burst number, because burst numbers count
decoded headers only.
CNT_CW_DROPPED adds the declared count less the codeword number of the
dropped record. CNT_SYNCS and CNT_SYNC_MISSES stay zero in the EN_ACQ = 0
build.

Burst Control
-------------

The burst state machine follows the Burst sequencing section of the Control,
Records and Errors chapter. The rules below fix what it does where the
chapter leaves a choice.

With acquisition the state machine waits in SEARCH. A preset from cpd_acq
moves it to SYNC, and the frame pulse that follows the sync marker moves it
to HEADER, which counts as a burst start. When the marker is not found
within ACQ_SYNC.WINDOW symbols, the miss is counted, the framing stops and
the state returns to SEARCH. Loss of signal in SYNC also returns it to
SEARCH. With forced timing the state machine waits in IDLE, with
STATUS.ARM_PENDING showing a pending start, and the armed start moves it to
HEADER.

* A header in error queues a header error record and stops the framing.
  The state returns to idle or search.
* A preset while ENABLE is clear is not followed. The framing stops and the
  state stays in SEARCH.
* A burst start during the header or pad of another burst abandons that
  burst without a record, and the new burst is followed. Loss of signal
  during the header or pad abandons the burst without a record as well.
* A burst start (the armed start, or a preset from a preamble found during
  the payload) or loss of signal during the payload ends the burst early
  with a truncated record, unless the burst has already had a dropped
  record. After a drop, the burst ends without a further record. After a
  preset the state moves to SYNC and the new burst is followed.
* The payload begins in the cycle in which STATUS.STATE reads PAYLOAD,
  which follows the field that cpd_track gives each window and not the
  beats that have reached cpd_cwbuf. A start or loss of signal from that
  cycle on gives a truncated record even when no payload beat has arrived,
  and the record then names codeword 0.
* After loss of signal or the end of a burst, the state returns to SEARCH,
  or with forced timing to IDLE. A start armed before that is kept and
  fires at its time.
* Whether a burst that meets a new start had completed is decided from the
  outputs of cpd_cwbuf one cycle after the frame pulse of a forced start and
  two cycles after a preset, once the old frame's last beats have arrived.
  A codeword counts as received only when its last slot, guard slots
  included, completes in window W − 5 or earlier, where W is the window that
  the start loads (the start time S of a forced start, the window of the
  preset). The slots of windows W − 4 to W − 1 are discarded inside
  cpd_ingest.
  A burst whose last declared codeword completes by then ends normally, and
  the start is a new burst.

Record queue
^^^^^^^^^^^^

The record queue holds 16 records. A codeword record is queued as a
placeholder when its codeword is accepted, and its status and data are
filled from the decoder result when it reaches the head. A record leaves
the queue when the output stage starts it. An event record is
queued only while fewer than 8 event records are queued, which leaves 8
entries for codewords, more than the half-buffers and decision buffers can
hold. A refused event record increments
CNT_REC_OVERFLOW, sets ERROR.REC_OVERFLOW and sets the overflow bit of the
next record queued. The output stage holds up to 4 beats. Its records are
not counted in STATUS.QUEUE or in the limit of 8 event records, so while
the output is stalled up to 4 one-beat event records can wait there besides
the 8 in the queue. When a codeword is accepted in the cycle of an event,
the codeword record is queued first.

Concurrent Requests
-------------------

The outcome wherever two requests meet on one register or resource in one
cycle is given in the following table.

================================================ ================================
Requests in one cycle                            Outcome
================================================ ================================
Read and write of one register                   The read returns the old value
Read of a counter and its increment              The read returns the old value
CNT_CLEAR and a counter increment                Counter equals the increment
ERROR clear and the flag being set               Flag stays set
FM_MODE or FT_* write and its use by the         The use sees the old value
burst state machine
Half-buffer freed by the decoder and needed      The half-buffer counts as free
by a codeword start                              and the codeword is accepted
Codeword accepted and an event record            Codeword record queued first
Soft reset write and a record start on the       The record is finished intact
stream
Soft reset and a codeword accepted               Codeword discarded and counted
Soft reset write and an arm write                Arm ignored
i_rst_n and a soft reset                         i_rst_n governs
Any two AXI4-Lite channels                       Free, each channel is
                                                 independent
================================================ ================================

Mode-Change Latency
-------------------

The latency from a codeword's last slot to its last output beat is at most
10,500 cycles in steady state at M=16. It is longer only when a burst of
M=16 codewords follows a burst at a higher order with no gap, because the
decoder is still busy with the last codeword of the earlier burst. The worst
case is an M=128 codeword at rate 2/3 with 8 iterations. Its decode ends
about 18,700 cycles after its last slot. The first M=16 codeword of the next
burst ends 12,200 cycles after that slot when the burst has a preamble and
sync (1,700 cycles of preamble, sync, header and pad, then 10,500 of
codeword), and about 10,850 cycles after it when the burst has forced timing
and starts at the least spacing of 5 windows that the End of a frame section
of the Slot Assignment and Tracking chapter allows (5 cycles, up to 3 of
lead-in, 340 of header and pad, then 10,500 of codeword). Each M=16 decode
takes about 8,720 cycles of the 10,500 a codeword lasts, so the backlog
shrinks by about 1,780 cycles a codeword.

The following table gives the bound for the codewords of the new burst,
with early stopping off and i_axis_tready held high. The forced start
column holds for any forced start at the least spacing or later.

=============== ======================= =======================
Codeword        Latency bound (cycles)  Latency bound (cycles)
                after preamble and sync after a forced start
=============== ======================= =======================
0               16,000                  16,900
1               14,300                  15,200
2               12,500                  13,500
3               10,500                  11,800
4 and later     10,500                  10,500
=============== ======================= =======================

No codeword is dropped during the transient, because the first M=16
codewords take the two free half-buffers and the next one starts only after
the M=128 codeword has released its own.
