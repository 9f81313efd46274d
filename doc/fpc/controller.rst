.. ============================================================================
.. controller.rst : fine-pointing controller design and arithmetic
.. ============================================================================

Fine-Pointing Controller
========================

The fine-pointing controller closes the loop from a quadrant detector (QD) to
a two-axis fast-steering mirror. Quadrant intensities are summed into
updates, each update gives a normalized spot centroid, and a control law per
axis turns the centroid error into mirror drive words. A mode unit scans for
the spot, acquires it, rides out loss of signal and holds. A low-pass copy
of the drive is offered to the coarse pointing assembly (offload), and a
telemetry stream reports the updates. The host sees a 32-bit AXI4-Lite port.

The block is cpd_fpc_top. It is used alone and has no port in common with
the decoder. It runs on one 333 MHz clock with a synchronous active-low
reset. Its ports and registers are given in the Fine-Pointing Controller
Interface chapter.

.. code-block:: text

    i_qd_* --> cpd_fpc_front --tick--> cpd_fpc_cent --ex,ey--> cpd_fpc_law --drive--> cpd_fpc_out --> o_fsm_*, o_off_*, o_tlm_*
               (sums, timeout)          (dark offsets,          (setpoint, matrix,        (DAC words,
                                         reciprocal, ratios)     biquads, drive stage)     offload, telemetry)
                                              |                      ^
                                              +---> cpd_fpc_mode ----+  IDLE OPEN SCAN TRACK HOLD, engine steps
                                        cpd_fpc_regs: AXI4-Lite, loop sets, commit, status, counters, statistics

The units are listed in the following table.

============== ===============================================================
Unit           Function
============== ===============================================================
cpd_fpc_front  Sample accumulation, update boundaries, timeout ticks, overrun
cpd_fpc_cent   Dark offsets, sum and differences, dark decision, reciprocal and
               ratios
cpd_fpc_law    Setpoint, matrix, four biquad sections per axis, anti-windup,
               integrator deadband, base drive, drive stage
cpd_fpc_mode   Engine step counter, mode state machine, scan spiral,
               acquisition and loss-of-signal counts
cpd_fpc_out    DAC words, offload filter, telemetry records and FIFO
cpd_fpc_regs   Registers, loop parameter sets and commit, mode requests,
               status and interrupt, counters, statistics, soft reset
============== ===============================================================

1 Updates and Ticks
-------------------

A sample is the four unsigned 16-bit intensities A, B, C and D of the QD,
presented with i_qd_valid. At most one sample is taken a cycle. The
quadrants lie as follows, seen on the detector: A upper right, B upper left,
C lower left and D lower right, so that positive X points right and positive
Y points up.

An update is D consecutive samples (D = 1 to 4,096, the SPU field plus one).
Each quadrant is summed into a 28-bit sum, which cannot overflow. The cycle
in which the D-th sample is taken is the update's last cycle, and the next
sample starts a new update. Samples are never back-pressured.

A tick is what the engine processes. It is either an accepted update or a
timeout tick. Let r be the cycle of the last tick, or the last cycle of a
hard or soft reset if no tick has occurred since. A timeout tick occurs in
the first cycle c after r with c - r ≥ TICK_TO, where TICK_TO is the value
in use in cycle c, unless an update completes in that cycle, which is then
the tick instead. The partial update is discarded at a timeout tick, and a
sample taken in the timeout cycle is the first sample of the next update.
When the SPU in use from the timeout cycle is 0 (D = 1), that sample is
discarded too, because its update would complete in the timeout cycle.
TICK_TO is at least 128 (smaller writes are stored as 128), so ticks of
either kind are at least 128 cycles apart unless updates arrive faster.

The engine runs one tick at a time. It is busy for FPC_BUSY = 62 cycles
after the cycle t of a tick, from t + 1 to t + 62. An update that completes
while the engine is busy is dropped whole: it is not a tick, it does not
restart the timeout timer, and it is counted as an overrun (STATUS.OVERRUN,
CNT_OVERRUN). Updates that complete at least 63 cycles apart are therefore
all accepted, and the specified update interval of 128 cycles leaves the
engine idle at least 66 cycles between ticks.

A tick is dark when it is a timeout tick or when its update is dark (the
sum Σ below SIG_MIN). Every tick, dark or not, and in every mode, produces
exactly one pair of drive words on o_fsm_*, FPC_LATENCY = 60 cycles after
the tick's cycle t.

2 Centroid
----------

The active dark offsets are subtracted from the four sums, each result
saturating at zero:

.. code-block:: text

    a = max(SA - DARK_A, 0)   (and likewise b, c, d, 28 bits each)
    Σ = a + b + c + d                          30 bits unsigned
    X = (a + d) - (b + c)                      31 bits signed
    Y = (a + b) - (c + d)                      31 bits signed

The update is dark when Σ < SIG_MIN. SIG_MIN is at least 16 (smaller writes
are stored as 16), so Σ is never zero when a ratio is formed. A dark update
and a timeout tick have no ratio, and their e_x and e_y are reported as 0.
A timeout tick reports Σ = 0.

The ratios e_x = X/Σ and e_y = Y/Σ are formed in Q1.15 without a divider.
Let p be the position of the leading one of Σ (4 to 29). Then:

.. code-block:: text

    m    = (Σ << (29 - p)) >> 6                24 bits, bit 23 set (Q1.23)
    i    = m[22:16]                            seed index, 7 bits
    S    = SEED[i]                             12 bits
    t    = m * S                               36 bits
    u    = (2^36 - t) >> 12                    24 bits (Q1.23)
    r    = (S * u + 2^14) >> 15                21 bits, about 2^20 / (m / 2^23)
    e_x  = sat16((X * r + 2^(p+4)) >>> (p + 5))
    e_y  = sat16((Y * r + 2^(p+4)) >>> (p + 5))

The seed table is SEED[i] = round(2^12 / (1 + (i + 0.5) / 128)) for i = 0
to 127, rounded half up. Every shift of a signed value is arithmetic, so
the ratio is rounded half up, and sat16 saturates to -32,768 and +32,767.
X = Σ gives +32,767. X = -Σ gives -32,768, or -32,767 where r falls just
short of 2^20 (Σ a power of two, and a few others such as 16,385). Over all
2^23 mantissas the
reciprocal r lies within a relative 1.64·10^-5 of 2^43 / m, which is
0.54 LSB at |e| = 1, so with the final rounding the ratio lies within about
1.04 LSB of the exact ratio 32,768 X / Σ for every Σ from 16 to full scale.
The limit the design must meet is 2 LSB.

3 Control Law
-------------

The law runs on a tick only in TRACK and only when the tick is not dark. It
works in data units of 2^-8 drive LSB, in 24-bit signed words, with the
following steps per axis.

Setpoint. e'_x = e_x - SP_X and e'_y = e_y - SP_Y, 17 bits signed.

Matrix. The matrix turns detector axes into mirror axes:

.. code-block:: text

    u_x = sat24((M00 * e'_x + M01 * e'_y + 2^14) >>> 15)
    u_y = sat24((M10 * e'_x + M11 * e'_y + 2^14) >>> 15)

The matrix entries are 24-bit signed, so an entry of 2^15 gives one data
unit per error LSB. The sign of the loop is set by the matrix.

Sections. Four biquad sections in direct form I follow in order, section 0
taking u and each later section the output of the one before. With input x,
states x1, x2 (past inputs) and y1, y2 (past outputs), coefficients b0, b1,
b2, a1 and a2 (24-bit signed) and the section shift s (0 to 7):

.. code-block:: text

    acc = b0*x' + b1*x1 + b2*x2 - a1*y1 - a2*y2       56 bits, exact
    y   = sat24((acc + 2^(14+s)) >>> (15 + s))
    x2 <- x1, x1 <- x', y2 <- y1, y1 <- y

A coefficient c thus stands for c / 2^(15+s), which gives a range of ±2 with
22 fraction bits at s = 7 and ±256 at s = 0. The transfer function of a
section is (b0 + b1 z^-1 + b2 z^-2) / (1 + a1 z^-1 + a2 z^-2).

x' is the section input x, except in a section marked as an integrator,
where x' = 0 when either of the following holds:

- Integrator deadband: |u| ≤ INT_DB for the section's axis (u of that axis,
  in data units).
- Anti-windup: on the last tick on which the law ran, the target of that
  axis was above the upper limit (over_hi) and x > 0, or below the lower
  limit (under_lo) and x < 0. The rule assumes that the sections after an integrator have a
  positive gain at low frequency, so the matrix carries the sign of the
  loop.

A bypassed section gives y = x and its four states are written as zero.

Output. The law's output in drive LSB is

.. code-block:: text

    v = sat16(base + ((y3 + 2^7) >>> 8))

where y3 is the output of section 3 and base is the axis's base drive. v is
kept until the next law update or load, and it is the TRACK target of a
tick on which the law does not run.

Load. The TRACK entry load sets base to the last drive word issued on each
axis, clears all section states and sets v = base, so the loop starts from
the drive already applied.

The sections' states, v and the anti-windup flags are written only after
the tick's drive words are known, and never on a tick on which the law
does not run, so a frozen law keeps its states exactly.

4 Drive Stage
-------------

Every tick passes one drive stage per axis, whatever the mode. The target
of the tick is chosen by the mode (section 5). Then:

.. code-block:: text

    over_hi  = target > HI
    under_lo = target < LO
    s        = min(max(target, last - SLEW), last + SLEW)
    d        = min(max(s, LO), HI)
    last    <- d

LO and HI are the axis limits and SLEW the slew bound, all from the active
set of the tick. last is the last word issued on the axis, which is 0 after
a hard reset and is kept by a soft reset. The clamp is applied last, so
every word lies within the limits of its own tick when LO ≤ HI. With LO >
HI every word is HI. Consecutive words differ by at most SLEW, except where
the last word lies outside the tick's limits (after a commit narrowed them)
and the clamp moves the new word to LO or HI. With
SLEW = 0 the word moves only when the clamp moves it.

A tick on which over_hi or under_lo is set on either axis is a limit hit
(STATUS.LIMIT, CNT_LIMIT). The flags of the last tick on which the law ran
are the anti-windup flags of the next law update. The TRACK entry load, a
soft reset and a hard reset clear them.

5 Modes
-------

The mode unit has the modes of the following table. Each tick runs in one
mode, after the transitions of that tick.

====== ================================= ====================================
Mode   Target of the drive stage         Leaves on
====== ================================= ====================================
IDLE   PARK                              Host request
OPEN   OPEN_X, OPEN_Y                    Host request
SCAN   Scan center plus spiral offset    ACQ_N good updates in a row: TRACK.
                                         End of the spiral: STATUS.SCAN_FAIL,
                                         then a new spiral (SCAN_RESTART = 1)
                                         or IDLE. Host request
TRACK  v, the law output                 LOS_N dark ticks in a row: HOLD.
                                         Host request
HOLD   The last word issued              ACQ_N good updates in a row: TRACK.
                                         HOLD_MAX ticks: SCAN (HOLD_TO_SCAN =
                                         1) or IDLE. Host request
====== ================================= ====================================

A good update is an update (not a timeout tick) that is not dark and has Σ
≥ ACQ_THR. The mode after a hard or soft reset is IDLE.

Host requests. A write of MODE requests a mode. The request takes effect at
the first tick whose cycle t is at or after the cycle in which the write is
accepted, so a request accepted in the cycle of a tick takes effect at that
tick. A later write before that tick replaces the request. On the tick that
takes a request, the requested mode is entered with its entry actions, even
if it is the current mode, and no automatic transition is evaluated.

Automatic transitions. Without a request, the tick evaluates the rules
below for the current mode. The counts of a mode start at zero on the tick
that enters it, and that tick is not counted.

- TRACK: a dark tick adds one to the loss count and any other tick sets it
  to zero. When the count reaches LOS_N, HOLD is entered with the hold
  marked as entered by loss of signal (STATUS.LOS, CNT_LOS).
- SCAN: a good update adds one to the acquisition count and any other tick
  sets it to zero. When the count reaches ACQ_N, TRACK is entered with the
  TRACK entry load. Otherwise, when the acquisition count is zero, the
  dwell count adds one, and when it reaches SCAN_DWELL the spiral moves to
  its next point and the dwell count returns to zero. The dwell count is
  therefore paused while an acquisition count is running.
- HOLD: the acquisition count works as in SCAN. When it reaches ACQ_N,
  TRACK is entered. If the hold was entered by loss of signal, the law's
  states, base and v are kept, and otherwise the TRACK entry load is done.
  Else the hold count adds one, and when HOLD_MAX is not zero and the count
  reaches it, SCAN or IDLE is entered as HOLD_TO_SCAN selects.

A count reaches a limit N when it becomes equal to or greater than N, so an
N of 0 acts as 1. The counts saturate at their largest value.

Entry actions. TRACK: the TRACK entry load, except when acquisition takes
a hold entered by loss of signal to TRACK as above, and STATUS.ACQ and
CNT_ACQ on every entry to TRACK. A host request of TRACK always does the
entry load. SCAN: the spiral starts at point 0 with the dwell count at zero.
HOLD by host request: the hold is marked as not entered by loss of signal.
Every entry clears the counts of the mode it enters.

Law updates. In TRACK, including the tick that enters it, the law runs when
the tick is not dark. On the tick that enters TRACK the entry load is done
first, so the law's first update starts from cleared states.

Scan spiral. The spiral's points are offsets (px, py) in units of
SCAN_STEP. Point 0 is (0, 0). From there the spiral runs legs of 1, 1, 2,
2, 3, 3 and so on points, turning right, up, left and down in that order,
so the first points are (0,0), (1,0), (1,1), (0,1), (-1,1), (-1,0), (-1,-1),
(0,-1), (1,-1) and (2,-1). With R = SCAN_RINGS the spiral has (2R + 1)^2
points, which cover the square of rings 0 to R. A move past the last point
ends the spiral: STATUS.SCAN_FAIL and CNT_SCAN_FAIL are set, and the
spiral starts again at point 0 with the dwell count at zero
(SCAN_RESTART = 1) or IDLE is entered on that tick. The target of a SCAN
tick is

.. code-block:: text

    target_x = sat16(SCAN_CX + px * SCAN_STEP)
    target_y = sat16(SCAN_CY + py * SCAN_STEP)

for the point current after the tick's dwell step, with SCAN_STEP of the
tick's active set. A commit that lowers SCAN_RINGS below the current ring
ends the spiral at its next move. Each point is thus the
target of SCAN_DWELL ticks when no acquisition count runs (one tick when
SCAN_DWELL is 0 or 1). SCAN_DWELL should cover the mirror's settling time
after a step of SCAN_STEP plus the one update during which the mirror
moves, so that the updates counted at a point see the mirror at rest. At
the 2 kHz resonance with damping 0.1 the mirror settles to 2% in about
3 ms, which is 120 updates at 40 kHz. The acquisition count is not limited
by the dwell: once it starts at a point, the spiral stays there until it
completes or breaks.

6 Parameters and Commit
-----------------------

Every loop parameter is written into a shadow set by the host. The shadow
set, the pending set and the active set have the same fields (the loop set
of the Fine-Pointing Controller Interface chapter), and all three hold the
reset values after a hard reset. The host reads back the shadow set.

A write of CTRL.COMMIT copies the whole shadow set into the pending set at
once and sets STATUS.COMMIT_PENDING, so the host can go on writing the
shadow set. The pending set then takes effect in two steps:

1. The front takes SPU and TICK_TO from the pending set at its next update
   boundary. An update boundary is the last cycle of an update (accepted or
   dropped as an overrun) or a timeout tick. A commit accepted in the
   cycle of a boundary is taken at the following boundary.
2. The engine makes the pending set its active set at the first tick
   accumulated under the new SPU and TICK_TO, before any unit uses a
   parameter of that tick. STATUS.COMMIT_PENDING is then cleared and
   STATUS.COMMIT_DONE is set.

Every tick is thus accumulated and processed under one parameter set. The
pending set is made active in cycle t + 1 of that tick, and
STATUS.COMMIT_PENDING reads 0 from cycle t + 2. A commit accepted while
COMMIT_PENDING is set, up to and including cycle t + 1, is refused: the
pending set is not changed, the write's response is OKAY and
STATUS.COMMIT_REFUSED is set. The host waits for COMMIT_DONE before the next commit. The new
TICK_TO counts from the boundary at which the front takes it, on the timer
that is already running.

Mode requests and OPEN_X, OPEN_Y act directly. The values used by a tick
are those present in the cycle t of the tick, so a write accepted in that
cycle is used.

7 Outputs
---------

Drive words. The words d leave on o_fsm_x and o_fsm_y with a one-cycle
o_fsm_valid at t + 60, and hold until the next tick. With DAC_OFFSET = 1
the most significant bit is inverted (offset binary), otherwise the word is
two's complement. The words are 0 after a hard reset.

Offload. Each axis has a 32-bit signed offload state o with 16 fraction
bits, 0 after a hard reset and kept by a soft reset. On every tick, with
the tick's word d and k = OFF_K (0 to 15):

.. code-block:: text

    diff = d * 2^16 - o
    o   <- o + ((diff + 2^(k-1)) >>> k)        (o + diff when k = 0)

The state has more fraction bits than the largest k, so it settles to
within half a drive LSB of a constant drive from either side, and the
offload word is round(o / 2^16), (o + 2^15) >>> 16. The word is presented
on o_off_x and o_off_y with a one-cycle o_off_valid at t + 62 on every
tick whose tick number n is a multiple of 2^OFF_DEC, and holds in between.

Tick numbers. Ticks are numbered from 0 after a hard reset, in a 32-bit
count that wraps. A soft reset keeps the count.

Telemetry. When TLM_EN is set, every tick whose number n is a multiple of
2^TLM_DEC writes one record of two 64-bit beats into the telemetry FIFO,
which holds 8 records (16 beats). A record is written whole in one cycle
and only if a record's space is free. Otherwise it is dropped and counted
(STATUS.TLM_DROP, CNT_TLM_DROP). The loop never waits for the stream. The
records leave on o_tlm_* in order, the second beat with o_tlm_tlast. The
beat layouts are given in the Fine-Pointing Controller Interface chapter.

The FIFO's timing is fixed, so that drops follow from the stream's
handshakes. A record is written in cycle t + 60 of its tick and can be
presented from cycle t + 61. Whenever no beat is presented, or the
presented beat is accepted, the next beat is presented in the following
cycle if one is held: beat 1 of the record whose beat 0 was accepted, or
else beat 0 of the oldest record. A record is held from its write until
the handshake of its second beat, and a record written in a cycle in which
8 records are held is dropped, counting a record whose second beat is
accepted in that same cycle as held.

Statistics. On every law update the squares e'_x^2 and e'_y^2 are added to
two sums. After 2^STAT_W law updates (STAT_W = 0 to 16, larger values act
as 16) the mean squares, sum >> STAT_W saturated to 32 bits, are latched
into STAT_MSX and STAT_MSY, STAT_SEQ adds one, and the sums and their count
restart. A soft reset and a change of the active set clear the sums and
the count.

8 Status, Counters and Interrupt
--------------------------------

The status bits of the following table are set by their events and cleared
by writing one. An event and a clear in one cycle leave the bit set.

============== ===========================================================
Bit            Set by
============== ===========================================================
ACQ            Every entry to TRACK
LOS            Entry to HOLD by loss of signal
SCAN_FAIL      End of the spiral
OVERRUN        An update dropped as an overrun
TLM_DROP       A telemetry record dropped
LIMIT          A limit hit
COMMIT_DONE    A pending set made active
COMMIT_REFUSED A commit written while a set is pending
============== ===========================================================

o_irq is the OR of the status bits enabled in IRQ_MASK, registered, so it
follows a status change by one cycle.

The counters are 32 bits and saturate at 2^32 - 1. They count ticks, dark
ticks, timeout ticks, overruns, dropped records, limit hits, entries to
TRACK, losses of signal and spiral ends. A write of CTRL.CNT_CLR sets every
counter to zero, and an event in the same cycle is lost.

9 Resets
--------

A hard reset (i_rst_n low) returns every register to its reset value. No
sample is taken, no port accepts a transfer and o_tlm_tvalid, o_fsm_valid,
o_off_valid and o_irq are low while it is asserted. A sample and an
AXI4-Lite access in the first cycle after it are taken.

A soft reset (CTRL.SRST) returns the loop to IDLE and keeps the
configuration, the counters, the status bits, the last drive words, the
offload states and the tick number. It starts in the cycle after the write
is accepted, and its last cycle is the first cycle in which the engine is
idle, which is t + 63 when a tick is in the engine. While
it lasts, no sample is taken and no tick occurs, and a tick already in the
engine completes with its drive words. In its last cycle the front (sums,
sample count, timer, the SPU and TICK_TO in use, which return to those of
the active set), the law's states, base and v, the mode unit (IDLE, counts,
spiral, the pending mode request unless a MODE write is accepted in that
cycle), the statistics sums and every
telemetry record not yet presented on the stream are cleared. A record
whose first beat is presented (o_tlm_tvalid high) or has left completes
with both beats, because a presented beat cannot be withdrawn. A pending set stays
pending and is taken again by the front at its next boundary.
STATUS.SRST_BUSY is set while the soft reset lasts.

Every status bit, counter, statistics register and LAST register has taken
the effects of a tick by cycle t + 63, so a read accepted when the engine
has been idle since then returns values that depend only on the ticks
before it. The AXI4-Lite port is
not reset by it. A sample in the first cycle after the soft reset is taken.

10 Engine Steps and Unit Interfaces
-----------------------------------

The engine follows a fixed sequence of steps, counted by cpd_fpc_mode from
the front's tick. Step 0 is cycle t + 1, in which the front presents the
tick with its four sums. The steps are given in the following table.

====== ============== ======================================================
Step   Cycle          Action
====== ============== ======================================================
0      t + 1          Tick presented. Pending set made active when the tick
                      is the first under it. Mode request, OPEN_X and OPEN_Y
                      latched
1      t + 2          Units read the active set of the tick from here on
≤ 20   ≤ t + 21       Centroid results valid and held until the next tick
21     t + 22         Mode transitions evaluated, drive target chosen
22     t + 23         Law started with the mode's plan
58     t + 59         Law gives the final drive words and flags
59     t + 60         o_fsm_valid, telemetry record written
61     t + 62         o_off_valid
====== ============== ======================================================

The engine is busy from step 0 to step 61. The law's own schedule is a
fixed sequence of multiply-accumulate steps with pipelined multipliers of at
least two register stages, and in a biquad cascade only b0·x' of a section
waits for the section before it.
