.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

Design Review
=============

The plan was reviewed before design work by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets
in mid-operation, and the budgets. A second review of the plan against the
requirements added four cases. Each finding that held is listed below with
its fix and the test or run that covers it. The coverage column names make
targets.

First review
------------

The first review found the ten faults in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At rate 1/3 with four lanes (lane = address mod 4), two outer engines
       read one lane RAM in the same cycle in 171 of 350 steps, and their
       writes collide a window later.
     - Serious
     - Six lanes with lane = address mod 6. Since π(y) ≡ y mod 2 and
       π(y) ≡ 2y mod 3, each bit position of a step uses one lane in every
       bank.
     - test-model-llr (requests on every bank and lane in every cycle),
       the lane assertion in cpd_llrmem, test-outer and test-dec at rate
       1/3, test-top-modes-m16 to test-top-modes-m128
   * - 2
     - At rate 2/3 the two bits of an even step lie in different banks and
       offsets, so one offset generator and one bank accumulator per engine
       cannot address both.
     - Serious
     - One offset generator and one bank accumulator per engine for each
       bit position of a step.
     - test-outer, bit-exact at rates 1/3, 1/2 and 2/3
   * - 3
     - A period-two puncturing pattern at rate 1/2 puts odd engines at the
       other phase and gives segments of 1,049 or 1,051 bits.
     - Minor
     - Rate 1/2 keeps two bits every step, rate 2/3 keeps two then one.
     - test-model-code (segment check), test-outer at rate 1/2
   * - 4
     - An M=16 burst following an M=128 burst with no gap finds no free
       buffer for its second codeword, because the last M=128 codeword
       holds a whole buffer while it decodes.
     - Serious
     - Each bank is two half-depth RAMs, giving four half-buffers allocated
       in ring order.
     - test-top-mode-change-128-16, -16-128, -64-16 and -16-64
   * - 5
     - A burst that stops mid-codeword with the next burst 256 slots later
       keeps the state machine in the old payload, because loss of signal
       needs two empty symbols and the new preamble looks like signal.
     - Serious
     - The fold runs during the payload, and a new preamble or the armed
       start ends the burst with a truncated record. The timing chapter
       states the loss-of-signal rule.
     - test-top-truncated-long-gap, -short-gap and -no-gap with forced
       timing, test-top-acq-truncated-long-gap, -short-gap (M=128, 256-slot
       gap) and -no-gap through acquisition, test-acq-stop
   * - 6
     - A soft reset with a record on the stream under backpressure either
       leaves the queue waiting for a codeword that no longer decodes or
       overwrites the record in flight.
     - Serious
     - The output stage keeps the decision buffer of its started record to
       the last beat. Everything else is discarded and counted.
     - test-ctl-srst, test-top-soft-reset (record held 40 beats in),
       test-top-srst-first-beat (only the status beat sent, an access and
       an event in the first cycle after the reset)
   * - 7
     - In the EN_ACQ = 0 build, loss of signal and a missed sync return to
       an acquisition state that does not exist.
     - Minor
     - With forced timing the block returns to idle or to a pending armed
       start.
     - test-ctl-live-noacq, test-top-noacq-los-rearm (loss of signal in
       mid-burst, then a burst armed after it), test-top-noacq-forced
   * - 8
     - A codeword with no signal never reaches the decoder in a live burst,
       because loss of signal ends the burst first.
     - Minor
     - The error table says so. The estimate floors are exercised with weak
       but nonzero signal.
     - test-chest (nb = 0, ns = 0 and very weak signal),
       test-top-weak-signal (ns 0.05, nb 0.05) and test-top-no-background
       (ns 0.5, nb 0), every record with its CRC flag, ns and nb
   * - 9
     - With no background a sync threshold scaled only by the background is
       zero, and sync locks one symbol early on a partial match.
     - Minor
     - The threshold is the larger of a floor scaled by the peak signal and
       a multiple of the background.
     - test-acq-nb0, test-top-acq-sync-nb0
   * - 10
     - The window buffers and boundary metrics need about 140 kbit, not
       60 kbit, and an M=128 iteration takes about 2,300 cycles.
     - Minor
     - Budgets corrected.
     - make synth DESIGN=<unit> storage figures, test-inner and
       test-outer phase cycles

Second review
-------------

The second review found the four cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - A codeword of all-zero user data leaves most of d zero, so about 718
       successive M=16 symbols pulse in one slot. The fold watch takes this
       for a preamble and ends the burst, losing the rest of it.
     - Serious
     - The user data and CRC are scrambled with PRBS15 before encoding and
       descrambled after decoding. The fold is cleared at the first payload
       symbol.
     - test-top-zero-data, test-acq-watch16 to test-acq-watch128,
       test-acq-long16 and test-acq-long128
   * - 12
     - A one-codeword M=16 burst between two M=128 bursts with no gaps
       leaves one free half-buffer when the second M=128 burst starts, so
       that whole burst is dropped although the output was never blocked.
     - Serious
     - A two-half codeword keeps segments 0 to 7 in RAM pairs of its first
       half-buffer and claims the second only when segment 8 starts.
     - test-cwbuf (ring scenario), test-top-m16-between-m128
   * - 13
     - A soft reset that restarted the window counter would leave every
       later event with the wrong window number, for good, because the front
       end cannot see the soft reset.
     - Serious
     - The time base is reset only by i_rst_n and runs through soft reset.
     - test-top-soft-reset and test-top-reset-first-cycle, whose front
       end ignores the soft reset
   * - 14
     - A burst truncated by the armed start of the next burst also used up
       that start, so the next burst was lost. It was unclear whether a
       pending start survived loss of signal.
     - Serious
     - After a truncation by a new start the new burst begins at once. A
       pending armed start survives loss of signal.
     - test-top-truncated-no-gap and -short-gap with forced timing,
       test-track-restart, test-ctl-records, test-ctl-live-noacq

Found during design
-------------------

The fault in the following table was found by the decoder model's noiseless
decode test after the code had been specified.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - At rate 2/3, keeping p0 at odd steps makes the punctured code
       catastrophic. The input pattern 1, 0, 1, 0, ... leaves every kept
       bit zero after its first steps, so rate 2/3 never passes its CRC,
       even without noise.
     - Serious
     - Odd steps of rate 2/3 keep p1. The kept positions and the LLR memory
       addressing are unchanged.
     - test-model-decode (puncturing weight check and noiseless decode at
       every M), test-outer at rate 2/3

Code review of the RTL
----------------------

A read of the landed RTL and testbench found the faults in the following
table. Each was fixed at its cause with a test that failed before the fix,
except where the fix column says the fault is still open.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - With R at 0x07FF_CB93, I at its negative limit and a correction of
       1/16 slot the NCO step is 7.936 slots. An event at tick 127 of a
       window that starts 1/32 slot or more into a slot lies past the open
       slot, and cpd_ingest dropped it. It was counted as an event but in
       no slot, guard sum or timing sum. Any correction above 1/32 slot can
       do this.
     - Serious
     - cpd_ingest carries the bin after the open slot into slot 1 of the
       next window. The timing chapter gives the step range of 7.936 to
       8.064 slots and the carry rule.
     - test-ingest-limit_low and -limit_high (both failed before the fix),
       test-top-slot-order-limit, assertions a_no_late_event and
       a_carry_short
   * - 17
     - A bright link (ns of 4 or more at nb = 0.05) folds a random M=16
       payload to a peak near or above the absolute watch minimum of
       4·i_det_min = 128, so the watch reports a new preamble in mid-payload
       and truncates the burst.
     - Serious
     - Both watch epochs are judged against the fold total (16·S ≥ T) and
       the preamble signal G of the current burst (4·S ≥ G in the first
       epoch, 2·S ≥ G in the second), with no absolute minimum.
     - test-acq-pay_* and test-acq-trunc_* in CI, the watch set of make
       acq-acceptance
   * - 18
     - Tracking met 0.03 slot RMS at seed 1 only. Over seeds 1 to 20,
       21 of 220 runs were above 0.03 slot (0.046 at worst) and one
       M=128 run slipped.
     - Serious
     - The early-late error is the pulse slot's timing sum plus 128 times
       the count difference of its late and early neighbours, the filter
       factors are 2^16 and 2^14, the lock average uses the pulse sum, and
       the Forced stage of the gain schedule takes the integral shift of
       the Preset stage. The acceptance run takes 20 seeds a case and
       reports the worst. Still open: 2 of 220 runs stay above 0.03 slot
       (README, known issues).
     - make track-acceptance, test-track-accept-subset,
       test-track-accept-m128
   * - 19
     - No simulation started from random initial state, so a register that
       relied on its initial value passed. Once random state was used, the
       range checks of the RAM wrappers fired at the first edge of reset,
       the interleaver range checks fired before the first phase start, and
       the gate netlist of cpd_ctl left tlast, tuser and the released buffer
       index unknown after reset.
     - Minor
     - Every simulator is built with random flop and RAM contents and run
       with a fixed seed a test. The RAM range checks start one edge after
       the first and the interleaver checks once a phase start has loaded
       the address state. cpd_ctl_out holds tlast and tuser low without a
       beat and takes the buffer index only at a pop.
     - every test (dv/bin/simrun), test-top-init-seeds (same traffic from
       two initial-state seeds, compared beat by beat),
       netlist-xcheck-cpd_ctl
   * - 20
     - The decision buffers held 44,928 bits against 22,400 in the plan:
       raw decisions in about 24,000 flops (128,000 cells) and a
       descrambled copy in macros.
     - Serious
     - One 175 × 64 RAM a buffer in codeword order, fed by a staging word
       an engine and masked read-modify-writes. The CRC pass and the output
       descramble on read, and the final CRC pass overlaps the next
       codeword's first inner phase.
     - test-dec, formal-dbuf, make synth DESIGN=cpd_dbuf,
       test-top-acceptance1
   * - 21
     - cpd_top, cpd_outer_engine and cpd_maxstar ended without
       assertions, so a stream or register response that changed under
       backpressure, or a transfer taken in reset, went unchecked.
     - Minor
     - Block-level assertions in cpd_top (outputs idle in reset, nothing
       counted or taken in either reset, stream and register responses
       held under backpressure) and invariants in the outer engine and
       max*.
     - every top-level scenario, with assertions on

Found at sign-off
-----------------

The faults in the following table were found by the sign-off runs: random
initial state, the cover points and the acquisition watch set.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - At ns = 1, nb = 0.2 the sync threshold, the larger of a fraction of
       the preamble signal and twice the background share of the marker,
       came to about 2.2 times the background expected over the 31 marker
       slots. Over the 250 to 300 searches before the marker, background
       alone crossed it and the frame pulse landed in the preamble.
     - Serious
     - The signal term of the threshold carries the background expected
       over the marker (7·B/1024) on top of the signal margin, and the
       ACQ_SYNC.FLOOR reset value is 116. The products are formed one stage
       earlier so that the threshold is ready at the preset.
     - test-acq-pay_m16_ns1_nb20, test-acq-pay_m128_ns1_nb20,
       test-acq-trunc_m32_ns1_nb20 (failed before the fix), make
       acq-acceptance (80 of 80 watch cases)
   * - 23
     - A start or an abort on the payload beat that claims the second half
       of a two-half codeword released only the first half, and a start on
       a codeword's first beat claimed a half that was never released. The
       lost half-buffer stayed Filling until reset.
     - Serious
     - A start or an abort takes its cycle from the payload beat, which is
       then neither written nor claims a half, so the release covers
       exactly the halves held. Assertion a_no_claim_at_start.
     - test-cwbuf case start_claim (failed before the fix), the ownership
       proof cwbuf-own without its former assumption that a start never
       meets a payload beat
   * - 24
     - test-dec stopped with no result from one initial-state seed. The
       bench declared its reset without a value, and from a seed that
       powered it up at 1 the descriptor source passed its reset wait at
       time 0, before the case list was read. The RTL was not at fault.
     - Minor
     - The bench resets are given their value at declaration, the
       descriptor source stops on an empty case list and the end of the
       run counts descriptors taken.
     - test-dec, test-dec-seeds (three further seeds)
   * - 25
     - An arm write within two cycles of the previous start firing had its
       STATUS.ARM_PENDING cleared by that start's frame pulse, while
       cpd_track still held the new start.
     - Moderate
     - A frame pulse in the two cycles after an arm pulse leaves the new
       arm pending.
     - test-ctl-arm-race (failed before the fix), test-ctl-arm-enable
   * - 26
     - After a forced start in HEADER, the abandoned header was still
       decided one or two cycles after the frame pulse and was taken as the
       new burst's header. An error ended the new burst, and a good header
       left the new burst at the old mode and burst number.
     - Serious
     - Header decisions in the two cycles after a start are dropped.
       Assertion a_old_burst_kept.
     - test-ctl-stale-header (failed before the fix)
   * - 27
     - An abort did not restart the header symbol count in cpd_cwbuf. After
       a forced start or loss of signal in a header, the count ran across
       both headers, so a mixed header was decoded and the real one never.
     - Serious
     - An abort restarts the header search.
     - test-cwbuf and test-cwbuf-64 case header_abort (failed before the
       fix)
   * - 28
     - A stop decided by cpd_ctl for the old frame (header error or loss of
       signal) in the cycle a forced start fired killed the new frame.
     - Serious
     - cpd_track ignores a stop in the cycle after a fire.
     - test-track-stoplate (failed before the fix)
   * - 29
     - cpd_ctl judged an early end one cycle (forced start) or two cycles
       (preset) before the old frame's last beats reached cpd_cwbuf. A start
       on a codeword's last beat gave a truncated record naming the accepted
       codeword, a spurious truncated record on the burst's last codeword,
       or lost the dropped record of a failed claim.
     - Moderate
     - A start in the payload waits one or two cycles, during which a drop
       still gives its record and a burst end cancels the truncation. The
       Control chapter states the decision cycle.
     - test-ctl-start-drain, 20 runs (12 failed before the fix)
   * - 30
     - cpd_dbuf kept its own registered copy of the 16 engine words (1,024
       flops) that the outer engines already hold until the next hand-over.
       Each input bit reached one of these flops with little logic, and the
       layout failed in clock tree synthesis after about 10,000 hold
       buffers.
     - Minor
     - The drain reads the engines' held words from the hand-over cycle.
       Assertion a_words_held.
     - test-dec, test-dec-seeds, formal-dbuf, test-top-acceptance1,
       make pnr LAYOUT=cpd_dbuf
   * - 31
     - Every max* took the absolute difference through an extra negation
       before the correction table, which sits in the one-cycle outer
       metric loops.
     - Minor
     - The correction is looked up from the signed difference. A Yosys SAT
       check showed the new module equal to the old one for every input at
       W = 10 and 12.
     - test-inner, test-inner-max64, test-outer, test-dec
   * - 32
     - A new burst start discards the old frame's slots still inside
       cpd_ingest, which are those of the 4 windows before the window it
       loads. No document gave that number, and the model took every symbol
       completed before the start window into the old frame. A start 1 to 4
       windows after a codeword's last slot (guard slots included)
       truncated that codeword where
       the model decoded it, and forced bursts with a gap under 5 windows
       lost the last codeword of the burst before them.
     - Moderate
     - The Slot Assignment chapter and the interface state the discard of
       windows W − 4 to W − 1 and the 5-window gap that forced bursts need.
       The model applies the same rule. The RTL is unchanged.
     - test-top-lastbeat-m16-mid-forced, -m64-mid-forced, -m16-end-forced,
       -m64-end-forced, -m16-live-cut, -m16-live-kept

Release closure
---------------

A review of release 1.0 found the cases in the following table. Each row
says what was changed and what is still open.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - The short burst through acquisition at M=16 gave 0.039 slot RMS at
       seed 4, above the 0.03 slot of the tracking target, because the noisy
       Sync errors counted towards the gain schedule, which then narrowed on
       the phase and rate offsets they left. A new short burst through
       acquisition at M=128 slipped one slot every 340 symbols at seed 44.
     - Serious
     - Header symbol 0 after a preset restarts the locked count in the
       Forced stage (Slot Assignment and Tracking, Gain schedule). The M=16
       case is at most 0.023 slot over 100 seeds. Still open: the M=128
       case gives 0.0316 slot at seed 19 of 100.
     - make track-acceptance (20 seeds a case, 100 for shortacq16 and
       shortacq128), test-track-acq, test-track-accept-subset,
       make acq-acceptance
   * - 34
     - Three paths crossed decoder units with no register and were timed
       only before placement: the LLR read crossbar from cpd_llrmem to the
       16 outer engines, the inner engines' LLR requests through the route
       of cpd_inner into cpd_llrmem, and the shared inner window and alpha
       RAM data to all 16 inner engines. In a laid-out decoder each spans
       the block.
     - Moderate
     - One register on each where it leaves its unit or RAM: the picked
       lanes in cpd_outer, the route output of cpd_inner and the buffer
       data at each inner engine input. The inner phase is 3 cycles longer
       and the outer phase 1. Still open: make synth-top was not rerun, so
       the new cross-unit slack is known only from unit runs.
     - test-inner, test-inner-max64, test-inner-recur, test-outer,
       test-dec, test-dec-seeds, test-top-acceptance1 (83.3%, 9,403
       cycles), formal-proof-inner_alpha, make synth DESIGN=cpd_outer and
       DESIGN=cpd_inner_engine
   * - 35
     - A CI run on a 2-core machine is over the 120-minute limit. It needs
       about 15,000 s of CPU time, mostly three top-level simulator builds
       of about 720 s each and top-level scenarios at about 880 cycles per
       CPU-second.
     - Serious
     - The outer decoder's cases are generated once, the MAX_M=64 inner
       bench builds without coverage counters and mutant rows reuse the
       model outputs, which saves about 400 s. No scenario was shortened.
       Still open: about 5,000 s more must come out of top-level cycles or
       builds.
     - .ci/run under taskset -c 0,1 (runner and mutant CPU figures, see the
       README)
   * - 36
     - The count-buffer bank missed hold at the fast corner by 8.1 ps
       because its hold repair ran on placement parasitics at the slow
       corner only.
     - Minor
     - The layout repairs hold to a margin of 20 ps, as cpd_dbuf does.
     - make pnr LAYOUT=cpd_pnr_cw_bank (+10.6 ps hold at the fast corner)
   * - 37
     - A burst at M=16 through acquisition ends at its declared length at
       0.028 background photons a slot. The running fold still holds its
       payload and, once the field reads None, is judged by the search
       condition alone, which the payload passes. Its preset sets Y from
       S − S1 near 0 and a small B, so background passes the sync, and the
       next burst's preamble is read as the header of a burst never sent.
     - Serious
     - The watch fold restarts cleared as the search when the field reads
       None while it runs. A preset needs S − S1 ≥ i_det_min, Y and the
       burst signal take G = max(S − S1, S1), and the background term of Y
       carries a constant of 8 (Acquisition chapter, Fold timing, Peak
       search, Preset, New-preamble watch).
     - test-top-burst-end-directed-a, -directed-b, -gap0 to -gap40000,
       test-acq-end_*, test-acq-next_*, test-acq-tail, test-acq-floor_*,
       make top-burst-end, make acq-acceptance
   * - 38
     - The soft reset left cpd_ctl from one register and reached every unit
       and all 16 inner engines with no register on the way, and the
       synthesis timing set a false path from it, from i_rst_n and from
       i_srst. No run timed these paths, nor the paths from i_rst_n to the
       AXI4-Lite ready and valid outputs.
     - Moderate
     - Every unit and every inner engine registers the next state of the
       soft reset at its boundary (Control chapter, Resets). The false
       paths are removed and the synthesis runs time both corners, with the
       reset paths reported apart.
     - make synth-top (reset section), make pnr of the units laid out
       whole, test-top-soft-reset, assertion a_srst_copies in every
       top-level scenario
   * - 39
     - The tracking figure was taken from the 2,000th symbol after the
       frame start, while o_lock is set within 69 symbols of a forced start
       and during the Sync field after a preset, so the figure called after
       lock left out the first symbols after lock.
     - Moderate
     - The RMS error is taken from the first symbol with o_lock set to the
       end of the burst (Slot Assignment and Tracking chapter, Tracking
       accuracy). The target is missed in 21 of 360 runs, listed in the
       known issues.
     - make track-acceptance, test-track-accept-subset,
       test-track-accept-m128
   * - 40
     - With i_axis_tready low, 12 header error records leave STATUS.QUEUE at
       0 for the first four and at 8 at the end with no overflow, because
       the first four wait in the output stage. The Interface chapter
       counted only the queue and kept at most two records through a soft
       reset.
     - Minor
     - The Interface and Control chapters state that a record leaves the
       queue when the output stage starts it, that the stage holds up to 4
       beats outside STATUS.QUEUE and the event limit, and that every
       record in it is finished through a soft reset. The RTL is unchanged.
     - No test puts a soft reset on more than one record in the output
       stage. Proof ctl-order covers record order across soft resets with
       free backpressure.

Review of the burst-end and soft reset changes
----------------------------------------------

The changes of rows 37 and 38 were reviewed as written in the
specification, by working cases through them, before the last revision of
the acquisition rules. The faults in the following table were found. The
first version judged a fold that had seen the Payload field on the watch
condition after its burst had ended, and used S − S1 for Y and G.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - A burst at ns = 2 and nb = 0.05 starts 40 windows after a burst at
       ns = 4 ends at its declared length. The fold that holds the end of
       the payload is judged on the watch condition against the old
       burst's G, fails, and restarts with 130 windows of the new preamble
       in it, so the preset comes 423 symbols into the preamble, past the
       timing budget.
     - Moderate
     - The watch fold restarts as the search when the field reads None,
       and not at its next epoch end.
     - test-acq-weaker_ns4, -weaker_ns8, -weakerlos_ns4
   * - 42
     - A fold starts 335 windows before its preamble ends. The header's
       zero bits, with their pulse in slot 0, fill the second epoch, which
       passes S − S1 ≥ i_det_min, and Y from S − S1 is about 13, which the
       M=16 payload crosses. A frame pulse is placed in the payload.
     - Moderate
     - Y and G take G = max(S − S1, S1), so such a fold ends in a sync miss.
     - test-acq-hdrtail_ns4
   * - 43
     - The Settings section gave Y = 19.5 at ns = 1 and nb = 0.2, where the
       background term with its constant gives about 20.
     - Minor
     - The table and the take-over sentence are taken from the reference
       under the new rules.
     - make acq-acceptance
   * - 44
     - "Has read Payload in any cycle since the fold restarted" left open
       whether the cycle of the restart counts.
     - Minor
     - Withdrawn with the first version. The restart on None is stated per
       cycle, with the case of a None in the last cycle of an epoch.
     - Assertion a_watch_restart_on_none
   * - 45
     - The soft reset's next state is decoded from the AXI4-Lite write in
       the cycle in which it is accepted and crosses the block to every
       copy. No unit run holds both ends of that path.
     - Moderate
     - The joined synthesis times it with no false path (+1,884.2 ps setup
       at the slow corner, before placement). The Control chapter states
       the path.
     - make synth-top (reset section)
   * - 46
     - The Control chapter names cpd_dbuf among the units in soft reset,
       the Interface chapter does not, and neither says which decision
       buffers it keeps.
     - Minor
     - Both chapters name the decision buffers, except those held by
       records in the output stage.
     - test-top-soft-reset, proof dbuf-own

Fine-pointing controller
------------------------

The controller's plan was reviewed once before its design, by working
ordinary operation, limits, errors and mode changes through it and by
recomputing its budgets. The cycle budget, the widths, the rejection
targets and the simulation time were found sound. The faults in the
following table were found and fixed in the plan before the RTL was
written. The make targets named are those of the Fine-Pointing Controller
Verification chapter.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The clamp sat before the slew bound and only in TRACK. With limits
       of ±1000, a drive of 900 and a slew of 50, a commit that narrows the
       limits to ±500 leaves the drive outside them for 8 ticks. OPEN at
       +30,000 inside limits of ±20,000, a scan ring past a limit and a
       frozen HOLD word after a narrowing also leave the limits.
     - Serious
     - One drive stage for every mode, slew first and clamp last, with the
       last word issued as the slew reference. Every word is checked against
       the limits of its own tick.
     - Proof fpc-drive (limits and slew) in make formal,
       test-fpc-narrow-limits-idle, -open, -scan, -track and -hold,
       test-fpc-open-beyond-limits, test-fpc-scan-beyond-limits
   * - F2
     - With no noise, one drive LSB moves the spot by several error LSBs, so
       an integrating loop hunts between two drive words for good and
       cannot settle to a constant.
     - Serious
     - A programmable integrator deadband in the loop set zeroes the input
       of integrator sections while the corrected error lies within it.
       The target holds with the deadband at half a drive LSB or more, and
       with no deadband the drive stays within one LSB peak to peak.
     - fpc-limit-cycle (both cases)
   * - F3
     - The host puts the loop in OPEN at +10,000 and requests HOLD. When the
       spot arrives, HOLD goes to TRACK with the stale base of 0 and the
       mirror slews 10,000 LSB off the spot.
     - Moderate
     - States and base are kept only for a hold entered by loss of signal
       from TRACK. Any other way into TRACK does the entry load.
     - test-fpc-hold-from-open, test-fpc-hold-from-scan
   * - F4
     - D goes from 64 to 128 with the dark offsets doubled. The commit lands
       with 40 samples of the next update summed under D = 64, which is
       then processed with the doubled offsets and turns dark. A D written
       directly can run the sample count past D and overflow the sums.
     - Moderate
     - D and the tick timeout belong to the loop set. A commit copies the
       shadow set to a pending set, the front takes the new D at its next
       update boundary and the engine the new set with the first tick
       accumulated under it. A second commit while one is pending is
       refused and flagged.
     - test-fpc-commit-mid-update, test-fpc-commit-at-update,
       test-fpc-commit-while-pending
   * - F5
     - A 64-entry seed table with one Newton-Raphson step leaves up to
       1.97 LSB before rounding. With all light in B and C the ratio is
       0x8002 against 0x8000, and any rounding pushes it past 2 LSB.
     - Moderate
     - 128 seeds of 12 bits, a reciprocal of 20 fraction bits and a rounded
       product, all fixed in the Centroid section.
     - test-fpc-model (every mantissa), test-fpc-cent, fpc-ratio,
       test-fpc-light-one-quadrant, test-fpc-light-two-quadrants
   * - F6
     - A dark tick was only the timeout tick, so a spot that drifts off
       while the detector keeps sampling never causes loss of signal.
     - Moderate
     - A tick is dark when its update is dark or it is a timeout tick, and
       loss of signal counts both.
     - test-fpc-los-samples-arriving, test-fpc-los-samples-stopped
   * - F7
     - With SCAN_DWELL below ACQ_N, or a ringing mirror, the spiral leaves
       the point nearest the spot before the acquisition count completes
       and can end in SCAN_FAIL with the spot inside the scan area.
     - Minor
     - The dwell count pauses while the acquisition count is above zero,
       and the Modes section relates SCAN_DWELL to the mirror's settling
       time.
     - fpc-acquisition (four spot positions and dwells),
       test-fpc-scan-dwell-below-acq
   * - F8
     - The offload update rounded down, so with OFF_K = 8 and 4 fraction
       bits a step from 0 to 100 stalled up to 15.9 LSB low.
     - Minor
     - The shifted difference is rounded and the state has 16 fraction
       bits, more than the largest OFF_K of 15.
     - test-fpc-model (steps up and down at every OFF_K),
       test-fpc-open-offload

The faults in the following table were found while the controller was
designed and verified.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F9
     - The Control Law section wrote the anti-windup flags only on law
       updates, and the Drive Stage section took them from the last word
       issued on any tick, so the model and the RTL could differ after a
       dark or HOLD tick (seen in test-fpc-random-3).
     - Moderate
     - The flags are those of the last law update, and the TRACK entry
       load and both resets clear them. RTL, model and chapter agree.
     - test-fpc-random-3, test-fpc-law
   * - F10
     - With D = 1 taken at a timeout tick, a sample in the timeout cycle
       would complete a second update in the cycle of the timeout tick.
     - Minor
     - That sample is discarded, as the Updates and Ticks section states.
     - test-fpc-timeout-at-limit, test-fpc-model
   * - F11
     - The first reference controller moved its PI pole to 15 Hz and left
       that section unmarked, so neither the deadband nor the anti-windup
       rule held it. The loop hunted at half an LSB of deadband and needed
       392 updates to recover from a held limit, reaching the opposite
       limit.
     - Moderate
     - Two true integrators, both marked, a lead, and a notch whose zeros
       cancel the 2 kHz resonance with its poles at 4 kHz.
     - fpc-limit-cycle, fpc-antiwindup, fpc-rejection, test-fpc-ref
