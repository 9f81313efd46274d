.. ============================================================================
.. timing.rst : slot assignment, NCO and tracking loop
.. ============================================================================

Slot Assignment and Tracking
============================

cpd_ingest assigns every detection event to a slot of the burst against the
NCO of cpd_track, counts the events of each slot and passes the data slots
on as beats of 8 counts. cpd_track owns the NCO, follows the burst from field
to field and corrects the NCO once per symbol with a decision-directed
early-late loop.

This chapter fixes every rule in integer arithmetic. A model that applies
them to the event stream reproduces every slot count, timing sum, beat and
loop state without modelling pipeline latency. The one place where the
pipeline shows is the discard of the old frame's last windows at a new
start (End of a frame).

Events and windows
------------------

Each cycle carries up to 8 events, one per front-end lane. A timestamp holds
the tick within the window in bits [6:0] (16 ticks a slot, 128 ticks a
window) and the window number in bits [19:7]. An event presented in the cycle
in which the time base reads T belongs to window T and is accepted when its
window number equals T mod 8192. An event with any other window number is
dropped and counted, and takes no further part in slot assignment.

The counts that cpd_ingest reports each cycle are listed below.

================= ===== ======================================================
Port              Width Content
================= ===== ======================================================
o_evt_count       4     Accepted events presented in the cycle
o_win_err_count   4     Events dropped for a wrong window number
================= ===== ======================================================

Events presented while the soft reset is set are neither counted nor
assigned.

NCO
---

Formats
^^^^^^^

The NCO holds a position Φ, which is the transmitter slot position at tick 0
of the current window, counted from the start of the current symbol. Φ is an
unsigned 32-bit number with 8 integer and 24 fraction bits, so 2^24 is one
slot. The step is the number of transmitter slots in one window, in the same
format, and equals 8·(1+ε) slots for a rate offset ε. The words that load
the NCO are given in the following table.

=============== ======================= =======================================
Word            Format                  Meaning
=============== ======================= =======================================
Rate R          unsigned, 8.24          Slots per window. Nominal 0x0800_0000,
                                        1 ppm is 134.2 LSB
Phase P         unsigned, 8.24          Φ at tick 0 of the start window, in a
                                        lead-in symbol of 20 slots
Start S         time base value, 32     Window in which Φ = P
=============== ======================= =======================================

R must lie within ±100 ppm of nominal (0x07FF_CB93 to 0x0800_346D). The
integer part of P must be below 20. A larger P is loaded as 0x13FF_FFFF.

Slot assignment
^^^^^^^^^^^^^^^

Within one window the NCO is treated as advancing one slot every 16 ticks.
An event is taken at the centre of its tick, so an event at tick τ of a
window with position Φ has the position

   p = Φ + τ·2^20 + 2^19

and belongs to slot j = p div 2^24 of the current symbol. When j is at least
the symbol length L, the event belongs to slot j − L of the next symbol.
Every symbol is at least 20 slots long, so p never reaches a second symbol.
The error of this approximation is below 0.001 slot at ±50 ppm, and no
correction is made for it.

The fraction f = p mod 2^24 gives the event's timing value, in units of 1/64
slot,

   d = 2·(f div 2^19) − 31

which is odd and runs from −31 (early in the slot) to +31 (late).

Update
^^^^^^

At the end of every window the NCO advances by the step of that window:

   Φ' = Φ + R + (I >>> 8) − c

where I is the loop's frequency term and c its phase correction, both held in
the NCO and loaded from the loop filter below. When Φ' is at least
L·2^24, L·2^24 is subtracted and the next symbol begins. A slot whose end
lies below Φ' (after the wrap, counted in the new symbol) is complete.

Over the legal range of R, I and c the step lies between 7.936 slots
(0x07EF_8B93) and 8.064 slots (0x0810_746D), so a window completes 7 to 9
slots. The last tick of a window lies 7.969 slots past Φ. A correction above
1/32 slot can shorten the step below that, and an event of the last tick
then lies in the slot after the first slot of the next window. It can never
lie further, and because the correction is applied in the first window of a
symbol, that slot is never in the next symbol. cpd_ingest carries the count
and timing sum of that slot into the next window, so every event is counted
in its own slot and slots complete in order.

Burst fields
------------

Field sequence
^^^^^^^^^^^^^^

A frame starts at the first slot of header symbol 0 and runs through the
fields listed below. Symbol lengths count data and guard slots.

========= ================ ============= ============ =========================
Field     Symbols          Length L      Data slots   Loop and signal checks
========= ================ ============= ============ =========================
Header    128              20            16           Yes
Pad       8                20            16           No
Payload   until stopped    1.25·M        M            Yes
========= ================ ============= ============ =========================

Slots M to L − 1 of each symbol are guard slots. With acquisition, symbols
of field Sync come ahead of the header (20 slots, 16 data slots, loop and
signal checks on).

Forced timing
^^^^^^^^^^^^^

With forced timing (i_ft_en set) the host programs R, P and S and pulses
i_ft_arm. The three words are captured at the pulse, and a later pulse
replaces a start that is still pending. The start fires in the window whose
time base equals S, even while a frame is running, and a start time in the
past fires after the time base wraps. Loss of signal and the end of a burst
leave a pending start in place. Clearing i_ft_en, and the soft reset, drop
it.

When the start fires, the NCO takes Φ = P for window S, the step R, I = 0
and no pending correction, and o_frame_start is asserted. The position P
lies in a lead-in symbol of 20 slots that produces no beats, and header
symbol 0 begins where the NCO reaches 20 slots in it. Its first slot begins
(20 − P)·16 ticks after tick 0 of window S at nominal rate. Slots of an
earlier frame that are still in cpd_ingest are discarded at the start (End
of a frame).

Acquisition preset
^^^^^^^^^^^^^^^^^^

An acquisition preset (i_acq_preset, ignored while i_ft_en is set) in the
cycle in which the time base reads T loads the NCO for window T with
Φ = i_acq_phase, the step i_acq_rate and I = 0, in a lead-in symbol of 20
slots. The symbols that follow belong to field Sync. An i_acq_frame pulse in
the cycle in which the time base reads T makes the first symbol that begins
in window T or later header symbol 0, and o_frame_start is asserted with
it.

Mode
^^^^

The payload length L = 1.25·M follows the mode given by cpd_cwbuf
(i_mode_valid with i_mode). The mode must arrive within 10 cycles after the
last header beat has left cpd_ingest, which the pad (20 cycles) allows. A
mode that arrives later, or none, ends the frame after the last pad symbol.
The payload then produces no beats and o_los is not asserted.

End of a frame
^^^^^^^^^^^^^^

A frame ends in one of the following ways.

* i_burst_stop from cpd_ctl. The NCO stops at once, and beats not yet
  emitted are discarded. A stop in the cycle after a forced start is
  ignored, because cpd_ctl decided it before it saw o_frame_start, for the
  frame that the start ended.
* Loss of signal (below).
* A missing mode (above).
* A new start. Forced timing loads the NCO at S, as above.

After the end, o_field is Field None and no beat is emitted until the next
start.

A new start that loads the NCO for window W (S for a forced start, T for a
preset) discards the slots of the old frame that complete in windows W − 4
to W − 1, because they are still inside cpd_ingest. The last beat of a
symbol waits for its guard slots, so a symbol of the old frame whose last
slot, guard slots included, completes in one of these windows never
reaches cpd_cwbuf, and the codeword it belongs to is incomplete and is
truncated. Only symbols whose last slot completes in window W − 5 or
earlier belong to the old frame. Forced bursts must therefore start at least
5 windows (40 slots) after the last slot of the burst before them, to avoid
losing its last codeword.

When a new start ends a frame, the last beat of that frame can still leave
cpd_ingest in the cycle after the start loads the NCO. That is the cycle in
which o_frame_start is asserted for a forced start, and the cycle after
i_acq_preset for a preset. Every later beat belongs to the new frame. The
first of them follows several cycles later, because the slots of the new
frame pass through the whole of cpd_ingest.

Counts and beats
----------------

The count of a slot is the number of events in it, saturated at 15. Its
timing sum is the sum of d over all its events, not saturated, and lies
between −496 and 496 because a slot spans at most two windows. The guard sum
of a symbol is the sum of its guard-slot counts.

The data slots of every symbol of fields Sync, Header, Pad and Payload are
sent as beats of 8 consecutive slots, M/8 beats a symbol, at most one beat a
cycle. The beat fields are listed in the following table.

=========== ===================================================================
Field       Content
=========== ===================================================================
valid       A beat is present
count[i]    Count of data slot 8·b + i, for beat b of the symbol
sym_first   Beat 0 of the symbol
sym_last    Beat M/8 − 1 of the symbol
field       Field of the symbol
guard_sum   Guard sum of the symbol on the sym_last beat, zero otherwise
=========== ===================================================================

The last beat of a symbol waits until its guard slots are complete. The data
slots enter a buffer of 32 counts that repacks them into beats. At most 9
slots complete in a window, but at most M of every 1.25·M slots are data
slots, so the beat rate averages 0.8 a cycle and the buffer never fills.

Tracking loop
-------------

Error
^^^^^

For every symbol of fields Sync, Header and Payload, the pulse slot p is the
data slot with the highest saturated count, the lowest slot on a tie. With
S(j) the timing sum and C(j) the saturated count of data slot j, the pulse
sum of the symbol is s = S(p) and its error is

   e = S(p) + 128·(C(p + 1) − C(p − 1))

When p is the first or the last data slot of the symbol, e = S(p) in fields
Header and Payload and e = 4·S(p) in field Sync. s and e are both zero when
another data slot has the same count as p, which includes a symbol with no
event in its data slots. e lies between −2,416 and 2,416. Pad symbols update
nothing.

A pulse that fills its slot moves events into a neighbouring slot in
proportion to its offset. The count term weighs each of them as an offset
of 2 slots and carries most of the gain. The timing sums of the neighbours
are left out because they add the noise of every background event in them
for little gain. At ns = 2 and nb = 0.05 the mean slope of e is about 155
per slot and its standard deviation about 42, which is close to the best
ratio that any weight of the counts gives. At the first and the last data
slot one neighbour is a guard slot, which the loop does not see. The pulse
sum alone has about a fifth of the gain there and a similar share of the
variance, so it is taken unscaled. The preamble places every pulse in
slot 0, so in field Sync the pulse sum is scaled by 4 to give the loop
about its full gain.

A tie carries no information on which slot holds the pulse. Taking the
lower slot's timing sum biases the error of a pulse split across two
slots, and at ns = 2 that bias can balance the restoring error about a
third of a slot off, where the loop rests for hundreds of symbols.

Loop filter
^^^^^^^^^^^

Each error updates the loop as follows, in two's complement arithmetic with
>>> the arithmetic right shift.

   c = clamp((e·2^16) >>> kp, −2^20, 2^20)

   I = clamp(I − ((e·2^14) >>> ki), −2^22, 2^22)

The factors 2^16 and 2^14 scale the slope of e to the loop gains that the
gain schedule below was set for. c is a one-time phase correction in NCO
units and is limited to 1/16 slot.
I is the frequency term in 1/256 of an NCO unit, and I >>> 8 is added to
the step of every window. The 8 extra bits keep a large shift from rounding
every update down, which would bias the phase. I is limited to ±2^14 NCO
units, about ±122 ppm, twice the largest rate error of an acquisition
preset. Both are zero after a start.

The correction and the new frequency term of symbol n take effect at the
update at the end of the first window whose position Φ lies in symbol n + 4.
That update subtracts c, and it and every later update add the new I. The
delay of 4 symbols covers the pipeline at the shortest symbol.

Gain schedule
^^^^^^^^^^^^^

The shifts kp and ki of each update follow a schedule that starts wide and
narrows as the loop gathers symbols, close to the gains of a least-squares
fit of phase and rate (a phase gain of about 4/n and a rate gain of about
6/n² after n symbols). The schedule ends at the programmed shifts KP and KI.

A count n of locked symbols is kept. It is set to 0 at a start, and after
each update it is incremented (saturating at 65,535) when the error average
A below is at most i_lock_thr. The schedule has a stage, which is Forced
after a forced start and Preset after an acquisition preset. Two symbols
set n to 0 and change the stage before their own update:

* Header symbol 0 after an acquisition preset sets the stage to Forced, so
  that the header and the payload follow the schedule of a forced start.
* The first Payload symbol of a mode with M above 16 sets the stage to
  Payload, because the rate error then moves the phase M/16 times as far
  per symbol.

For a symbol with length shift s (s = log2(M/16) for a Payload symbol, 0
otherwise), with g the index of the highest set bit of n (0 for n ≤ 1) and
the stage constants below,

   k = g − offset

   kp = min(KP, max(kp_wide, k))

   ki = min(KI + s, max(ki_wide, 2·k − 7 + s))

where n is the count after the previous update. The stage constants are
listed in the following table.

========= ====== ======= =======
Stage     offset kp_wide ki_wide
========= ====== ======= =======
Forced    2      5       5
Preset    2      6       5
Payload   2      5       6
========= ====== ======= =======

The frequency term acts on every window, so a long symbol takes a larger
rate step from the same error. The term s in ki makes up for this, and with
ki = 2·kp − 7 + s the damping factor is about 0.7 at every M. The wide
shifts of the Preset stage allow for a preset rate error of up to 62 ppm.
The Forced stage takes the same integral shift, because a weaker integral
term leaves a programmed rate error of a few ppm in the loop while the
schedule narrows, and the phase then carries it as an offset for thousands
of symbols. With the defaults the loop reaches KP = 9 after 2,048 locked
symbols.

The Sync symbols do not count towards the narrower shifts. Their error
rests on the pulse sum alone, scaled by 4, so for the same slope it has
about five times the variance of a Header or Payload error, and at the
widest shifts the loop leaves the Sync field with larger phase and rate
offsets. A count that included the Sync symbols would narrow the shifts
180 to 350 symbols into the header, before those offsets are removed, and
the narrower shifts then take thousands of symbols to remove them. The
restart gives the header and the payload the shifts of the Forced stage,
with the integral shift at 5 for the first 512 locked symbols.

Gains and thresholds
^^^^^^^^^^^^^^^^^^^^

The loop settings are listed with their defaults below.

============= ===== ======== ================================================
Port          Width Default  Meaning
============= ===== ======== ================================================
i_loop_kp     4     9        Proportional shift KP at the end of the schedule
i_loop_ki     4     11       Integral shift KI at the end of the schedule
i_lock_thr    16    0x0200   Lock threshold on the error average A
i_los_level   4     2        A symbol is dark when its pulse count is below
i_los_syms    8     24       Dark symbols in a row for loss of signal, 0 off
============= ===== ======== ================================================

Lock
^^^^

The error average A is a 13-bit value, set to 8191 at a start and updated
with the pulse sum of every symbol that updates the loop as

   A = A + \|s\| − (A >> 4)

so that A settles at 16 times the mean of \|s\|. o_lock is asserted while a
frame is running and A ≤ i_lock_thr.

Loss of signal
--------------

A symbol of fields Sync, Header or Payload is dark when the count of its
pulse slot is below i_los_level. A symbol that is not dark clears the run of
dark symbols, and pad symbols leave it unchanged. When the run reaches
i_los_syms, at symbol n, the frame ends at the start of symbol n + 4. Beats
of symbols up to n + 3 are emitted, and o_los is asserted in the cycle after
the last one has left cpd_ingest.

Loss of signal needs a gap of at least i_los_syms·1.25·M slots after the
last received symbol, so that the dark run ends before the next burst's
photons arrive. With the default of 24 symbols this is 480 slots at M=16. A shorter gap, such as the 256 slots between bursts in the
sustained test, is handled by the next burst's start instead: the armed
forced start time, or the new preamble found by cpd_acq.

Tracking accuracy
-----------------

The tracking run (make track-acceptance) drives cpd_ingest, cpd_track and
cpd_acq with bursts at ns = 2 and nb = 0.05 and a drift of 1 ppm/s. The
slot-phase error is Φ at the first window of every symbol against the sent
slot clock, taken modulo one slot, and a symbol whose Φ does not fall on the
sent symbol grid counts as a slip. The loop runs with the default shifts and
its gain schedule. The host writes the same shifts again once o_lock is set,
1,500 symbols after the frame start, except in the cases without a gain
write.

Each run also checks the loop against this chapter. From the data slots
that cpd_ingest passes to cpd_track, the equations of the loop give the NCO
position of every window of the frame, and from the events they give the
count and timing sum of every slot. A run with any difference fails.

The RMS error is taken over every symbol of the burst from the first symbol
with o_lock set in its first window to the last symbol of the burst. The
window stays open when o_lock falls and is set again. After an acquisition
preset o_lock is first set in the Sync field, so the window holds the Sync
symbols that follow. In the runs of make track-acceptance this was 96 to
270 symbols ahead of header symbol 0, and after a forced start 52 to 69
symbols into the header. A run in which o_lock is never set during the
burst fails. The target is an RMS error of at most 0.03 slot, with no slip,
at every seed of every case at 1 ppm/s. Each case runs 20 seeds, and the
short bursts through acquisition run 100. The short cases are the forced
bursts of make test (4,000 symbols at M=16, 3,000 at M=128) and bursts of
the same lengths through acquisition. make test runs seed 1 of the short
forced cases and of the short burst through acquisition at M=16.

The results of make track-acceptance at 1 ppm/s are given in the following
table, with the mean RMS error over the seeds of each case and its worst
seed. No run slipped.

============= ==== ================= ===== ====== ====== ==== ======
Case          M    Timing            Seeds Mean   Worst  Seed Misses
============= ==== ================= ===== ====== ====== ==== ======
Forced        16   +30 ppm, 8 ppm    20    0.0120 0.0146 3    0
Forced        128  −40 ppm, −8 ppm   20    0.0190 0.0348 7    2
Acquisition   16   +45 ppm           20    0.0152 0.0209 14   0
Acquisition   128  −45 ppm           20    0.0230 0.0401 17   3
No gain write 16   +30 ppm, 8 ppm    20    0.0121 0.0168 19   0
No gain write 128  −40 ppm, −8 ppm   20    0.0176 0.0232 8    0
Short forced  16   +30 ppm, 8 ppm    20    0.0164 0.0243 5    0
Short forced  128  −40 ppm, −8 ppm   20    0.0191 0.0257 2    0
Short acq.    16   −45 ppm           100   0.0191 0.0379 18   3
Short acq.    128  +45 ppm           100   0.0236 0.0576 19   13
============= ==== ================= ===== ====== ====== ==== ======

The second figure of a forced case is the error of the programmed rate.
Misses counts the seeds above 0.03 slot.

The stress cases run at thousands of times the drift of the target, to
show that the loop follows, and are not judged against it. They must not
slip and must pass the loop check. Their figures are given in the following
table.

====== ==== ================= =========== ===== ====== ====== ==== ==========
Case   M    Timing            Drift       Seeds Mean   Worst  Seed Above 0.03
====== ==== ================= =========== ===== ====== ====== ==== ==========
Stress 16   −20 ppm, forced   10⁴ ppm/s   20    0.0125 0.0192 10   0
Stress 128  +20 ppm, acq.     2·10³ ppm/s 20    0.0222 0.0345 6    1
====== ==== ================= =========== ===== ====== ====== ==== ==========

At the default shifts the integral gain at M=128 leaves a lag of about
0.027 slot at 2·10³ ppm/s, estimated from the drift and the slope of e.

Every run passes the loop check above.

Limitations
^^^^^^^^^^^

The target is missed in 21 of the 360 runs at 1 ppm/s, in four cases:
13 seeds of the short burst through acquisition at M=128, 3 of the short
burst through acquisition at M=16, 3 of the long burst through acquisition
at M=128 and 2 of the forced burst at M=128. The worst is seed 19 of the
short burst through acquisition at M=128, at 0.0576 slot.

The error of these runs lies in the early symbols of the window, while the
gain schedule narrows. From the start of the window to the gain write,
1,500 symbols after the frame start, they give 0.039 to 0.073 slot, and
from the gain write to the end of the burst at most 0.035 slot. Through acquisition the symbols ahead of the
payload alone give up to 0.12 slot, and at M=128 the first 500 Payload
symbols give up to 0.11 slot. A short burst weights these symbols more
heavily, so the short burst through acquisition at M=128 misses most often.

After acquisition the frequency term can still be about 9 ppm off the rate
when an M=128 payload begins. No run slipped, but the margin against a slip
in that case is known only from these 100 seeds.

Unit signals
------------

cpd_track describes every window to cpd_ingest before the window's events
are assigned, and cpd_ingest returns the completed data slots to the loop.
These signals are internal to the block and are listed below.

================= ======================= =====================================
Signal            Direction               Content
================= ======================= =====================================
o_nco             cpd_track to cpd_ingest Window descriptor with the running,
                                          flush and end flags, Φ, L, M, beat
                                          enable and field, and the M, beat
                                          enable and field of the symbol that
                                          starts in the window
o_nco_done        cpd_track to cpd_ingest Slots completed by the previous
                                          window, 7 to 9, zero when stopped
o_slot_valid      cpd_ingest to cpd_track Completed data slot, up to 9 a cycle
o_slot_count      cpd_ingest to cpd_track Count of the slot
o_slot_tsum       cpd_ingest to cpd_track Timing sum of the slot
o_slot_last       cpd_ingest to cpd_track Last data slot of its symbol
o_slot_field      cpd_ingest to cpd_track Field of the slot's symbol
o_frame_end       cpd_ingest to cpd_track Last beat of an ended frame has left
================= ======================= =====================================

cpd_ingest takes the window number as i_win_num, the low 13 bits of the time
base. A load of the NCO sets the flush flag of the first window, which
empties every cpd_ingest stage behind the lane stage.

Resets
------

i_rst_n and the soft reset return cpd_ingest and cpd_track to the idle
state. The NCO is stopped, the loop state, pending start and buffers are
cleared, and no beat is emitted until the next start. The time base belongs
to cpd_ctl and is not reset by the soft reset, so a start armed after the
soft reset fires at its programmed time.
