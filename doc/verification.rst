.. ============================================================================
.. verification.rst : simulation, coverage and continuous integration
.. ============================================================================

Verification
============

The block is verified in Verilator against the bit-true Python model. Unit
testbenches check one unit at a time, and the top-level testbench
(cpd_tb_top) plays Poisson photon streams into cpd_top and compares every
output record with the model. Every simulator is built with random initial
state and coverage counters, so that the same runs give the test results
and the coverage figures.

Simulation builds
-----------------

The flags common to every simulator are set once in the Makefile and used by
every make fragment. They are listed in the following table.

=================================== ==========================================
Flag                                Effect
=================================== ==========================================
``--x-assign unique``               Every X assignment takes a random value
``--x-initial unique``              Every flop and RAM word starts random
``--coverage-line``                 Line and branch counters
``--coverage-user``                 Counters of every cover property
``-j 3`` (``SIM_JOBS``)             Compile jobs of one simulator build
=================================== ==========================================

The unit testbenches carry line and branch counters on every module. The
top-level simulators carry them only on the units that have one instance
(rtl/top, rtl/dec, rtl/ctl, rtl/cwbuf and rtl/chest), as the control file
``dv/tb/cpd_tb_top_lines.vlt`` sets. Counters on every instance of the 16
engines of each SISO and the 96 LLR lane RAMs gave a coverage set-up
function of 10 MB of C++ and a build of over an hour of CPU time, so the
engines, the RAM wrappers and the front units are measured in their own
testbenches.

Every run goes through ``dv/bin/simrun``. It draws a fixed seed from the test
target name (the CRC of the name), prints it as ``simrun: <test> seed <n>``,
and adds ``+verilator+seed+<n>``, ``+verilator+rand+reset+2`` and a coverage
data file of its own under ``build/coverage/data``. Runs of one test get the
same seed. ``SIM_SEED`` overrides the seed to repeat a run from another
initial state.

The scenario test-top-init-seeds runs the case m16-forced twice, from the
initial-state seeds 11 and 23, logs every accepted output beat, and requires
both logs to match beat for beat. An output that depends on the power-up
contents of a flop or RAM shows up there as a difference.

The target test-dec-seeds runs the sequencer and decision-buffer bench of
test-dec again from the seeds 11, 777 and 4242, and each run must pass. The
random initial state covers testbench variables as well: a signal that one
process waits on and another drives is given its starting value where it is
declared, because an assignment in an initial block may run after the
waiting process has already read the random value. tb_dec once left its
reset undeclared that way. From a seed that powered the reset up at 1, its
descriptor source passed ``wait (i_rst_n)`` at time 0, before the case list
was read, and sent no descriptor.

A synchronous reset defines the flops only from the first clock edge on.
The top-level and count-buffer testbenches therefore instantiate
cpd_assert_holdoff (``dv/tb/cpd_assert_holdoff.sv``), which holds every
assertion off until that first edge has passed. Every later cycle is
checked.

RAM macro models
----------------

The RAM wrappers cpd_ram_sp and cpd_ram_1r1w place every array of more than
4,096 bits in the PDK's single-port fakeram macros or its fakeregfile macros
(one read and one write port). Smaller arrays stay in flops. Simulation uses
the flop arrays unless ``CPD_RAM_MACROS`` is defined, in which case the
wrappers tile the behavioural models in ``dv/models`` as synthesis does. The
macro libraries do not state what a read returns when it meets a write on
the same address, so the design must not depend on it. A flop array reads
the old word in that case, and synthesis keeps that behaviour.

The RAM instances are listed in the following table, with the assertions
that keep a read from meeting a write on one address of a mapped array.
The inner and drain assertions are held off during a hard or soft reset.

==================================== ===== ======= ==================== =========================
Instance                             Ports Size    Mapping, MAX_M = 128 Read meets write
==================================== ===== ======= ==================== =========================
cpd_cwbuf u_ram (64)                 1     300×128 6 fakeram7_128x64    Never (a_one_user)
cpd_inner u_window                   1R1W  64×848  38 fakeregfile_32x46 Never (a_wb_clash)
cpd_inner u_alpha                    1R1W  64×160  8 fakeregfile_32x46  Never (a_alpha_clash)
cpd_dbuf u_ram (2)                   1R1W  175×64  3 fakeregfile_64x64  Never (a_merge_no_hazard,
                                                                        a_own_crc, a_own_out)
cpd_llrmem u_lane (96)               1R1W  175×6   Flops                Not restricted
cpd_outer_engine u_window_buf (16)   1R1W  64×48   Flops                Not restricted
cpd_outer_engine u_boundary_buf (16) 1R1W  22×30   Flops                Not restricted
==================================== ===== ======= ==================== =========================

At MAX_M = 64 each count RAM is 175×128 and maps onto one fakeram_256x128.
A count RAM is never read and written in one cycle. Its output after a write
still reaches the output register of cpd_cwbuf_rd, which takes RAM data in
every cycle, but an engine uses only the data of its own reads. The decision
buffer drain never reads a word whose merge is still in its pipeline, and
the CRC pass and the output never read a buffer that the drain writes.

The models take the behaviour that the make variable ``RAM_RDW`` selects,
as the following table lists. Either option defines ``CPD_RAM_MACROS`` as
well, so every Verilator build of the run maps its RAMs onto the models,
and the run needs a build folder of its own (``BUILD_DIR``). Under either
option every register file prints the number of reads that met a write
on one address at the end of the run, where that number is not zero.

======= ============================= ===================================
RAM_RDW Register file, read and write Single-port RAM, output
        on one address                after a write
======= ============================= ===================================
(empty) Old word                      X, under Verilator a random value
                                      fixed for each instance
new     New word (write-through)      The word written
x       Random word, drawn at each    Random word, drawn at each write
        collision
======= ============================= ===================================

The runs in the following table were made under both options on the RTL of
this release, each from the seed that its target draws from its name. No
register file reported a read that met a write on one address. The RAMs of
cpd_outer and cpd_llrmem stay in flops, which the options do not change, so
the bench of test-outer was not run under them. The bench of test-dec holds
both units as well as cpd_dbuf. test-ram-macros fails under either option at
its first same-address read and write, as it must, because its reference
reads the old word. That failure shows that the option reaches the models.

=================== ============== ============
Target              RAM_RDW=new    RAM_RDW=x
=================== ============== ============
test-dec            Pass           Pass
test-cwbuf          Pass           Pass
test-cwbuf-64       Pass           Pass
test-inner          Pass           Pass
test-top-m16-forced Pass           Pass
test-ram-macros     Fail           Fail
=================== ============== ============

The target test-dec-rdw-new, part of make test, runs the bench of test-dec
in the write-through option with one case a rate (m16r13_easy, m16r12_first
and m16r23_hard).

Coverage
--------

``make test`` clears ``build/coverage/data`` and fills it with one data file
per simulator run. ``make coverage`` merges the files with
verilator_coverage, counts the lines and branches of every file under rtl/,
and reports them per unit (the rtl/ folder of each file). A line or branch
counts as hit when any run hit it, in any build. The full report, with every
missed line and branch and the tests that hit each cover point, is written
to ``build/coverage/report.txt``. The target fails in any of the cases
below.

* The design as a whole is below 90% of its lines or of its branches.
* A folder of rtl/ that holds a module has no counter in any data file.
* A cover point of the test plan was never hit, or no cover point of the
  test plan is in the data.
* There is no data file, a line of a data file or of the exclusion file
  cannot be parsed, or verilator_coverage fails.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one range of lines
a line with its reason. They cover only code that cannot run in simulation:
constant functions evaluated during elaboration, and the default item of a
case that names every state. No unit is excluded whole.

Verilator does not count a block whose only statement is a ``return``: a
case item or if branch of that kind reads zero although it runs (the
address decode and iteration clamp functions of cpd_ctl_regs, for
example). Such lines are left in the figures as missed rather than
excluded.

The figures below were measured with ``make coverage`` over the data of
every unit target of ``make test`` and the top-level scenarios of the
default build, 54 of the 63. The nine scenarios of the max_m_64 and no_acq
builds were not run, so those simulators were not built. The known failure test-dec and the failing
scenarios test-top-cov-soft-reset-header, -inner and -outer left their data
as well. A unit's lines and branches are those of every file in its rtl/
folder, after the exclusions.

========= ============== ============== ============== ==============
Unit      Lines hit      Line share     Branches hit   Branch share
========= ============== ============== ============== ==============
acq       201 of 201     100.0%         112 of 116     96.6%
chest     40 of 40       100.0%         52 of 52       100.0%
common    8 of 8         100.0%         18 of 18       100.0%
ctl       202 of 208     97.1%          153 of 156     98.1%
cwbuf     130 of 134     97.0%          122 of 122     100.0%
dec       161 of 167     96.4%          86 of 86       100.0%
ingest    102 of 102     100.0%         64 of 64       100.0%
inner     259 of 263     98.5%          99 of 102      97.1%
outer     245 of 249     98.4%          76 of 78       97.4%
top       3 of 3         100.0%         2 of 2         100.0%
track     184 of 184     100.0%         121 of 122     99.2%
Total     1535 of 1559   98.5%          905 of 918     98.6%
========= ============== ============== ============== ==============

Verilator counts a line once per statement block, so the line totals are
those of its blocks rather than of the source files. Every missed line is
a block whose only statement is a ``return``, in functions of
cpd_ctl_regs, cpd_cwbuf_fill, cpd_dbuf, cpd_inner_engine and
cpd_outer_engine, so the line figures are lower bounds.

Cover points
------------

The cover points of the test plan are cover properties in dv/tb/cpd_cover.sv,
which cpd_tb_top instantiates once and which reaches into cpd_top by
hierarchical reference. A point that a unit testbench can reach on the
unit's own ports is written there as well, under the same name: the
sequencer points in tb_seq, the burst-state and stall points in cpd_ctl_tb,
the header and drop points in tb_cwbuf, and the lane and slip points in
cpd_rxfront_tb. The half-buffer state points sit in one module
(dv/tb/cpd_cover_hb.sv) that cpd_cover and tb_cwbuf both instantiate. A
point is hit when any copy is.

The points and the tests that hit them in the run of the figures above are
listed in the following table. A test of another build, or one of the
top-level scenarios that were not run, may hit a point as well.

=========================== ================================================ =================================
Cover points                Condition                                        Tests that hit them
=========================== ================================================ =================================
cp_m16_r13 to cp_m128_r23   A decoder result at each of the 12 pairs of M    test-top-modes-m16, -m32, -m64
                            and rate                                         and -m128, each at its M
cp_change_128_16,           A header of a new M decoded within 1,700 cycles  test-top-mode-change-128-16,
cp_change_16_128,           of the end of the previous burst, for the four   -16-128, -64-16 and -16-64
cp_change_64_16,            changes the design review names
cp_change_16_64
cp_stop_1 to cp_stop_7      A result that stopped early after 1 to 7         test-seq (all seven),
                            iterations                                       test-top-cov-early-stop-strong,
                                                                             -mid and -weak (all seven)
cp_hdr_corrected,           A header decoded with a corrected bit, and one   test-cwbuf, test-cwbuf-64,
cp_hdr_failed               that failed                                      test-top-header-mode,
                                                                             test-top-header-errors
cp_hb_free_filling,         A half-buffer moving from free to filling,       test-cwbuf, test-cwbuf-64,
cp_hb_filling_full,         filling to full, full to decoding and decoding   test-top-buffers-full and most
cp_hb_full_decoding,        to free                                          other top-level scenarios
cp_hb_decoding_free
cp_hb_filling_free          A half-buffer moving from filling to free        test-cwbuf, test-cwbuf-64,
                                                                             test-top-truncated-long-gap,
                                                                             -short-gap, -no-gap,
                                                                             test-top-soft-reset
cp_hb_decoding_filling      A half-buffer moving from decoding straight to   test-cwbuf, test-cwbuf-64
                            filling
cp_drop_burst               A drop from the first codeword of a burst        test-cwbuf, test-cwbuf-64,
                                                                             test-top-buffers-full,
                                                                             test-top-counters-drop
cp_trunc_header             A burst abandoned in its header by the next      test-ctl-abandon
                            start
cp_trunc_pad                A burst abandoned in its pad by the next start   test-ctl-abandon, test-ctl-live
                            or by loss of signal
cp_trunc_payload            A burst ended early in its payload               test-ctl-live, test-ctl-records,
                                                                             test-top-truncated-long-gap,
                                                                             -short-gap and -no-gap
cp_srst_idle,               The first cycle of a soft reset in each burst    test-ctl-srst-states (all six),
cp_srst_search,             state                                            test-top-regs-default (idle,
cp_srst_sync,                                                                search), test-top-soft-reset
cp_srst_header,                                                              (payload),
cp_srst_pad,                                                                 test-top-cov-soft-reset-pad
cp_srst_payload
cp_srst_dec_idle,           The first cycle of a soft reset with the         test-seq (all five),
cp_srst_dec_inner,          sequencer idle, in an inner or an outer phase,   test-top-soft-reset (inner),
cp_srst_dec_outer,          with the final CRC pass running, and with a      test-top-srst-first-beat
cp_srst_dec_crc,            result waiting in the queue                      (outer), test-top-regs-default
cp_srst_dec_result                                                           (idle)
cp_lanes_full               All 8 event lanes valid in one cycle             test-ingest-full and 11 other
                                                                             slot tests, test-top-lanes-full
cp_slip_plus,               9 and 7 slots completed in one cycle while       test-ingest-ppm_pos and -ppm_neg,
cp_slip_minus               locked                                           test-top-ppm-slip-plus and -minus
cp_stall_1_3,               A stall of o_axis_tvalid without ready of 1 to   test-ctl-records, test-ctl-live,
cp_stall_4_63               3 and of 4 to 63 cycles, ended by a transfer     test-top-acceptance1
cp_stall_64_1023            A stall of 64 to 1,023 cycles                    test-ctl-overflow
cp_stall_1024               A stall of 1,024 cycles or more                  test-ctl-long-stall,
                                                                             test-top-buffers-full,
                                                                             test-top-soft-reset
=========================== ================================================ =================================

The sequencer phases are taken from its state register (0 idle, 1 and 2
inner, 3 and 4 outer, 5 the start of the final pass, 6 an early-stop
result) and, because the final pass and a queued result outlast those
states, from the final-pass flag and the result queue.

Burst starts at a codeword end
------------------------------

The lastbeat scenarios start a new burst around the window E in which the
last slot of a codeword completes. The old burst's transmission is cut and
the next burst placed so that its forced start, or the acquisition preset
of its preamble, falls in window E−1, E, E+1 or E+2. The old frame runs on
over the new preamble, so the codeword at the edge ends with preamble
symbols and fails its CRC, and must still match the model bit for bit.
test-top-lastbeat-m16-mid-forced (M=16, rate 2/3, codeword 1) and
-m64-mid-forced (M=64, rate 1/2, codeword 0) cut a codeword ahead of the
last declared one at all four starts, and -m16-end-forced and
-m64-end-forced cut the last declared codeword at E, E+1 and E+2.
test-top-lastbeat-m16-live-cut and -live-kept go through acquisition with a
new preamble whose preset falls in window E and E+1 of codeword 24 of an
M=16 burst. It takes 25 codewords, because a preset falls only at the end of
a 416-window fold epoch, counted from the first payload symbol, and the link
offsets of 2.0 and 5.8 ppm move E onto one.

The model applies the discard of the Slot Assignment chapter (End of a
frame). A start that loads the NCO for window W keeps in the old frame only
the symbols whose last slot, guard slots included, completes in window
W − 5 or earlier. The truncated codeword that follows a kept codeword has no
beat, so it claims no half-buffer and the burst after it is decoded.
test-top-lastbeat-m16-plus50-forced and -minus50-forced run the link at +50
and −50 ppm and start the next burst 4 and then 5 windows after the last
data slot of codeword 1. At +50 ppm the last data slot and the last guard
slot of that symbol complete in one window, so the codeword is truncated
and then decoded. At −50 ppm the last guard slot completes one window after
the last data slot, so both starts truncate it. The starts of each forced
scenario, counted in windows after the last data slot of the edge codeword,
and the results are given in the following table.

=============================== =========== ===================================
Scenario                        Starts      Result
=============================== =========== ===================================
lastbeat-m16-mid-forced         0, 0, 1, 3  Pass, all truncated
lastbeat-m64-mid-forced         1, 2, 3, 4  Pass, all truncated
lastbeat-m16-end-forced         1, 1, 3     Pass, all truncated
lastbeat-m64-end-forced         2, 3, 4     Pass, all truncated
lastbeat-m16-plus50-forced      4, 5        Pass, truncated and then decoded
lastbeat-m16-minus50-forced     4, 5        Pass, both truncated
=============================== =========== ===================================

test-top-lastbeat-m16-live-cut and -live-kept, whose presets fall in the
window of the codeword's last slot and one window later, expect the
codeword truncated. No scenario keeps a codeword at M=128, where the guard
slots of a symbol span several windows.

test-top-acq-header-maxm-128 runs the MAX_M = 64 build through acquisition
with two headers of M=128, one of them with a corrected bit, and then a good
burst at M=64. It expects two header error records with M code 3,
CNT_HDR_FAILED at 2 and CNT_HDR_CORRECTED at 0. -payload sends an M=128
burst with its codeword, which the block must ignore, before a good burst
at M=16. Both links have no background, as in the live- scenarios, so that
the records do not depend on when the fold restarts after the header.

A burst after a burst's end
---------------------------

The burst-end scenarios send one codeword at M = 16 through acquisition,
ending at its declared length, and a second burst of one codeword at M = 16
after a gap. They run the default build with CTRL.ES_EN set and background
in every slot, also after the second burst. Both bursts must give exactly
their codeword records in order, the second as burst 1, with CNT_SYNCS and
CNT_BURSTS at 2 and CNT_SYNC_MISSES, CNT_HDR_FAILED and CNT_TRUNCATED at 0,
and every other counter as the model gives it. The model must find exactly
the two presets of the sent bursts, so that a preset of its own fails the
scenario. STATUS.STATE must read SEARCH every 32 cycles from 150 cycles
after the end of each burst to 150 cycles before the next preset, and for
2,000 cycles after the end of the second.

A normal end of the burst is none of the frame ends of the Slot Assignment
and Tracking chapter (End of a frame), so the NCO of cpd_track runs on past
the declared payload until loss of signal, and the model follows it. The
watch fold is judged on the watch condition until then, and restarts as
the search when the field reads None. In burst-end-gap0 and burst-end-gap200 the second
preamble comes before that loss of signal, and the watch reports it as a
new preamble. In the other scenarios the search finds it.

A fold that holds the last symbols of a payload and passed the search
condition would give its preset about 740 windows after the end of the
burst, which these reads cover. In the directed scenarios and
burst-end-gap12000 the seeds were chosen so that such a fold of the first
burst passes the search condition, and in burst-end-gap40000 a fold of the
second, so that only the watch condition and the restart of the watch fold
at the loss of signal (Acquisition chapter, Fold timing and Watch
condition) keep them from a preset. The directed scenarios place
the first preamble in window 972 and 621 and the second in window 13,933 and
13,588, where that preset falls just before the second preamble. The
scenarios are listed in the following table, with the gap in slots from the
last slot of the first burst to the second preamble and the result of each
scenario's target (test-top-burst-end-directed-a and so on) on this
revision.

====================== ====== ====== ========== ======= ======= ======
Scenario               Gap    nb     ns         ppm     Rates   Result
====================== ====== ====== ========== ======= ======= ======
burst-end-directed-a   6,088  0.028  4.7, 5.2   +7.3,   1/2,    Pass
                                                −40.2   1/3
burst-end-directed-b   6,136  0.021  5.4        −24.5   2/3,    Pass
                                                        1/3
burst-end-gap0         0      0.044  4.75       −16.2   2/3,    Pass
                                                        2/3
burst-end-gap200       200    0.0005 3.97       +29.3   1/3,    Pass
                                                        1/3
burst-end-gap2000      2,000  0.042  4.21       −19.1   1/2,    Pass
                                                        1/2
burst-end-gap6100      6,100  0.047  3.8        −1.3    1/3,    Pass
                                                        1/3
burst-end-gap12000     12,000 0.0077 5.94, 4.94 +24.2,  1/3,    Pass
                                                +0.2    2/3
burst-end-gap40000     40,000 0.046  5.59, 5.23 +1.8,   1/2,    Pass
                                                +37.0   1/2
====================== ====== ====== ========== ======= ======= ======

``make top-burst-end`` draws cases of the same kind outside CI, with nb from
0 to 0.05, ns from 3 to 6, rate offsets within ±45 ppm, gaps of 0, 200,
2,000, 6,100, 12,000 and 40,000 slots and the second burst on its own level
and offset in half of them. It runs the seeds in BURST_END_SEEDS (1 to 16
by default), BURST_END_JOBS at a time, and writes one line per seed to
``build/top/burst-end-summary.txt``. Seeds 6 and 13 are the cases of
burst-end-gap12000 and burst-end-gap40000. On this revision seeds 1 to 32
passed (make top-burst-end with BURST_END_SEEDS set to 1 to 16, then 17
to 32).

Random scenarios
----------------

The random scenarios draw a legal case from an integer seed with
``dv/model/cpd_model/randcase.py`` and expand it with the model in the same
make target, so no generated case is committed. The drawn case is left in
``case.json`` of the scenario folder under ``build/top``, and ``--case-only``
prints it without expanding it. A case has 2 to 5 bursts and at most 110,000
cycles on air, gaps included. The last burst is always whole and in order,
because a burst cut at the end of the event file would end on loss of
signal after the model has stopped.

The draw is described in the following table. Percentages are the chance
of an item per burst or per case.

=================== ============================================================                                          ======
Item                Draw
=================== ============================================================                                          ======
Mode                M up to MAX_M, weighted 5, 3, 2 and 1 for M = 16 to 128,
                    and any of the three rates
Codewords           1 to 4 a burst, within the cycle budget
Gap before a burst  None (40%), 256 to 4,000 slots (40%) or 4,000 to 40,000
                    slots
Cut burst           15%, sent for 0 to 3.9 codewords of up to 8 declared, and
                    ended by the next start or by loss of signal
Header              12% in error (two flipped bits, rate code 3, or M=128 in
                    the MAX_M = 64 build), 15% with one corrected bit, 10% in
                    forced mode over a header in error
Link                ns 2.5 to 8, nb 0 or 0.01 to 0.15, offset within ±50 ppm,
                    slot phase 0.05 to 0.95, rate word off by up to ±5 ppm
                    (30%)
Front end           Wrong window numbers on 0.05% to 0.5% of events (20%), a
                    run of 50 to 400 cycles with an event in every cycle (10%)
Decoder             Early stopping (50%), ITER_MAX of 1 to 7 (20%)
Output              tready at 15% to 95% (50%), up to 3 holds of 1 to 64, 100
                    to 3,000 or 10,000 to 70,000 cycles and up to 2 changes of
                    the tready rate, and a hold over most of the case (15%)
Soft reset          25%, 40 to 3,000 cycles after the last slot of a codeword
Counter clear       20% without a soft reset, a quarter into a codeword
Register reads      0 to 3, each in the middle of a codeword
=================== ============================================================                                          ======

Every output beat is compared with the model. At the end every counter,
ERROR and BURST_NUM are read, except after a counter clear. The counters of
bursts, accepted, dropped and truncated codewords and failed headers then
count from the clear, which lies at least a quarter of a codeword from any of
their increments, and the event counters are not checked. A read in the
middle of a codeword expects STATUS.STATE to be PAYLOAD, BURST_NUM to be the
number of that burst, or a register value that the register map fixes
(unmapped addresses with SLVERR). The latency bound of 10,500 cycles is
checked when every burst is at M=16 and tready is held high.

A soft reset comes while the last codeword accepted before it is still
decoding, so that codeword and every record behind it are discarded and
counted in CNT_CW_DISCARDED. The output is held in the middle of the record
ahead of it, which is therefore in flight at the reset and must be finished
intact. Early stopping is off in such a case, so no decode ends before the
reset.

The second draw (``--draw 2``, targets test-top-rand2-N) takes the case
of the first draw of the same seed and adds the items below from a random
stream of its own, so the first draw of every seed is unchanged. Its case is
named rand2-N, which gives it photons and data of its own. Percentages are
again per burst or per case.

=================== ============================================================
Item                Draw
=================== ============================================================
Data                All-zero user data (10%)
Declared count      9 to 128 codewords for a cut burst (40% of cut bursts)
Short gap           1 to 255 slots where the first draw gave none (25%)
Drift               −1 to 1 ppm/s (30%)
Loop settings       KP 7 to 11, KI 9 to 13, LOCK_THR 0x40 to 0x2000, LOS.LEVEL
                    1 to 3 and LOS.SYMS 0 or 8 to 48 (30%)
Late arm            FT_ARM written between 800 cycles after the previous start
                    and 100 cycles before its own, so in the payload of the
                    burst before or in the gap (25%, not with a soft reset)
=================== ============================================================

The third draw (``--draw 3``, targets test-top-rand3-N) adds the items
below to the case of the second draw, from a stream of its own, so the
cases of the first two draws are unchanged. Its case is named rand3-N.

=================== ============================================================
Item                Draw
=================== ============================================================
Long burst          5 to 8 codewords in one whole burst at M = 16 or 32, within
                    150,000 cycles on air (35%)
Header              Three flipped bits in the header of a whole burst that
                    another burst follows (35%). The decoder takes them for a
                    single error at a fourth position, so the burst runs in
                    another mode or ends with a header error, as the model
                    finds from the header it receives.
Refused forced mode An FM_MODE write of M = 128 on the MAX_M = 64 build, or of
                    rate code 3, which must return SLVERR and set
                    ERROR.FM_REFUSED (60% on the MAX_M = 64 build, 20% on the
                    others). The burst is sent in the mode that FM_MODE keeps,
                    which is written just before the refused write where an
                    earlier burst left another value.
Soft resets         Two soft resets in different bursts, at least 25,000 cycles
                    apart, each placed as in the first draw. A case whose
                    first draw has one soft reset gets a second where one fits,
                    and 30% of the others get two, which removes their holds,
                    tready changes, counter clear and early stopping.
Hard reset          i_rst_n from half a codeword before the end of a codeword
                    of the burst before the last to 6,000 cycles after it
                    (35%). The last burst follows after the reset, and the
                    records before the reset may be cut at any beat.
ENABLE              Cleared and set again in the gap before a burst, at least
                    600 cycles before its start (40% of the gaps in half of
                    the cases)
ITER_MAX            Written as 0 or 9 to 15 and read back as 1 or 8 (35%, only
                    9 to 15 with soft resets)
=================== ============================================================

The model times the decoder and the output only roughly. A draw whose drop
outcome lies within 1,500 cycles of that timing, or whose held record may
not have started 800 cycles before the reset, is drawn again with the next
attempt number, up to 8 times. With two soft resets in one epoch the flow
model still decodes and sends the codewords that the first reset discards,
so the draw is also made again when that work ends less than 800 cycles
before the first codeword accepted after the reset. The seed fails when no
attempt is usable.

CI runs test-top-rand-9, -12, -18 and -19 and test-top-rand2-132 and -231
on the default build. The two second-draw seeds reach states that the four
first-draw seeds do not. In seed 132, LOS.SYMS is 0, so a burst that declares
116 codewords and is cut in its first codeword is not ended by loss of
signal. That codeword is completed from background and the next preamble,
fails its CRC and must still match the model bit for bit, and the next
start ends the burst with a truncated record for codeword 1. In seed 231,
the arm of the second burst is written in the idle state after a header
error, 441 cycles before its start, with loss of signal off and loop shifts
of 7 and 9.

CI also runs test-top-rand3-3 and -9. In seed 3, i_rst_n comes 2,979
cycles before the end of the last codeword of the third burst, with early
stopping on. The records before the reset are compared up to the beat where
it cuts them, which was after four of the five records in the run below. The
burst
after the reset writes FM_MODE with M = 32 at rate 2/3, then with rate code
3, which must be refused with SLVERR and ERROR.FM_REFUSED, and runs in the
value kept. In seed 9, two soft resets fall in one run. The first comes 217
cycles after the only codeword of a forced-mode burst and is written with
FM_EN set, and the second 2,652 cycles after the last codeword of the next
burst, with the output held in the middle of the record before it.
``make top-random`` runs the seeds in RAND_SEEDS (1 to 20 by default) on the
build RAND_BUILD with the draw RAND_DRAW, RAND_JOBS at a time, and writes
one line per seed with its result and wall time to
``build/top/rand-summary.txt`` (``rand2-summary.txt`` or
``rand3-summary.txt`` for the second or third draw, with ``-max_m_64`` or
``-no_acq`` added for another build).

The seeds below were run on the default build with the model and tests of
this revision, three at a time on a shared 8-core machine with a load
average of 10 to 15, so the times are upper bounds. Cycles count to the end
of the run, drain included.

==== ============================================================== ============================================ ======== ====== ======
Seed Bursts (M, rate, codewords)                                    Host and output                              Cycles   Time s Result
==== ============================================================== ============================================ ======== ====== ======
9    32 1/3 x1 forced, 16 1/2 x3                                    soft reset, 1 read, tready 87%               57,176   55     pass
12   16 2/3 x7 cut 0.5, 64 1/2 x1                                   soft reset, tready 62%                       45,488   46     pass
18   64 1/2 x1 cut 0.48 forced, 16 header error, 16 1/2 x2, 32 1/2  clear, 2 reads, 1 hold, early stop           72,842   69     pass
     x1
19   128 1/2 x1, 16 header error, 32 1/2 x3 cut 0.33, 32 1/2 x1, 16 2 holds, tready 67%                          101,766  91     pass
     1/3 x1
1    128 header error, 16 1/2 x4, 128 1/3 x1 forced                 soft reset, 1 read, tready 18%               113,888  99     pass
2    16 header error, 32 header error, 16 1/2 x4, 64 2/3 x1, 32 1/2 clear, 2 holds                               113,724  110    pass
     x1
3    16 1/3 x1 forced, 32 2/3 x1, 16 1/2 x3, 32 2/3 x1              2 reads, 2 holds, early stop                 88,484   88     pass
4    16 1/2 x2, 32 1/3 x1, 64 2/3 x1, 32 1/2 x2 forced              clear, 1 hold, tready 83%, early stop        112,967  108    pass
5    16 1/2 x4, 16 2/3 x6 cut 2.78, 16 1/3 x1, 32 1/2 x1            tready 87%, early stop                       109,327  98     pass
6    32 header error, 16 1/3 x1                                     1 hold, tready 45%                           22,737   22     pass
7    64 1/3 x2, 16 header error, 64 header error, 32 1/2 x2         1 read                                       108,728  100    pass
8    32 header error, 128 2/3 x1, 32 1/3 x1                         3 holds, tready 43%, early stop              81,065   74     pass
10   16 2/3 x1, 16 2/3 x3, 16 1/2 x4, 16 1/3 x1                     1 read, tready 76%, early stop               107,146  90     pass
11   16 1/3 x4, 32 2/3 x2                                           tready 26%, early stop                       85,254   70     pass
13   16 header error, 16 2/3 x1                                     1 read, early stop                           19,280   17     pass
14   64 1/2 x4 cut 2.49, 16 1/2 x1                                  soft reset                                   93,883   85     pass
15   128 2/3 x1 forced, 16 1/3 x1, 32 1/3 x7 cut 0.5, 16 1/2 x1, 16 tready 80%                                   106,807  94     pass
     1/2 x1
16   32 1/2 x3, 32 2/3 x1, 16 1/3 x2, 16 1/3 x1                     clear, 2 reads, 2 holds                      114,356  101    pass
17   16 1/2 x5 cut 2.0, 16 1/2 x4, 16 1/2 x1, 16 1/2 x1             soft reset, 1 read, tready 51%               101,164  82     pass
20   32 header error, 32 1/3 x2                                     2 reads, 1 hold, tready 49%, early stop      47,173   37     pass
32   16 1/2 x3, 32 1/3 x1, 32 1/3 x3                                clear, 1 hold, early stop, 1 drop            107,179  96     pass
==== ============================================================== ============================================ ======== ====== ======

Seeds 23, 28, 29 and 35 passed as well, on an earlier revision of the
flow model that differed only in how a drop inside a burst is ordered. No
seed failed on the design. Seed 32 is the only one that drops codewords.

The seeds below were run on the revision that added the second draw, two
at a time, on the default build and the MAX_M = 64 build. The machine was
shared with other builds and simulations at a load average of 25 to 31, so
wall times were 3 to 9 times the CPU time, and the seeds were taken from
100 to 200 and from the second-draw seeds up to 400 with the shortest cases
first. The table gives the CPU time of the simulator from its own report,
without the model. Other items lists the second-draw items, soft resets and
counter clears. Seeds 101 of both draws and 107 of the second draw were
stopped before their end and are not listed.

==== ==== ======== ============================================== ============================== ======== ===== ======
Seed Draw Build    Bursts (M, rate, codewords)                    Other items                    Cycles   CPU s Result
==== ==== ======== ============================================== ============================== ======== ===== ======
100  1    default  32 1/2 x3 forced, 32 1/2 x1, 16 1/3 x1, 16                                    109,960  117   pass
                   header error, 16 2/3 x1
112  1    default  128 header error, 16 1/3 x3                                                   43,535   59    pass
124  1    default  16 1/3 x3, 16 1/2 x2                                                          60,735   79    pass
159  1    default  16 1/2 x2 cut 1.1 forced, 16 2/3 x2                                           43,524   47    pass
164  1    default  32 2/3 x1, 16 1/2 x1                           soft reset                     40,960   56    pass
180  1    default  32 1/3 x1, 32 1/3 x1                           clear                          41,019   54    pass
199  1    default  16 1/3 x1, 16 1/2 x2                                                          39,058   36    pass
100  2    default  32 1/2 x3 forced, 32 1/2 x1, 16 1/3 x1, 16     zero data                      109,960  117   pass
                   header error, 16 2/3 x1
104  2    default  16 2/3 x2, 16 2/3 x1, 16 1/2 x2 forced         drift, late arm, short gap,    114,926  138   pass
                                                                  clear
132  2    default  32 2/3 x1, 16 2/3 x116 cut 0.87, 16 1/3 x1     loop, drift, short gap         50,195   53    pass
153  2    default  16 1/3 x35 cut 0.4 forced, 16 1/3 x1, 16 2/3   loop, drift                    63,277   72    pass
                   x3
169  2    default  16 1/3 x5 cut 0.41, 16 1/3 x1 cut 0.25, 16 1/2 late arm, clear                55,362   57    pass
                   x3
182  2    default  16 2/3 x1 forced, 32 1/3 x2 cut 0.24, 16 2/3   late arm                       39,095   51    pass
                   x1
186  2    default  16 1/3 x2, 16 1/3 x3                           late arm, clear                66,962   92    pass
231  2    default  16 header error, 16 1/3 x2                     loop, drift, late arm          32,552   28    pass
287  2    default  16 1/3 x113 cut 0.67, 16 1/3 x4 cut 2.25, 32   zero data, short gap, clear    62,005   80    pass
                   1/3 x1
372  2    default  16 1/3 x4, 16 1/3 x1                           loop, zero data, soft reset    64,538   89    pass
388  2    default  32 2/3 x105 cut 0.5, 32 1/3 x2                 drift, late arm                53,079   54    pass
398  2    default  32 header error, 16 header error, 32 1/3 x1,   loop, zero data                40,659   44    pass
                   16 2/3 x1
116  1    max_m_64 16 header error, 16 1/2 x2                                                    28,297   34    pass
150  1    max_m_64 64 1/2 x1, 16 header error, 32 1/3 x1                                         57,994   41    pass
185  1    max_m_64 32 1/3 x1, 16 header error, 32 1/3 x1          clear                          49,286   64    pass
114  2    max_m_64 16 2/3 x47 cut 0.55 forced, 16 1/3 x1          zero data                      23,640   24    pass
127  2    max_m_64 32 2/3 x1, 32 1/3 x1                           late arm                       44,343   54    pass
142  2    max_m_64 16 1/3 x1 forced, 16 1/2 x46 cut 0.12, 64      loop, late arm                 69,545   58    pass
                   header error, 16 2/3 x4
158  2    max_m_64 16 1/2 x22 cut 1.55, 32 1/3 x2                 late arm                       67,256   62    pass
==== ==== ======== ============================================== ============================== ======== ===== ======

Every listed seed passed. No seed of these runs drops codewords, and the
no_acq build was not run with random seeds.

The third draw was run for seeds 1 to 12 on the default build and 1 to 6
on the MAX_M = 64 build, on the revision that added it, up to five seeds
at a time on the shared machine at a load average of 13 to 34. The table
gives the CPU time of the simulator from its own report. Other items lists
the third-draw items that are not seen in the bursts. A burst marked reset
follows the hard reset, and refused FM marks a burst whose FM_MODE write is
refused. Cycles count the whole run, both sides of a hard reset and the
drain included.

==== ======== ==================================================================================== =============================== ========= ====== ======
Seed Build    Bursts (M, rate, codewords)                                                          Other items                     Cycles    CPU s  Result
==== ======== ==================================================================================== =============================== ========= ====== ======
1    default  128 header error, 16 1/2 x5, 128 1/3 x1 forced                                       1 soft reset, ENABLE            124,539   254    pass
2    default  16 header error, 32 header error, 16 1/2 x4, 64 2/3 x1, 32 1/2 x1                                                    113,724   217    pass
3    default  16 1/3 x1 forced, 32 2/3 x1, 16 1/2 x3, reset, 32 2/3 x1 refused FM                  hard reset                      85,916    168    pass
4    default  16 1/2 x5, 32 1/3 x1, 64 2/3 x1, 32 1/2 x2 forced                                                                    143,396   280    pass
5    default  16 1/2 x4, 16 2/3 x6 cut 2.78, 16 1/3 x1, 32 1/2 x1                                  ITER_MAX 0                      109,344   223    pass
6    default  32 header error, 16 1/3 x7                                                                                           85,716    170    pass
7    default  64 1/3 x2, 16 header error, 64 header error, 32 1/2 x5 refused FM                    ITER_MAX 14                     159,128   300    pass
8    default  32 header error, 128 2/3 x1, reset, 32 1/3 x1                                        hard reset                      60,645    117    pass
9    default  32 1/3 x1 forced, 16 1/2 x3                                                          2 soft resets                   57,177    104    pass
10   default  16 2/3 x1, 16 2/3 x3, 16 1/2 x4, 16 1/3 x1                                                                           107,203   192    pass
11   default  16 1/3 x8, 32 2/3 x2                                                                 2 soft resets                   123,719   226    pass
12   default  16 2/3 x7 cut 0.5, 64 1/2 x1                                                         1 soft reset, ITER_MAX 11       45,488    85     pass
1    max_m_64 32 1/2 x3, 64 2/3 x1 refused FM                                                      2 soft resets                   85,273    180    pass
2    max_m_64 32 1/2 x18 cut 2.75 forced, 32 1/2 x5 refused FM                                                                     148,785   215    pass
3    max_m_64 16 1/3 x4, 32 1/3 x1 forced, 128 header error, 64 header error, 16 1/2 x2 forced     ITER_MAX 14                     99,453    201    pass
4    max_m_64 64 header error, 32 1/2 x2, 16 2/3 x1, 16 1/2 x3                                     2 soft resets, ITER_MAX 13      93,078    202    pass
5    max_m_64 16 1/3 x2, 64 2/3 x1 three-bit header, 32 1/2 x1 forced, 16 1/3 x2, reset, 16 2/3 x1 hard reset, ENABLE, ITER_MAX 15 105,431   152    pass
6    max_m_64 64 1/3 x1 three-bit header, 16 2/3 x6 refused FM                                     ENABLE                          106,123   217    pass
==== ======== ==================================================================================== =============================== ========= ====== ======

Seed 10 first failed on a read of LOCK_THR, which its first draw expected
at the reset value while its second draw writes 0xF98. That was a fault of
the case, and the seed passed once the reads followed the written loop
settings. No seed failed on the design. Only the MAX_M = 64 seeds 5 and 6
drew a header with three bit errors. In both it decodes to another mode, so
the burst gives one codeword that fails its CRC and a truncated record when
the next start ends it.

Continuous integration
----------------------

``bash .ci/run`` installs the packages it uses, then runs the make targets
lint, test, coverage, elab, formal and mutants, and ends with the line
``N passed, N failed``. The test runner starts the long acceptance scenario
and one scenario of each top-level build first, so that the three top-level
simulators are compiled while the unit tests run. Each top-level simulator is
built once per run under a lock, and every scenario of that build uses it.

The test runner prints the time of every target and the run time of the
whole set. The unit targets were timed on a shared machine with a load
average of 34 to 41 on 8 cores, so the times below are upper bounds. They
include the simulator builds.

=============================================== ========== ========
Targets                                         Test jobs  Time
=============================================== ========== ========
rxfront, ctl, ram and buffer units (35 targets) 2          374 s
inner, outer, interleaver and tracking (8)      2          754 s
acquisition (20 targets)                        1          261 s
=============================================== ========== ========

The top-level simulator did not finish compiling within an hour at that
load, so no top-level time was measured.
