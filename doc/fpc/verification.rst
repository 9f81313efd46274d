.. ============================================================================
.. verification.rst : fine-pointing controller testbench, tests and targets
.. ============================================================================

Fine-Pointing Controller Verification
=====================================

The controller is verified at its top level, cpd_fpc_top, by a module-based
SystemVerilog testbench (cpd_fpc_tb) in Verilator. Every run writes a trace
of what was driven into the block and a log of what came out of it. The
bit-true model replays the trace and compares its own outputs with the log,
line by line and cycle by cycle. A test passes only when the simulation and
the replay both pass, so the expected values come from the model. The
testbench itself checks protocol rules, register values that the Interface
chapter gives directly, and the target figures.

1 Testbench
-----------

The testbench is made of the modules in the following table.

=================== ============================================================
Module              Function
=================== ============================================================
cpd_fpc_tb          Clock, reset, command runner, final register reads,
                    cycle watchdog, output assertions
cpd_fpc_qd_driver   QD samples at a programmable interval, from constant
                    values, a sample file or the plant
cpd_fpc_plant       Mirror, spot and detector of the closed loop
cpd_axil_master     AXI4-Lite master, shared with the decoder's testbench
cpd_axis_sink       AXI4-Stream sink with seeded random backpressure and
                    holds, shared with the decoder's testbench (tuser tied low)
cpd_fpc_trace       Run trace and observed output writer
cpd_fpc_measure     Log of drive words and telemetry records, target figures
cpd_fpc_cover       Cover points of the test plan
=================== ============================================================

A test is a case file in dv/tests/cases/fpc. The script
dv/fpc/tb/gen_stimulus.py expands it into a command file for the testbench,
sample files, and the noise and disturbance sequences of the plant. Its
steps write whole loop sets (the reset set or the reference controller, with
fields changed), commit, request modes, queue samples and place a command in
a given cycle, for example the last cycle of a given update. Some cases are
drawn by the script itself: the register map checks, the ratio sweep, and
the random and aligned cases.

Each simulator is built with ``--x-assign unique``, ``--x-initial unique``,
``--assert`` and the coverage counters. Every run goes through
``dv/bin/simrun``, which draws the initial-state seed from the make target
name, so a test always starts from the same random state. A run starts with
a hard reset of 8 cycles and ends when its commands are done or when the
watchdog (``+max_cycles``) fires, which fails the run.

2 Run Trace and Compare
-----------------------

The trace holds one line per event, in cycle order, with cycles counted from
0 at the first rising edge. Every line is taken from the block's pins at the
rising edge, so a line carries the cycle in which the block sees the value.
The lines are listed in the following table.

====== ===================================== ==================================
Line   Fields                                Written
====== ===================================== ==================================
R      cycle, length                         i_rst_n low for length cycles
T      cycle, level                          i_tlm_tready, at cycle 0 and at
                                             every change
S      cycle, a, b, c, d                     i_qd_valid high, in reset too
W      cycle, address, data, strobes         Write accepted (later handshake)
E      cycle                                 Last simulated cycle
F      cycle, x, y                           o_fsm_valid high
O      cycle, x, y                           o_off_valid high
B      cycle, data, last                     Telemetry beat handshake
I      cycle, level                          o_irq at every change
Q      address, data, response               Register read at the end
====== ===================================== ==================================

The R, T, S, W and E lines form the run trace, and the others the observed
file. Within one cycle the lines go out in the order of the table. The model
(``python3 -m cpd_fpc_model.replay``) reads both files and fails on any
mismatch or unparsed line.

The register reads at the end are made in two groups. The loop set
read-back, ID, VERSION, IRQ_MASK, OPEN_X and OPEN_Y change only on writes
and are read first. MODE, STATUS, the LAST registers, the nine counters and
the statistics change on ticks, so they are read together after the samples
have stopped, from 63 cycles after the last tick to the cycle before the
earliest next tick. That tick can come 128 cycles after the last one (the
floor of TICK_TO), unless the case gives a longer gap. The reads take about
two cycles each and fit in the window of 65 cycles. If they do not, the run
fails.

The testbench asserts the following rules of the ports:

- o_fsm_valid, o_off_valid, o_tlm_tvalid and o_irq are low while i_rst_n is
  low.
- o_fsm_valid and o_off_valid are one-cycle pulses, and o_off_valid follows
  o_fsm_valid by two cycles.
- o_fsm_x, o_fsm_y, o_off_x and o_off_y hold between pulses.
- A telemetry beat holds until it is accepted, and records alternate first
  and second beat (in the sink and the measurement module).
- The AXI4-Lite responses hold until accepted, and the readies are low in
  reset (in the master).

3 Plant
-------

The plant closes the loop in simulation. It is discretized per update, so
the testbench presents one update every 128 cycles while the loop behaves as
at 40 kHz. The numbers are those of the reference controller's plant.

Mirror. Each axis is the state-space model of the reference file, zero-order
hold over one update: x[n+1] = Ad x[n] + Bd w[n], where w[n] is the last
drive word issued before update n starts (the word of update n - 1), and the
deflection seen by update n is C x[n] in drive LSB. The arithmetic is
double-precision real.

Spot. The spot position is the deflection divided by 256 plus the
disturbance, in units of the spot's rms radius sigma. The quadrant shares
come from the normal distribution function, computed by Hart's rational
approximation. Its largest error against SciPy from -12 to +12 sigma is
2.2e-16, against a limit of 1e-7 (test-fpc-plant-phi). An optional detector
window of half-width W sigma removes the light outside the detector, so that
a spot far from the center gives little signal. It is used by the
acquisition cases and closed-reference (W = 1.2) and is off elsewhere.

Intensities. Each quadrant gets 100,000 counts times its share plus a
background of 200, plus a normal deviate times the square root of the mean
plus 20 squared (shot and electronic noise), rounded and clamped to 0 to
65,535. The reference loop set subtracts the background with DARK_A to
DARK_D.

Sequences. The noise deviates (four a sample) and the disturbance (tones, a
random walk and steps, per update) are generated by NumPy from seeds derived
from readable names, such as ``closed-track-walk``, and written to the run
folder. A sequence that ends before the run fails the run.

4 Tests
-------

Every test is a make target test-fpc-<case> and is part of make test. The
tests are listed in the following table with what each covers. The random
and aligned cases also run under other seeds outside make test, with make
fpc-random (seeds 4 to 23 of random-1, aligned-1 and aligned-d by default,
FPC_RAND_SEEDS).

===================== =========================================================
Case                  Covers
===================== =========================================================
regs-map              Reset values, field masks and floors of every register,
                      then a random shadow set for the final read-back
regs-strobes          Byte strobes on every read-write register and on the
                      action bits
regs-responses        SLVERR on unmapped addresses and on MODE codes above 4,
                      writes to read-only registers ignored
open-idle             IDLE drives PARK through the slew bound, and follows a
                      committed change of PARK
open-open             OPEN follows OPEN_X and OPEN_Y through the slew bound
open-scan             SCAN on a dark detector runs the spiral to its end and
                      restarts it
open-track            TRACK on a still spot: the integrator runs into the
                      limits
open-hold             HOLD by request, acquisition back to TRACK, loss of
                      signal and acquisition from a hold by loss of signal
open-dac-offset       Offset-binary drive words
open-offload          Offload steps up and down at OFF_K 0, 8 and 15 with
                      decimation
open-telemetry-dec    Telemetry every fourth tick under random backpressure
open-statistics       Mean squares over windows of 8 law updates
sigma-below-min       Σ one below SIG_MIN (dark) and at SIG_MIN in TRACK
sigma-at-min          Acquisition at Σ equal to SIG_MIN and ACQ_THR, none one
                      below ACQ_THR
light-one-quadrant    All light in one quadrant in turn (ratios of +1 and -1),
                      dark offsets above the empty quadrants
light-two-quadrants   All light in two adjacent quadrants in turn
full-scale-4096       Full-scale samples at D = 4,096, one sample a cycle
dark-above-sum        Dark offsets above the quadrant sums
commit-at-update      Commits accepted in the last cycle of an update and in
                      the cycles next to it
commit-mid-update     A commit that doubles D and the dark offsets in
                      mid-accumulation (F4)
commit-while-pending  Second commits while one is pending, up to and after
                      cycle t + 1 of the tick that takes the set
hold-from-open        HOLD requested from OPEN at +10,000, then the spot
                      arrives (F3)
hold-from-scan        HOLD requested from SCAN, then the spot arrives (F3)
mode-request-at-tick  Mode requests accepted in the cycle of a tick, the cycle
                      after, and replaced before their tick
srst-mid-update       Soft reset in mid-accumulation and with the engine busy
srst-half-record      Soft reset with records held and one record half sent
reset-mid-update      Hard reset in mid-accumulation and with the engine busy
reset-half-record     Hard reset with records held and one record half sent
overrun               Updates 40, 62 and 63 cycles apart
timeout-at-limit      TICK_TO at its floor of 128: updates in the timeout cycle
                      and one cycle after it, a sample in the timeout cycle at
                      D = 2
telemetry-hold        Telemetry backpressure held for 10,000 ticks
narrow-limits-idle    Limits narrowed from ±1,000 to ±500 by a commit with the
                      IDLE drive at 900, then crossed (LO above HI) (F1)
narrow-limits-open    The same in OPEN (F1)
narrow-limits-scan    The same in SCAN (F1)
narrow-limits-track   The same in TRACK (F1)
narrow-limits-hold    The same in HOLD (F1)
open-beyond-limits    OPEN drive registers beyond the limits (F1)
scan-beyond-limits    Spiral rings beyond the limits (F1)
los-samples-arriving  Loss of signal on dark updates with samples arriving,
                      acquisition from the hold (F6)
los-samples-stopped   Loss of signal on timeout ticks with samples stopped,
                      then HOLD_MAX to SCAN (F6)
scan-fail-restart     End of the spiral with SCAN_RESTART set
scan-fail-idle        End of the spiral with SCAN_RESTART clear
scan-dwell-below-acq  SCAN_DWELL of 1 below ACQ_N of 4: the dwell pauses
                      while the acquisition count runs and after it breaks
                      (F7)
hold-max-scan         HOLD_MAX to SCAN
hold-max-idle         HOLD_MAX to IDLE
reset-alone           Hard resets with no traffic, then reset values
reset-mid-traffic     Hard reset with samples, writes and telemetry in flight
reset-first-cycle     A write, a read and a sample in the first cycle after a
                      hard reset
srst-alone            Soft reset with the engine idle and no traffic
srst-mid-traffic      Soft reset with samples, writes and telemetry in flight
srst-first-cycle      A write and a sample in the first cycle after a
                      one-cycle soft reset
closed-track          Closed loop on the plant with the reference controller,
                      noise and a random walk
closed-reference      Acquisition from SCAN and tracking of a 100 Hz tone on
                      the plant
random-1 to random-3  Random loop sets (matrix, coefficients, shifts, flags,
                      limits with LO above HI, slew, scan, modes), samples,
                      gaps, overruns, host requests, commits, soft and hard
                      resets and backpressure
aligned-1, aligned-2  Random commits, mode requests, OPEN writes, soft and
                      hard resets and status clears placed from 2 cycles
                      before to 64 cycles after the last cycle of an update,
                      at D = 1, with timeouts between samples
aligned-d             The same at D of 2 or 4, with commits of another D
cov-timeout-sample    Samples in timeout cycles at D = 2 and TICK_TO of 128,
                      and a commit of D = 1 taken at such a boundary
cov-law-saturation    Matrix, section and law outputs saturated both ways
cov-scan-saturation   Spiral targets saturated both ways on both axes, a
                      spiral of ring 0 only, SCAN_RINGS of 63, then lowered
                      in mid-spiral
cov-mode-requests     Requests of every code (0 to 7, and one with the high
                      bits set) from every mode
cov-srst-modes        Soft reset in every mode
cov-out-extremes      OFF_K, OFF_DEC and TLM_DEC at 0 and 15, STAT_W of 0,
                      16, 17 and 31
cov-regs-strobes-all  All 16 byte strobe patterns on every read-write register
cov-timeout-max       TICK_TO at 2^24 - 1, one timeout tick after an update
                      (make fpc-long, outside make test)
plant-phi             The plant's normal distribution function against SciPy
===================== =========================================================

The rows F1 to F8 of the design review are covered as listed in the
following table.

===== =========================================================================
Row   Tests
===== =========================================================================
F1    narrow-limits-idle, -open, -scan, -track, -hold, open-beyond-limits,
      scan-beyond-limits
F2    fpc-limit-cycle
F3    hold-from-open, hold-from-scan
F4    commit-mid-update, commit-while-pending
F5    fpc-ratio, light-one-quadrant, light-two-quadrants
F6    los-samples-arriving, los-samples-stopped
F7    fpc-acquisition, scan-dwell-below-acq
F8    open-offload
===== =========================================================================

5 Coverage
----------

Line and branch coverage are counted by Verilator in every simulation of
make test, including the unit benches, and make coverage merges the data
files that make test leaves behind. It fails below 90% of the lines or of
the branches of any unit, on an exclusion without a reason, and on a cover
point of the test plan that no run hit. The figures of the controller's
unit (rtl/fpc) are given in the following table. They were measured by make
coverage after a run of the 81 controller targets of make test alone, so
the decoder's units show no data in that report.

======== ================= ================= ===================================
Figure   Before cov cases  With cov cases    Exclusions
======== ================= ================= ===================================
Lines    501/524 (95.6%)   501/508 (98.6%)   16 lines, two reasons
Branches 263/272 (96.7%)   265/272 (97.4%)   None
======== ================= ================= ===================================

The exclusions are listed in dv/coverage_exclusions.txt, each with its
reason. The reset image of the loop set is a constant function evaluated
during elaboration only. The timeout timer's hold at its ceiling cannot be
reached, because only a soft reset blocks a tick and it lasts at most 62
cycles after the tick that restarted the timer.

The 7 lines and 7 branches still counted as missed are reached, but
Verilator 5.052 loses the counter of an if or case arm whose body is a
return statement in a function. A module of a few lines reproduces this.
They are the saturating arms of the ratio, the law's data and drive
words and the spiral target, and the coefficient arms of the read-back.
Each is shown reached by its block count less the count of the next arm,
and cov-law-saturation and cov-scan-saturation give saturated words that
the model confirms. They are kept in the figures rather than excluded.

Saturation of the 32-bit counters and the wrap of the tick number need
2^32 events and were not run. TICK_TO at 2^24 - 1 (cov-timeout-max, make
fpc-long) gave its timeout tick in the specified cycle, but the run ends on
the watchdog in its final phase and is listed as a known failure.

The cover points of the following table are properties in cpd_fpc_cover on
the ports and the nets of cpd_fpc_top. Their hits are those of make
coverage for the same run, and every point was hit.

======================= ============================================ =======
Cover point             Event                                        Hits
======================= ============================================ =======
c_tick_update           Tick of an update                              46028
c_tick_timeout          Timeout tick                                   11185
c_tick_dark             Dark update                                     1629
c_ratio_plus_one        e_x of +32,767                                   104
c_ratio_minus_one       e_x of -32,768                                    82
c_overrun               Update dropped as an overrun                     453
c_overrun_busy          Overrun with the engine busy                     433
c_take_set              Tick that makes a pending set active             212
c_commit_at_tick        Commit accepted in the cycle of a tick            28
c_commit_pending_commit Commit accepted while a set is pending             3
c_request_at_tick       Mode request accepted in the cycle of a tick      37
c_sample_first_cycle    Sample in the first cycle after a hard reset       2
c_mode_idle             Tick in IDLE                                    2032
c_mode_open             Tick in OPEN                                     942
c_mode_scan             Tick in SCAN                                   10940
c_mode_track            Tick in TRACK                                  42546
c_mode_hold             Tick in HOLD                                     734
c_track_load            TRACK entry load                                 128
c_acquired              Entry to TRACK                                   151
c_acquired_from_hold    Entry to TRACK from HOLD                           7
c_loss                  Loss of signal                                    57
c_hold_by_loss          Cycle in a HOLD entered by loss of signal      76580
c_scan_fail             End of the spiral                                 62
c_hold_to_scan          HOLD to SCAN                                      13
c_hold_to_idle          HOLD to IDLE                                      24
c_over_hi_x             Target above HI on X                             858
c_under_lo_x            Target below LO on X                           10575
c_over_hi_y             Target above HI on Y                             443
c_under_lo_y            Target below LO on Y                             579
c_limit_open            Limit hit in OPEN                                285
c_limit_scan            Limit hit in SCAN                                274
c_limit_hold            Limit hit in HOLD                                 37
c_limit_idle            Limit hit in IDLE                                261
c_tlm_drop              Telemetry record dropped                       10033
c_tlm_stall             Cycle with a beat stalled                    1297627
c_tlm_stall_last        Cycle with a second beat stalled                2088
c_irq                   Rise of o_irq                                     22
c_srst_busy             Soft reset cycle with the engine busy            857
c_srst_half_record      Soft reset cycle with a second beat stalled       30
c_reset_busy            Hard reset with the engine busy                   47
c_reset_half_record     Hard reset with a second beat presented           38
======================= ============================================ =======

6 Targets
---------

Each target has a make target, which runs its cases (each compared with the
model as a test is) and then checks the result lines they wrote. A result
line gives the figure, the limit and pass or FAIL, and the make target fails
when a line says FAIL or no line was written. The closed-loop targets use
the reference controller of the reference file. Its sections are a PI with
its pole at z = 1, an integrator, a lead and a notch at the mirror's
resonance, in that order. The PI and the integrator are marked as
integrators, so both hold in the integrator deadband and against a limit.
The figures measured are given in the following table.

================ =========================================== ============================ =================
Target           Figure                                      Measured                     Make target
================ =========================================== ============================ =================
Update rate      An update every 128 cycles, every section   2,000 of 2,000 drive words   fpc-rate
                 in use, no overrun                          128 cycles apart, no overrun
Latency          At most 64 cycles from an update's last     60 cycles (2,000 updates)    fpc-latency
                 sample to its drive words
Ratio accuracy   Within 2 LSB for every Σ from the floor to  1.0 LSB at most (624         fpc-ratio
                 full scale                                  updates, Σ leading one at
                                                             positions 4 to 29)
Rejection 10 Hz  At least 40 dB                              65.9 dB                      fpc-rejection
Rejection 100 Hz At least 20 dB                              26.0 dB                      fpc-rejection
No limit cycle,  Drive constant from 500 updates after a     0 LSB peak to peak in all 5  fpc-limit-cycle
deadband         setpoint change                             segments
No limit cycle,  Drive within 1 LSB peak to peak             1 LSB                        fpc-limit-cycle
no deadband
Anti-windup      Error within 1% of the QD range within 200  97 updates, opposite limit   fpc-antiwindup
                 updates, opposite limit not reached         not reached
Acquisition      TRACK at the nearest spiral point plus      11 to 12 ticks after         fpc-acquisition
                 ACQ_N updates, error settled within 200     arrival, settled after 96
                                                             to 97 updates
================ =========================================== ============================ =================

The figures are measured as follows.

- Rate: the drive words of a closed-loop run of 2,000 updates, 128 cycles
  apart, are all present and 128 cycles apart, and CNT_OVERRUN reads 0.
- Latency: the cycle of each drive word less the cycle of the last sample
  of its update, at the driver.
- Ratio: the telemetry Σ must equal the sum of the samples sent, and e_x
  and e_y are compared with 32,768 X / Σ computed by the testbench,
  saturated to the Q1.15 range. Σ runs over 24 values at each leading-one
  position, including both ends, with D raised as needed, and the light
  falls in one quadrant, two quadrants or random shares.
- Rejection: a 10 Hz tone of 4 sigma on X and a 100 Hz tone of 1 sigma on
  Y. The attenuation is the ratio of the tone's amplitude to the residual
  spot position's amplitude at the tone frequency, both from a single-bin
  DFT over updates 600 to 8,599 (two periods of 10 Hz).
- Limit cycle: no noise and no disturbance, setpoints drawn at random,
  changed every 1,200 updates by a commit. The span of each axis's drive is
  taken from update 500 of each segment to its end. The deadband case uses
  INT_DB of half a drive LSB of spot motion (140, the reference file's
  INT_DB_HALF_LSB). The first segment has a zero setpoint.
- Anti-windup: limits of ±200 on X and a disturbance step of 2 sigma held
  for 10,100 updates. The error is the average of e_x over 16 updates, and
  1% of the QD range is taken as 327 LSB (1% of 32,768).
- Acquisition: the spot is placed by a constant disturbance at (-3.0, 1.6),
  (4.4, 4.5), (1.5, -1.4) and (-1.4, -3.1) sigma, with SCAN_DWELL of 130,
  130, 40 and 300, a detector window of 1.2 sigma and SLEW of 32. The
  arrival at the nearest point is counted from the SCAN entry as its spiral
  index times SCAN_DWELL. The last SCAN drive word must lie within half a
  scan step of that point, TRACK must come from ACQ_N - 1 to ACQ_N + 40
  ticks after arrival, and the error, averaged over 16 updates, must stay
  within 327 LSB from at most 200 updates after the entry.

7 Results
---------

All 60 tests pass, each with no mismatch against the model. The test
runner of make test measured 103 seconds of CPU time for 59 of them (before
aligned-d, which takes about 4 seconds), of which
telemetry-hold takes 26 seconds. The targets fpc-rate, fpc-latency,
fpc-ratio, fpc-rejection, fpc-limit-cycle and fpc-antiwindup run in make
test too and took 78 seconds more. fpc-acquisition takes about a minute and
runs only on its own.

Every target meets its figure, with the RTL bit-exact against the model in
every case. The deadband case of fpc-limit-cycle runs only at the
setpoints of its case file. Closed-loop runs of the model at other
setpoints, made outside the make targets while the reference controller
was designed, show that the loop can still hunt by 1 LSB at some of them.
Every drive step rings the mirror's resonance, which the notch cancels and
the loop therefore does not damp, and a ring that leaves the deadband
releases the integrators.

The following were not run, or not run in full:

- The tick timeout at its largest value (2^24 - 1 cycles) runs only in
  make fpc-long (test-fpc-cov-timeout-max), outside make test.
- Random cases beyond the seeds of make test, except the seeds 4 to 23 of
  make fpc-random, which were run once for each case and passed.
- The netlist test runs one case (closed-track) on the synthesized netlist
  (make netlist-test-fpc), not the whole test set.
