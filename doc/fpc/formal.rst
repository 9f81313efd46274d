.. ============================================================================
.. formal.rst : controller formal proofs and mutants
.. ============================================================================

Fine-Pointing Controller Proofs and Mutants
===========================================

The controller's drive stage, telemetry stream, mode state machine and host
port are proved with SymbiYosys on the harnesses ``dv/formal/cpd_fpc_*_formal.sv``.
Each harness instantiates the RTL of one or two units, leaves their inputs
free within the contract of the unit that drives them, and checks its
properties as clocked assertions of one expression. The same rules are
written as concurrent assertions at the end of the RTL modules, so Verilator
checks them in every unit and top-level test. ``make formal`` runs the
controller's proofs with the decoder's, prints engine, mode, depth, result
and run time of each, and fails when any of them is not a pass.

The harnesses read the RTL with SYNTHESIS defined, so its assertions are
left out, and each harness restates the RTL's properties on the unit's own
signals. Six harness checks have no concurrent twin in the RTL: a_mode_request,
a_record_pair, the converse of a_drop_full, and a_read_bus, a_write_bus and
a_write_taken on the shared slave, whose module the controller does not
change.

The assumptions of the harnesses are the contracts of the neighbouring
units, and each is checked in simulation by an RTL assertion: a tick only
while the engine is idle (a_tick_idle, cpd_fpc_mode), a soft reset cleared
only while it is idle (a_srst_clear_idle, cpd_fpc_regs, and
a_no_clear_while_running, cpd_fpc_law), a plan only while the law is idle
with plan and active set held (a_no_plan_while_running, a_plan_held,
a_cfg_held, cpd_fpc_law), and drive words spaced and kept apart from the
FIFO flush (a_drive_spacing, cpd_fpc_out, and a_flush_alone,
cpd_fpc_tlm_fifo). Legal mode codes come from the register unit, which
answers any other code with SLVERR, and the AXI4-Lite master rules from the
testbench's master.

1 Proofs
--------

The proofs are listed in the following table. Every proof is an induction
(mode prove), so its result holds in every reachable state, and its depth is
the induction length k. The run times were taken in one run of ``make
formal``, one proof at a time on a shared 8-core machine, and include the
model build. The whole target, with the decoder's proofs, took about 4
minutes.

============== ============================= ======= ====== ===== ======== ========
Proof          Units                         Engine  Mode   Depth Result   Run time
============== ============================= ======= ====== ===== ======== ========
fpc-drive      cpd_fpc_law, cpd_fpc_drive    yices   prove  3     PASS     7 s
fpc-tlm        cpd_fpc_out, cpd_fpc_tlm_fifo yices   prove  4     PASS     2 s
fpc-mode       cpd_fpc_mode, cpd_fpc_spiral  yices   prove  3     PASS     2 s
fpc-axil       cpd_ctl_axil, cpd_fpc_regs    yices   prove  3     PASS     7 s
============== ============================= ======= ====== ===== ======== ========

A proof whose assumptions exclude the cases it is meant to check would pass
for nothing, so each harness also carries cover statements, and a cover run
of the same harness (fpc-drive-cover and so on, mode cover) must reach every
one of them. The cover runs are listed in the following table.

=============== ====== ===================================================== ========
Cover run       Depth  Cases reached                                         Run time
=============== ====== ===================================================== ========
fpc-drive-cover 45     A word slewed by exactly SLEW inside the limits, a    38 s
                       clamp onto a limit from a last word outside them,
                       a tick with LO > HI
fpc-tlm-cover   40     A soft reset after a first beat has left with the     4 s
                       second stalled, a soft reset with a first beat
                       stalled and more records held, a dropped record
fpc-mode-cover  90     A host request of TRACK from IDLE, SCAN to TRACK,     75 s
                       TRACK to HOLD and HOLD to SCAN on their own rules,
                       a soft reset in TRACK
fpc-axil-cover  8      A read presented while a response is held, a write    6 s
                       whose data follow its address, an error response
                       held while a new write waits
=============== ====== ===================================================== ========

The drive cover run takes its targets from the plan (TARGET_GIVEN), because
a search through the law's arithmetic across a whole tick does not finish
within the time limit. The proof itself keeps the law whole.

The following is not proved: the law's and the centroid's arithmetic, the
front, and the contents of the telemetry records, of which the proof
follows the slots only. The bit-true comparison with the model covers them
in simulation.

2 Drive Stage
-------------

The harness holds cpd_fpc_law with both drive stages. Plans, centroids,
loop sets and soft resets are free, with LO > HI allowed. A plan comes only
while the law is idle, and the plan and the active set hold while the law
runs, as the engine's schedule gives them. The harness keeps the limits
and slew bound of each tick from its plan, and the last word issued on each
axis (0 after a hard reset). The properties of the following table are
proved on both axes at every o_drive_valid.

================ ============================================================ ================
Property         Statement                                                    RTL assertion
================ ============================================================ ================
a_word_in_limits The word lies within LO and HI of its own tick, or is HI     a_word_in_limits
                 when LO > HI                                                 (cpd_fpc_drive)
a_slew_rule      The word differs from the last word by at most SLEW of its   a_slew_rule
                 tick, unless the last word lies outside the tick's limits    (cpd_fpc_drive)
                 and the word is on LO or HI
================ ============================================================ ================

Induction closes at k = 3 with helper invariants that tie the law's step
counter to the plan, keep the stage's registered limits, slew bound and
last word equal to those of the harness, and bound the slewed value to
within SLEW of the last word.

3 Telemetry Records and FIFO
----------------------------

The harness holds cpd_fpc_out with its FIFO and the flop RAM. Drive words
come at least 3 cycles apart, and the soft reset clear is free except in
the cycle of a drive word and the cycle after it, in which the engine is
always busy. The stream's tready is free. The harness counts the records
held from the writes offered, the drops and the second beats taken, and
keeps the parity of the beats that have left. The properties of the
following table are proved.

=================== ========================================================= ===================
Property            Statement                                                 RTL assertion
=================== ========================================================= ===================
a_whole_records     Every second beat to leave carries tlast and every other  a_whole_records
                    beat does not                                             (cpd_fpc_tlm_fifo)
a_tlast_open        Once a first beat has left, the second beat is            a_tlast_open
                    presented at once, through a soft reset as well
a_record_pair       That second beat comes from the slot of the first
a_stream_hold       A beat held back by the sink stays presented unchanged    a_stream_hold
a_fifo_bound        At most 8 records are held                                a_fifo_bound
a_fifo_no_underflow No beat leaves while no record is held                    a_fifo_no_underflow
a_drop_when_full    A record is dropped exactly when it is written while 8    a_drop_full
                    records are held
a_presented_held    A beat is presented exactly while a record is held
=================== ========================================================= ===================

a_drop_full in the RTL states one direction of a_drop_when_full. The
helper invariants tie the FIFO's count, beat flag and slot pointers to the
harness.

4 Mode Transitions
------------------

The harness holds cpd_fpc_mode with its spiral. Loop sets, centroids,
open-loop words and requests are free in every cycle, with two
restrictions that the front and the register unit guarantee. A tick comes
only while the engine is idle, and the soft reset clear only while it is
idle. A requested code is a legal mode. The properties of the following
table are proved.

================ ============================================================ ===============
Property         Statement                                                    RTL assertion
================ ============================================================ ===============
a_mode_code      The mode is one of the five modes                            a_mode_code
a_mode_when      The mode changes only at a tick's decision step, a soft      a_mode_when
                 reset or a hard reset
a_mode_reset     A soft reset leaves the mode in IDLE                         a_mode_reset
a_mode_request   A tick that takes a host request enters the requested mode
a_mode_rule      Without a request, the mode moves only from TRACK to HOLD,   a_mode_rule
                 from SCAN to TRACK or IDLE, and from HOLD to TRACK, SCAN or
                 IDLE
a_hold_los_mode  The hold entered by loss of signal is marked only in HOLD    a_hold_los_mode
a_plan_step      The plan is valid exactly at step 22                         a_plan_step
a_plan_mode      The plan carries the mode it was decided in                  a_plan_mode
a_plan_law       The law runs or loads only in TRACK                          a_plan_law
a_acq_entry,     Acquisition, loss of signal and spiral ends are reported     a_acq_entry,
a_los_entry,     with their plan, in TRACK and in HOLD by loss of signal      a_los_entry,
a_scan_fail_plan                                                              a_plan_events
================ ============================================================ ===============

The helper invariants tie the step counter and the latched request to the
harness's own copies.

5 Host Port
-----------

The harness holds cpd_ctl_axil with cpd_fpc_regs, and every other input of
the register unit is free. The master keeps each valid and its payload
until the handshake, drives no valid in reset, and takes responses at will,
so backpressure on both response channels is free. The properties of the
following table are proved. Together they bound every request: a read is
taken in the first cycle in which no read response is held and answered in
the next cycle, and a write is taken, written and answered likewise once
its address and data are both presented.

================ ============================================================ ===================
Property         Statement                                                    RTL assertion
================ ============================================================ ===================
a_read_bus       A read goes to the registers exactly in its handshake cycle
a_read_answer    Exactly one response follows each read, from the next cycle  a_read_answer
a_read_wait      arready is low only while a read response is held            a_ar_wait
a_write_bus      A write goes to the registers exactly once, in the cycle in
                 which both of its halves are in
a_write_taken    At most one address and one data beat wait for their other
                 half, never both
a_write_answer   Exactly one response follows each write, from the next       a_write_answer
                 cycle
a_aw_wait,       awready and wready are low only while a write response is    a_aw_wait,
a_w_wait         held or while their own half waits for the other             a_w_wait
a_b_hold,        A response held back by the master stays valid and           a_b_hold,
a_r_hold         unchanged                                                    a_r_hold
a_quiet_in_reset No ready and no response in reset                            a_no_ready_in_reset
================ ============================================================ ===================

6 Mutants
---------

The controller's share of the mutant table is 16 rows, drawn once by
dv/mutants/draw.py from the files of the controller's file list (packages
left out) with the seed cpd-mutants-fpc-1, 8 of them on control lines. Every
row is a deliberate test bug, applied by dv/mutants/run.py to a copy of the
tree and never to the product. A row runs the unit bench that compiles its
file first (test-fpc-cent, test-fpc-law, test-fpc-mode or test-fpc-regs) and
then every top-level scenario, and it is killed when one of them fails.
Lint targets, the model and header checks and the known failures are not
listed in the rows. The rows and their results are given in the following
table.

==== ===================== ===== ==================== ========================
Row  File                  Line  Fault                Result
==== ===================== ===== ==================== ========================
35   cpd_fpc_law.sv        161   stuck enable         Killed by test-fpc-law
36   cpd_fpc_law.sv        414   == to !=             Killed by test-fpc-law
37   cpd_fpc_tlm_fifo.sv   66    + to -               Killed by test-fpc-mode
38   cpd_fpc_front.sv      111   + to -               Killed by
                                                      test-fpc-full-scale-4096
39   cpd_fpc_cent.sv       126   inverted condition   Killed by test-fpc-cent
40   cpd_fpc_front.sv      73    dropped term         Killed by
                                                      test-fpc-reset-mid-update
41   cpd_fpc_cent.sv       271   stuck enable         Killed by test-fpc-cent
42   cpd_fpc_regs.sv       371   inverted condition   Killed by test-fpc-regs
43   cpd_fpc_out.sv        78    constant off by one  Killed by test-fpc-mode
44   cpd_fpc_regs.sv       466   inverted condition   Killed by
                                                      test-fpc-regs-map
45   cpd_fpc_mode.sv       199   inverted condition   Killed by test-fpc-mode
46   cpd_fpc_spiral.sv     166   + to -               Killed by test-fpc-mode
47   cpd_fpc_drive.sv      88    < to <=              Proved equivalent
48   cpd_fpc_stats.sv      97    + to -               Killed by test-fpc-regs
49   cpd_fpc_out.sv        144   + to -               Killed by test-fpc-mode
50   cpd_fpc_law.sv        296   == to !=             Killed by test-fpc-law
==== ===================== ===== ==================== ========================

Row 47 survives every test because it cannot change the design. It turns
the comparison of the slew stage's lower bound from < to <=, and where the
target equals the bound, both forms give that same value.
``make fpc-equiv-47`` applies the row to a copy of the RTL, and eqy proves
that the module in the copy is equivalent to the product's, every partition
by SAT. run.py runs that proof in place of the row's tests
(dv/mutants/equivalent.txt). No controller row is waived, and the
controller's rows run in CI (dv/mutants/ci_units.txt). The 16 rows took
370 seconds in one run of ``make mutants MUTANT_UNITS=fpc`` on two cores.
