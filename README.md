# Cannes-SCPPM

Cannes-SCPPM is a burst demodulator and iterative serially concatenated PPM
(SCPPM) decoder for photon-counting optical crosslinks, written in
SystemVerilog. It runs on one 333 MHz clock, takes 8 slots a cycle
(2.664 Gslot/s), handles PPM orders 16 to 128 with a quarter-symbol guard
time and code rates 1/3, 1/2 and 2/3, and decodes 16,800-bit codewords with up
to 8 iterations. Information bits leave on a 64-bit AXI4-Stream, one record
per codeword, and the host sees a 32-bit AXI4-Lite register port.

```
 i_fe_* --+--> cpd_ingest --beats--+--> cpd_cwbuf --counts--> cpd_inner <--> LLR memory <--> cpd_outer
          |        ^ NCO           +--> cpd_track                 ^ metric table                  | decisions
          |        +---------------+    (NCO, loop, lock)         |                               v
          |                        +--> cpd_chest ----------------+                    decision buffers
          +--> cpd_acq (fold, sync) --> NCO preset                  cpd_ctl: burst FSM, records,
                                                                    AXI4-Lite, AXI4-Stream
```

## Features

- Up to 8 detection events a cycle with 20-bit timestamps, slot assignment
  against a 32-bit NCO, 4-bit saturating counts and guard dropping.
- Acquisition over 9 rate hypotheses within ±50 ppm, sync marker
  correlation, and a second-order decision-directed early-late loop with a
  gain schedule, lock and loss of signal. Forced timing from the host.
- Per-codeword ns and nb estimates and a 16-entry channel metric table
  without a divider.
- Four half-buffers of slot counts, so bursts of a new mode can follow with
  no gap, and header decoding with single-error correction.
- Inner and outer SISOs with 16 window engines each, max-log-MAP with a
  correction table, next-iteration initialization, interleaver addresses
  generated on the fly, CRC-32 early stopping.
- Build parameters EN_ACQ (default 1) and MAX_M (128 or 64, default 128).

The datasheet is in `doc/` (reStructuredText, `doc/index.rst`), with the
ports and registers in `doc/interface.rst` and the review findings in
`doc/design_review.rst`. The C register header is `sw/cpd_regs.h`.

## Release 1.0

This is release 1.0 of the decoder with the first companion block, the
fine-pointing controller. Both have every feature listed, and the figures
of the specification are given under Measured results and in the
controller's section with the make target that gave each. The misses are
listed with their best figures under Known issues: the tracking error in 21
of 360 runs at 1 ppm/s, the top-level test of the synthesized decoder,
which has not passed, the CI time on 2 cores, and the layouts named under
Layout. No known issue is a data corruption or a hang of either
block in its specified operating range.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | One folder a unit with its `.f` list, `rtl/cpd_top.f` for the whole design |
| `dv/model/` | Bit-true Python model, floating-point reference and FER run |
| `dv/tb/` | Top-level testbench: front-end BFM, AXI4-Lite master, AXI4-Stream sink, scoreboard |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Top-level scenarios |
| `dv/formal/` | SymbiYosys harnesses: interleaver, count and decision buffer ownership, record order, progress bounds |
| `dv/mutants/` | Mutant table and scripts |
| `syn/` | Flow configuration, SDC, layout wrappers of replicated elements, report scripts |
| `dv/netlist/` | Reset-X check and top-level shell for gate netlists |

## Testing

The test command is `bash .ci/run`. It installs the packages it needs and
runs the steps below, ending with one line `N passed, N failed`. Every
simulator starts from random flop and RAM contents, with a fixed seed drawn
from the test name (`dv/bin/simrun`). Tests listed in
`dv/known_failures.txt` run and are reported with their reason, but do not
fail CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, MAX_M=64 and EN_ACQ=0 builds |
| `make test` | Model self-tests, unit tests and top-level scenarios (`TEST_JOBS=N` runs test families side by side) |
| `make coverage` | Line and branch figures per unit and the test plan's cover points, from the data `make test` left behind |
| `make elab` | Yosys elaboration of each build, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of ownership, record order and progress bounds, and the interleaver proof |
| `make mutants` | Mutants of the units listed in `dv/mutants/ci_units.txt` |

Targets outside CI: `make fer` (accuracy, about 30 minutes),
`make acq-acceptance` (all 200 bursts, 200 background-only runs and the
80-case watch set), `make track-acceptance` (12 cases at 20 seeds each, the
short bursts through acquisition at M=16 and M=128 at 100; `TRA_SEEDS`,
`TRA_MORE` and `TRA_MORE_SEEDS` set them),
`make top-macros` (a top-level scenario on the RAM macro mapping),
`make top-random` (constrained-random top-level scenarios from a list of
seeds and one of three draws, eight of which run in CI as `test-top-rand-*`,
`test-top-rand2-*` and `test-top-rand3-*`),
`make top-burst-end` (drawn cases of a burst after a burst's end through
acquisition, from a list of seeds in `BURST_END_SEEDS`),
`make equiv MODULE=<name> BASE=<commit>` (Yosys equivalence of one module
against an earlier commit), `RAM_RDW=new` or `RAM_RDW=x` with its own
`BUILD_DIR` (every bench on the RAM macro models with write-through or
random read-during-write),
`make synth`, `make pnr` and the netlist checks (`make netlist-xcheck`,
`make netlist-test-top`). CI runs fixed subsets of the two acceptance runs
instead: `test-acq-accept-subset` (seeds 1 to 8 of both sets), eight
`test-acq-pay_*` and `test-acq-trunc_*` cases of the watch set,
`test-track-accept-subset` and `test-track-accept-m128`. No test moved out
of CI. `make regress` runs the full sets of which CI runs these parts
(`acq-acceptance`, `track-acceptance` and `top-random` for each of the three
draws), and the release runs it.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, ccache, Python 3 with NumPy and SciPy, Icarus Verilog for the netlist checks,
and the OpenROAD flow scripts for synthesis and layout.

### CI time

CI must finish within 120 minutes on any machine of the project, which may
have 2 cores. The aim is 90 minutes on 2 cores and about 30 minutes on 8.
Nearly all of the run is CPU time of the test and mutant steps, so the
figures below are CPU seconds (user and system).

The largest items were measured one at a time for this release, on the
shared 8-core machine at a load average of 5 to 19 from other work. They are
listed below.

| Item | CPU time | Measured with |
|---|---|---|
| One top-level simulator, default build (103 MB of C++) | 723 s | `make build/top/sim_default/cpd_tb_top SIM_JOBS=2` |
| Top-level run of `m16-forced` (44,800 cycles), and its model | 51 s, 7 s | `test-top-m16-forced` steps, one at a time |
| Inner decoder bench without coverage counters | 240 s | `make build/inner/tb/cpd_inner_tb SIM_COVFLAGS=` |
| One inner decoder case, `m16_easy` and `m128_easy` | 4 s, 14 s | `dv/bin/simrun` on that bench |
| Cases of the outer and inner benches from the model | 10 s, 17 s | `make outer-cases`, `make build/inner/cases/written` |
| Mutant rows 25 (cpd_inner_ext), 12 (cpd_seq) and 14 (cpd_ctl_regs) | 241 s, 71 s, 47 s | `dv/mutants/run.py --id` |

The top-level simulator evaluates about 880 cycles a CPU-second, and a
profile of the `m16-forced` run spends nearly all of it in the clocked logic
of the design, so a scenario costs in proportion to its cycles. In the last
full run on 8 cores (`dv/test_times.txt`), the test step took 12,975 s:
3,983 s in the three top-level targets that also build the simulators
(`acceptance1`, `maxm64-modes` and `noacq-forced`), 5,814 s in the other 73
top-level targets and 3,178 s in the 98 unit and model targets. The
`test-inner` and `test-inner-max64` targets took 698 s and 525 s, most of
it in their builds with coverage counters on all 16 engines.

The following changes were made to cut the CPU time:

- The outer-phase cases are written once and again only when the model
  changes, instead of by each of `test-outer`, `test-dec` and
  `test-dec-seeds`.
- The MAX_M=64 inner bench is built without coverage counters. MAX_M
  changes only sizes in the inner decoder, whose lines `test-inner` counts.
- A mutant row copies the model cases of the build folder instead of
  writing them again.

The following were tried or considered and left as they were:

- No top-level scenario is shortened. `acceptance1` keeps its two
  20-codeword bursts, the `lastbeat-m16-live` pair needs its 25 codewords
  to meet the fold epoch, and the length of the `acq-long` scenarios is
  what they test. `mode-change-128-16` and `-64-16` check three M=16
  codewords against the transient latency bounds and two against the steady
  bound. One of the two could go, which would save about 12 s each.
- Keeping the engine submodules out of inlining (Verilator `no_inline`)
  built the inner bench only 4% cheaper, because Verilator still emits the
  code of each instance separately. The top-level simulator built that way
  ran `m16-forced` in the same time.
- A mutant row takes little more than the run-time library from the
  compiler cache, because the mutated module is inlined into its parents
  and changes most C++ files of the bench (3 of 10 compiles hit in row 25).

A `.ci/run` of this release limited to 2 cores (`taskset -c 0,1`) was
started on the shared machine at a load average of 17.9 from other work,
which fell to about 11 during the run. Lint passed. After 80 minutes its
test step had passed 97 of the 185 targets, none had failed, and they had
taken 9,225 s of CPU time. The run was still going when these figures
were taken. In that run the three targets that build the top-level
simulators took 1,243 s (`acceptance1`), 909 s (`maxm64-modes`) and 784 s
(`noacq-forced`), and `test-inner-max64` took 257 s. Of the other 88
targets, 77 took 2,582 s in the previous run, and 11 are newer than it (the
`lastbeat` and `acq-header-maxm-128` scenarios, of 1 to 25 codewords). The
test step alone therefore needs over 12,000 s of CPU time, which is over 100
minutes on 2 cores, and the changes above save about 400 s of it. With the
mutant step, a whole run stays near or over the 120-minute limit on 2 cores
and well over the 90-minute aim. A whole run was neither measured on an
idle 2-core machine nor repeated on 8 cores for this release.

The last full run on 8 cores ran on the final code, on the same shared
machine beside two layouts, and took 1,458 s: lint 31 s, test 1,089 s
(288 passed, 0 failed, 7 jobs, 6,542 s of CPU time), coverage 4 s, elab
35 s, formal 49 s and mutants 246 s (43 killed, 2 proved equivalent, 2
waived, 1,185 s of CPU time). An earlier run of the same session took
6,634 s of CPU time in its test step, about half of the 12,778 s of the
run before this session, which had more load beside it. The cause of the
difference was not analyzed, and no run on 2 cores was made in this
session.

## Measured results

The figures below were measured with the make target named beside each.
Accuracy figures are 10·log10(ns) at nb = 0.05 per slot.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decoder occupancy, M=16 rate 2/3, 8 iterations | at most 90% | 83.3% | `make test-top-acceptance1` |
| Last slot to last output bit, M=16 rate 2/3 | at most 10,500 cycles | 9,403 worst, 9,367 mean | `make test-top-acceptance1` |
| Input stalls, lost or duplicated codewords (40 codewords, backpressure) | none | none | `make test-top-acceptance1` |
| Inner phase at M = 16, 32, 64, 128 | | 346, 539, 923, 1,563 cycles | `make test-inner` |
| Outer phase at rate 1/3, 1/2, 2/3 | | 398, 590, 750 cycles | `make test-outer` |
| Required ns at FER 1e-2, M=16 rate 2/3 | bit-true within 0.3 dB of float | 3.056 dB against 2.981 dB, gap 0.074 dB | `make fer` |
| Required ns at FER 1e-2, M=64 rate 1/2 | bit-true within 0.3 dB of float | 1.967 dB against 1.924 dB, gap 0.044 dB | `make fer` |
| Acquisition within the preamble, ns=2, nb=0.05, ±50 ppm | at least 198 of 200 | 200 of 200 (RTL) | `make acq-acceptance` |
| False syncs in background-only bursts | at most 1 of 200 | 0 of 200 | `make acq-acceptance` |
| New-preamble watch set (M = 16 to 128, ns = 1 to 12, nb = 0.05 and 0.2) | no false watch, every new burst found | 80 of 80 cases | `make acq-acceptance` |
| RMS slot-phase error from the first symbol with o_lock set to the end of the burst, 1 ppm/s drift, 8 cases at 20 seeds and the short bursts through acquisition at M=16 and M=128 at 100 | at most 0.03 slot | 339 of 360 runs within, no slip, mean 0.0120 to 0.0236 a case, worst 0.0576 (shortacq128, seed 19) | `make track-acceptance` |
| Setup and hold slack of the joined cpd_top at 3.0 ns, slow and fast corners, before placement, no path excluded | no negative slack | +860.2 ps setup, +1.4 ps hold (fast corner); soft reset and i_rst_n paths at least +1,535.1 ps setup and +43.7 ps hold | `make synth-top` |
| Unit layouts at 3.0 ns, both corners | no negative slack, every net routed, no DRC | 13 layouts clean | `make pnr`, `make pnr-report` |

The stress cases of `make track-acceptance` run at drifts thousands of
times the 1 ppm/s of the target. They must not slip, and their figures are
given apart below, without a limit, over the same window as the target
runs.

| Stress case | Drift | Seeds | Mean | Worst | Runs above 0.03 slot | Make target |
|---|---|---|---|---|---|---|
| stress16, M=16, forced | 10⁴ ppm/s | 20 | 0.0125 | 0.0192 (seed 10) | 0 | `make track-acceptance` |
| stress128, M=128, through acquisition | 2·10³ ppm/s | 20 | 0.0222 | 0.0345 (seed 6) | 1 | `make track-acceptance` |

The tracking and acquisition figures were measured on the release RTL with
the gain schedule restarted at header symbol 0 after an acquisition preset.
`make track-acceptance` ran on the acquisition rules before their last
revision (the watch fold restarted when its burst ends, the sync threshold
from G). Its cases through acquisition (acq16, acq128, stress128,
shortacq16 and shortacq128, 260 runs) were run again on the final RTL with
the script of that target and gave the same figure in every run.
`make acq-acceptance` ran with the 3 jobs of its rule on the units it
drives (cpd_acq, cpd_ingest and cpd_track), with the watch fold restarted
as the search when its burst ends and the sync threshold taken from
G = max(S − S1, S1), and gave the figures of the table above in 630 s. The
reference alone framed 199 of the 200 bursts. Two of the 40 new bursts of
the watch set came after a loss of signal had ended the cut burst, and the
search found them.

The FER run uses up to 600 codewords a point on a 0.1 dB grid and a
maximum-likelihood fit of the waterfall (`dv/model/fer.py`). It was not
rerun after the tracking and decision-buffer changes, which do not touch
the decoder arithmetic.

Coverage over the unit tests and the default-build top-level scenarios is
given below (`make coverage`, from the data of `make test`). The limits are
90% of lines and 90% of branches for the design. Most of the 23 lines
missed are `return` statements of functions, which Verilator counts as zero
even when they run. The line missed in cpd_acq is the load of the held
search outcome (detect_r and the registers beside it), which no CI run
reached after the last revision of the acquisition rules. Every cover
point of the test plan is hit; the verification chapter lists the test
that hits each. The figures are those of the last `.ci/run`.

| Unit | Lines | Branches |
|---|---|---|
| acq | 99.6% | 98.3% |
| chest | 100.0% | 100.0% |
| common | 100.0% | 100.0% |
| ctl | 97.2% | 98.2% |
| cwbuf | 97.0% | 100.0% |
| dec | 95.3% | 100.0% |
| ingest | 100.0% | 100.0% |
| inner | 98.5% | 97.3% |
| outer | 100.0% | 100.0% |
| top | 100.0% | 100.0% |
| track | 100.0% | 99.2% |
| Design | 98.6% | 99.1% |

`make formal` runs the proofs and bounded checks below. Every one passes.

| Proof | What it shows | Mode | Depth |
|---|---|---|---|
| cwbuf-own | Half-buffer ownership and ring order in cpd_cwbuf | induction | k = 6 |
| ctl-order | One record for every accepted codeword, in order, across drop, truncation and soft reset | induction | k = 2 |
| ctl-axil | Every AXI4-Lite request answered within its bound | induction | k = 4 |
| take | A full half-buffer with a free decision buffer and an idle decoder taken within its bound | induction | k = 2 |
| dbuf-own | The decision buffer written is never the one read | induction | k = 4 |
| pi-n60, pi-n120 | Interleaver permutation at N = 60 and 120 | bounded | 40 |
| inner-alpha | Mutant row 7 equivalent to the design (see known issues) | induction | k = 14 |
| ingest-slots | Four cpd_ingest slot assertions and a_beat_aligned, with cpd_track and a free loop stand-in | induction | k = 3 |
| ingest-pack | Beat packer buffer bound and guard order in cpd_ingest_pack | bounded | 14 |

`make mutants` runs every row of the mutant table, each a deliberate test
bug applied to a copy of the tree, against its unit's tests. The final
state of the table is given in Testing.

### Synthesis

cpd_top is synthesized bottom-up with the stock ASAP7 flow before placement,
3.0 ns clock, and timed at the slow (WC) and fast (BC) corners
(`make synth-top`). One run of the whole design does not fit this machine,
because the front end gives each of the 16 inner engines its own copy and
the run needs more than 8 GB and three hours. Each unit is therefore
synthesized on its own at its default parameters, which are those of
cpd_top (MAX_M = 128, EN_ACQ = 1). cpd_inner is synthesized with its
engines as black boxes, and the engine once for each distinct behaviour
that ENGINE selects (ENGINE = 0, 1, 2 and 15 stand for all 16). The small
units are flattened, and cpd_cwbuf, cpd_acq, cpd_outer and cpd_llrmem keep
their module hierarchy. The top level is synthesized with every unit as a
black box.

`syn/stitch.py` joins the netlists into one hierarchical netlist. It drops
the parameter lists of the black-box instances, points each engine instance
at its variant, and fails on a module that is defined twice, missing or
never used. Yosys then checks every connection between the netlists
(`hierarchy -check`, where a resized port also fails), and OpenSTA times the
joined netlist with `syn/cpd.sdc`, so paths between units are timed. Logic is
not optimized across unit boundaries. The joined netlist is left at
`build/syn/cpd_top/results/asap7/cpd_top/base/1_2_yosys.v`, where the netlist
checks read it. `SYN_JOBS` (default 2) sets how many unit runs go side by
side.

No path is excluded from timing. Every run reports, at each corner, the
worst setup and hold slack of the paths into the soft reset copies, of the
paths from each copy to its loads, of the paths from i_rst_n, and in
cpd_ctl and cpd_top of the paths from i_rst_n to the AXI4-Lite ready and
valid outputs (`syn/sta.tcl`, section reset). A run fails on a missing
section or group.

The runs gave the figures below on the current RTL. Time and peak memory
are those of Yosys, except for the joined cpd_top, where they are those of
OpenSTA. The unit runs went three to five side by side on a machine shared
with layouts and test runs. cpd_acq was synthesized again after the last
revision of its rules, and the join and its timing were repeated with it.
Every timed run meets 3.0 ns at both corners, with no negative hold slack.
Hold is timed without a clock tree and before hold repair.

| Run | Cells | Flops | Macros | Time (s) | Peak memory (MB) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|---|---|---|---|---|---|---|---|---|---|
| cpd_ingest | 10,599 | 931 | | 59 | 186 | +1,672.8 | +32.6 | +2,231.6 | +36.7 |
| cpd_track | 8,389 | 987 | | 30 | 176 | +1,506.8 | +32.6 | +1,789.4 | +42.1 |
| cpd_acq | 126,355 | 11,151 | | 2,107 | 1,065 | +1,068.7 | +32.6 | +1,762.8 | +36.7 |
| cpd_chest | 9,696 | 614 | | 42 | 178 | +1,798.3 | +58.2 | +2,124.6 | +43.2 |
| cpd_cwbuf | 74,667 | 3,366 | 384 fakeram7_128x64 | 114 | 264 | +860.2 | +51.2 | +2,082.0 | +37.8 |
| cpd_inner, engines as black boxes | 32,712 | | 46 fakeregfile_32x46 | 86 | 239 | not timed alone | | | |
| cpd_inner_engine, ENGINE = 0 | 58,759 | 7,055 | | 247 | 468 | +1,473.1 | +32.6 | +1,964.6 | +36.7 |
| cpd_inner_engine, ENGINE = 1 (odd engines) | 59,711 | 7,055 | | 240 | 449 | +1,495.2 | +32.6 | +1,967.6 | +36.7 |
| cpd_inner_engine, ENGINE = 2 (even engines) | 57,777 | 7,055 | | 277 | 468 | +1,486.6 | +32.6 | +1,967.1 | +36.7 |
| cpd_inner_engine, ENGINE = 15 | 57,728 | 7,055 | | 296 | 467 | +1,504.2 | +32.6 | +1,976.1 | +36.7 |
| cpd_outer | 481,601 | 75,903 | | 1,090 | 1,099 | +1,405.7 | +58.2 | +1,986.9 | +36.7 |
| cpd_dbuf | 8,006 | 539 | 6 fakeregfile_64x64 | 30 | 176 | +1,123.3 | +58.2 | +1,774.6 | +13.2 |
| cpd_seq | 1,749 | 378 | | 4 | 161 | +1,582.8 | +54.2 | +1,693.8 | +44.1 |
| cpd_llrmem | 585,182 | 101,952 | | 996 | 946 | +1,761.2 | +75.0 | +2,087.2 | +37.2 |
| cpd_ctl | 12,058 | 1,935 | | 29 | 181 | +1,438.3 | +51.2 | +1,626.2 | +36.7 |
| cpd_top, units as black boxes | 12 | | | 5 | 173 | not timed alone | | | |
| cpd_top, joined | 2,289,902 | 313,267 | 436 | 362 | 10,403 | +860.2 | +32.6 | +1,671.8 | +1.4 |

The worst setup path of the joined cpd_top is the same one as in cpd_cwbuf.
The reset paths of the joined cpd_top are given in the table below. The
soft reset has 26 copies, one in cpd_ctl, one at the boundary of each unit
it resets and one in each inner engine. The paths into the copies include
the next state of the soft reset, which cpd_ctl decodes from the AXI4-Lite
write in the cycle in which it is accepted and which crosses the block to
every copy.

| Paths | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|---|---|---|---|---|
| Into the soft reset copies | +1,884.2 | +58.2 | +2,154.6 | +53.8 |
| From the soft reset copies to their loads | +2,188.1 | +131.2 | +2,605.7 | +61.2 |
| From i_rst_n | +1,535.1 | +43.7 | +1,671.8 | +47.8 |
| From i_rst_n to the AXI4-Lite ready and valid outputs | +1,535.1 | +106.6 | +1,671.8 | +78.4 |

The worst path leaving each unit at the slow corner is given in the table
below.

| From | To | Worst setup slack (ps) |
|---|---|---|
| cpd_seq, CRC rate register | cpd_dbuf, register file read address | +1,582 |
| cpd_track, NCO | cpd_acq, sync marker search | +1,549 |
| cpd_ctl, from i_rst_n | AXI4-Lite write response valid | +1,535 |
| cpd_outer, decision word | cpd_dbuf, register file read address | +1,674 |
| cpd_acq, preset | cpd_track, loop integral | +2,158 |
| cpd_dbuf, CRC done | cpd_cwbuf, half-buffer state | +2,216 |
| cpd_inner, schedule done | cpd_cwbuf, half-buffer state | +2,232 |
| cpd_ingest, slot count | cpd_track, loop | +2,241 |
| cpd_cwbuf, descriptor pointer | cpd_cwbuf, descriptor, through a unit output | +2,254 |
| cpd_chest, estimate valid | cpd_cwbuf, descriptor | +2,631 |
| cpd_llrmem, read data | cpd_inner, engine write-back data | +2,635 |

Storage against the plan's budget is given below.

| Memory | Budget (bits) | As built (bits) |
|---|---|---|
| Count buffers | 2,457,600 | 2,457,600 in 64 RAMs of 300 x 128 |
| LLR memory | 100,800 | 100,800 in 96 lane RAMs of 175 x 6, flops |
| Decision buffers | 22,400 | 22,400 in 2 RAMs of 175 x 64 (6 fakeregfile_64x64) |
| Window buffers and boundary metrics | about 140,000 | about 124,000 from the RTL (outer 59,712 in flops, inner 64,512 in shared RAMs), plus the inner boundary metrics |
| Fold bins | about 7,200 | 9 x 80 bins in registers, not measured |

### Layout

The design is past 40,000 cells, so `make pnr LAYOUT=<name>` lays it out
unit by unit from `syn/config.mk` and `syn/cpd.sdc`: cpd_ingest, cpd_track,
cpd_chest, cpd_seq, cpd_ctl and cpd_dbuf whole, and the replicated elements
through wrappers in `syn/`: one outer engine with its schedule
(`cpd_pnr_outer`), one LLR memory bank of six lane RAMs with its select
(`cpd_pnr_llr_bank`), one count-buffer bank with its macros and port select
(`cpd_pnr_cw_bank`) and one rate hypothesis of the acquisition fold
(`cpd_pnr_acq_fold`). One inner engine is about 62,000 cells, so its blocks
are laid out alone: the forward or backward branch metric block
(`cpd_inner_branch`), the recursion block (`cpd_inner_recur`) and the
extrinsic block (`cpd_inner_ext`). The wrappers instantiate the same
schedule modules as cpd_inner and cpd_outer. Paths between units, and
between an element and its neighbours, are covered only by the timing of
the joined synthesis netlist above, before placement. Hold repair after
clock tree synthesis runs from `syn/pnr_hold.tcl` with no cap on the
buffers it adds, and the cpd_dbuf layout repairs to a hold margin of 20 ps.
`make pnr-report` prints cells, area, utilization, setup and hold slack at
both corners, unrouted nets and DRC count of each layout.

The finished layouts are listed below (`make pnr LAYOUT=<name>`, then
`make pnr-report`). Slack is in picoseconds.

| Layout | Cells | Area (µm²) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted | DRC |
|---|---|---|---|---|---|---|---|---|---|
| cpd_seq | 2,242 | 298 | 0.47 | +1,472.1 | +9.4 | +1,641.9 | +26.6 | 0 | 0 |
| cpd_chest | 9,236 | 1,152 | 0.40 | +1,357.1 | +24.5 | +2,174.7 | +26.5 | 0 | 0 |
| cpd_ctl | 13,057 | 1,759 | 0.43 | +1,113.2 | +30.2 | +1,492.5 | +25.4 | 0 | 0 |
| cpd_track | 9,542 | 1,205 | 0.45 | +1,349.9 | +16.4 | +1,751.3 | +19.3 | 0 | 0 |
| cpd_ingest | 11,866 | 1,473 | 0.44 | +1,396.9 | +40.3 | +2,132.4 | +26.2 | 0 | 0 |
| cpd_pnr_acq_fold | 12,160 | 1,597 | 0.41 | +1,458.7 | +31.4 | +1,651.9 | +25.1 | 0 | 0 |
| cpd_inner_recur | 1,054 | 137 | 0.43 | +540.8 | +8.2 | +1,238.1 | +28.4 | 0 | 0 |
| cpd_inner_branch | 8,917 | 1,181 | 0.42 | +1,518.6 | +22.8 | +2,018.6 | +23.0 | 0 | 0 |
| cpd_dbuf (6 macros) | 9,488 | 2,488 | 0.42 | +864.8 | +70.5 | +1,690.5 | +19.3 | 0 | 0 |
| cpd_pnr_cw_bank (6 macros) | 2,783 | 2,477 | 0.43 | +2,065.1 | +79.2 | +2,226.1 | +10.6 | 0 | 0 |
| cpd_pnr_outer | 29,487 | 4,129 | 0.41 | +1,213.7 | +63.0 | +2,174.6 | +30.6 | 0 | 0 |
| cpd_pnr_llr_bank | 35,158 | 5,160 | 0.42 | +1,181.4 | +62.6 | +1,794.6 | +26.8 | 0 | 0 |
| cpd_inner_ext | 28,131 | 3,415 | 0.41 | +1,142.5 | +82.1 | +1,848.8 | +44.3 | 0 | 0 |

cpd_seq, cpd_ctl, cpd_chest, cpd_track, cpd_ingest, cpd_dbuf and
cpd_pnr_outer were laid out again from the current RTL, with the soft reset
copy at their boundary (9, 68, 23, 20, 31, 35 and 82 minutes, two or three
at a time beside the joined synthesis and CI runs, cpd_pnr_outer with three
routing threads). The
count-buffer bank missed hold at the
fast corner by 8.1 ps in the previous release, because its repair ran on
placement parasitics at the slow corner only. Its layout now repairs to a
hold margin of 20 ps, as cpd_dbuf does, and meets hold at both corners
(37 minutes). cpd_dbuf, which failed in clock tree synthesis in the last
release after about 10,000 hold buffers on its input ports, is clean since
it reads the engines' held decision words instead of keeping its own copy
(design review row 30).

cpd_pnr_llr_bank was laid out from the release RTL before the shared
definitions moved into the packages. Its first run, with one routing
thread, was stopped in the first pass of detailed routing, and the second
used four threads and took 201 minutes, with about 12 GB at the peak of
detailed routing.

cpd_inner_ext, whose first run was still in detailed routing with one
thread when the previous session ended, finished clean on its second run
with three routing threads (173 minutes, about 8 GB in detailed routing).
Its source and the package constants it reads are those of the current
RTL. The registers between decoder units and the soft reset copy changed
the inner engine and schedule, so the layouts of the inner engine's branch
and recursion blocks are of the RTL before them (cpd_inner_branch and
cpd_inner_recur themselves are unchanged). cpd_pnr_acq_fold, cpd_pnr_cw_bank
and cpd_pnr_llr_bank hold no soft reset and were not laid out again.

### Netlist checks

`make netlist-xcheck LAYOUT=<name>` and `make netlist-xcheck-top` run a gate
netlist in Icarus from unknown initial state and fail if any control output
is unknown after reset. Before Icarus reads the netlist,
`dv/netlist/cell_inline.py` rewrites each combinational ASAP7 cell as a table
primitive that lists the output of the cell's own gate network for every 0,
1 and X input, and expands each flop into the primitives of its PDK model.
On the synthesized inner engine the rewritten and the original netlist gave
the same four-state output traces over 300 cycles of random inputs with X
and Z injected. The check passed on the cpd_seq routed netlist and on the
synthesized cpd_chest, cpd_ctl, cpd_pnr_outer and cpd_pnr_inner netlists
before the rewrite was added, and on the synthesized cpd_inner_engine
after it.

`make netlist-test-top` runs the netlist-m16 scenario (one M=16 codeword at
rate 2/3, checked against the model) in Verilator from random initial state,
with the synthesized cpd_top behind the shell in `dv/netlist`. The bench
takes an empty cover module, because the cover points probe nets that the
netlist does not keep, and two-state flop and latch models in place of the
PDK's, whose table primitives Verilator evaluates on every change of a
flop's data input. Every kept module of 20,000 cells or more
(`NETLIST_HIER_CELLS`) is verilated and compiled as a hierarchical block,
from a control file that `dv/netlist/hier_blocks.py` generates from the
netlist's module list, so that no single step holds the whole netlist.
`NETLIST_JOBS` sets the parallel jobs (2 by default), and
`NETLIST_CASE=m16-forced` runs the three-codeword scenario instead.

The costs were measured on the synthesized cpd_inner_engine (64,226 cells)
on the shared machine. The Icarus X check with the rewritten cells took
5.7 s of CPU time and 232 MB to compile and 3.0 s and 64 MB to run, against
11.3 s and 691 MB to compile with the PDK cell modules. The hierarchical
Verilator build with two-state flops and C++ at -O0 took 470 s of CPU time
at a peak of 2.51 GB and runs 0.27 ms a cycle, where a flat build took
509 s at 2.48 GB in one process. A flat Verilator build of cpd_top would need about 60 GB in one process.

`make netlist-xcheck-top` passed on the joined netlist of the current
`make synth-top` (2,289,902 cells). From unknown initial state, none of the
10 control outputs of cpd_top (the AXI4-Lite ready, valid and response
outputs and the AXI4-Stream valid, last and user outputs) was unknown in
the 64 cycles after 16 to 19 cycles of reset. The run took 188 s.

`make netlist-test-top` has not passed on the joined netlist (see Known
issues). Engines of one variant share a module, so the netlist holds
1,585,705 distinct cells in 217 modules, 27 of them at 20,000 cells or
more. Scaled from the inner engine, the hierarchical build needs about
11,600 s of CPU time. One run with `NETLIST_JOBS=4`, beside a CI run and
two layouts, was ended by the out-of-memory killer in Verilator's first
pass over the whole netlist, at 16.4 GB after 302 s of CPU time, before any
block was compiled. The first pass therefore needs more than 16 GB even
though each block is compiled on its own.

## Fine-pointing controller

The fine-pointing controller is a companion block, used alone, that drives
a two-axis fast-steering mirror from quadrant-detector centroids. Its top
level is `cpd_fpc_top` (`rtl/fpc/fpc.f`), with the datasheet chapters in
`doc/fpc/` and the C register header `sw/cpd_fpc_regs.h`. It shares only the
AXI4-Lite slave and the RAM wrapper with the decoder and runs on the same
333 MHz clock.

```
 i_qd_* --> cpd_fpc_front --tick--> cpd_fpc_cent --ex,ey--> cpd_fpc_law --drive--> cpd_fpc_out --> o_fsm_*, o_off_*, o_tlm_*
            (sums, timeout)          (dark offsets,          (setpoint, matrix,        (DAC words, offload,
                                      reciprocal, ratios)     biquads, drive stage)     telemetry FIFO)
                                           |                      ^
                                           +---> cpd_fpc_mode ----+  IDLE OPEN SCAN TRACK HOLD, engine steps
                                     cpd_fpc_regs: AXI4-Lite, loop sets, commit, status, counters, statistics
```

- Four 16-bit quadrant intensities a cycle at most, summed over D = 1 to
  4,096 samples into updates, with a tick timeout for a silent sensor and
  overruns counted.
- Dark offsets, sum and differences, and Q1.15 ratios from a 128-seed
  reciprocal with one Newton-Raphson step, without a divider.
- Per axis: setpoint, 2x2 matrix, four direct-form-I biquad sections with
  per-section shifts, bypass and integrator flags, anti-windup and an
  integrator deadband, on one pipelined multiply-accumulate per axis.
- One drive stage for every mode, slew bound first and clamp last.
- IDLE, OPEN, SCAN (square spiral with a dwell that pauses during
  acquisition), TRACK and HOLD, with loss of signal on dark ticks of both
  kinds.
- Loop parameters in shadow, pending and active sets, so that every update
  is accumulated and processed under one set.
- DAC words in two's complement or offset binary, a rounded offload filter
  with decimated output, and telemetry records of two 64-bit beats on an
  AXI4-Stream with a FIFO of 8 records.

The figures below were measured with the make target named beside each.
The closed-loop figures use the reference controller
(`dv/tests/cases/fpc/ref_controller.json`, generated by
`tools/gen_fpc_ref.py` with SciPy) on the testbench's plant: a mirror with a
2 kHz resonance and damping ratio 0.1, a Gaussian spot, shot and electronic
noise, at 40 kHz updates presented every 128 cycles.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Update rate, all sections in use | an update every 128 cycles, no overrun | 2,000 of 2,000 updates, no overrun | `make fpc-rate` |
| Last sample to drive words | at most 64 cycles | 60 cycles | `make fpc-latency` |
| Ratio, Σ from the floor to full scale | within 2 LSB | 1.0 LSB at most (RTL, 624 updates); 1.0 LSB over every mantissa (model) | `make fpc-ratio`, `make test-fpc-model` |
| Disturbance rejection, 10 Hz | at least 40 dB | 65.9 dB | `make fpc-rejection` |
| Disturbance rejection, 100 Hz | at least 20 dB | 26.0 dB | `make fpc-rejection` |
| No limit cycle, deadband of half a drive LSB | constant within 500 updates | constant in all 5 setpoint segments | `make fpc-limit-cycle` |
| No limit cycle, no deadband | within 1 LSB peak to peak | 1 LSB | `make fpc-limit-cycle` |
| Anti-windup after 10,000 updates at a limit | within 1% in 200 updates, opposite limit not reached | 97 updates, opposite limit not reached | `make fpc-antiwindup` |
| Acquisition from SCAN, 4 spot positions and dwells | TRACK at the nearest point plus ACQ_N, settled within 200 updates | TRACK 11 to 12 ticks after the mirror reached the point (ACQ_N = 4), settled after 96 to 97 updates | `make fpc-acquisition` |
| Bit-exactness against the model, open and closed loop | every output equal | 0 mismatches in every `test-fpc-*` run | `make test` |

The controller's tests (`test-fpc-*`), its unit benches, the model's
self-tests, its proofs (`fpc-drive`, `fpc-tlm`, `fpc-mode`, `fpc-axil`) and
its 16 mutant rows (35 to 50) run in CI with the decoder's. The
verification chapter lists every test and cover point, and the proofs
chapter gives each proof's depth.

`make synth-fpc` synthesizes the whole block at the slow corner for 3.0 ns:
81,254 cells, 10,796 flops, 10,797 µm², worst setup slack +1,201.8 ps and
hold +67.7 ps before placement, in 920 s at 371 MB (measured on the RTL
before the anti-windup flags were cleared by the entry load, which gave the
same cell count in the layout's own synthesis). `make netlist-xcheck-fpc`
passes on that netlist (12 control outputs, none unknown after reset; 37 s
of CPU time, 284 MB), and `make netlist-test-fpc` runs the closed-loop
tracking case (801 ticks) on the synthesized netlist of the current RTL with
no mismatch against the model (build 250 s of CPU time at 1.4 GB, run 44 s).

The whole-block layout (`make pnr-fpc`, which is `make pnr
LAYOUT=cpd_fpc_top`, three routing threads) has not finished. Its one run
was still in detailed routing at the end of this release's work, after
about 2 hours 40 minutes on the shared machine beside the decoder layouts
and CI. After global routing it had 78,605 cells on 11,014 µm² at 41%
utilization, a worst setup slack of +695.8 ps at the slow corner with no
negative slack, and no hold violation left by the repair after global
routing. Its routed figures and the fast corner are not known. The block
is 81,254 cells after synthesis, past the 40,000 at which the decoder is
laid out unit by unit, and it was laid out whole because the controller's
closure asks for a whole-block layout.

## Known issues

Tests, proofs and mutants expected to fail are listed in
`dv/known_failures.txt`. The list below holds the misses, weaknesses and
unbuilt parts. No entry is a known data corruption or hang of the block in
its specified operating range.

- The tracking target is missed in 21 of the 360 runs at 1 ppm/s of
  `make track-acceptance`, with the RMS error taken from the first symbol
  with o_lock set to the end of the burst. The misses are 13 of the 100
  seeds of shortacq128, 3 of the 100 of shortacq16, 3 of the 20 of acq128
  and 2 of the 20 of ft128, and the worst run gives 0.0576 slot
  (shortacq128, seed 19). Every other case is within, at most 0.0257 slot.
  The error lies in the first symbols after lock, while the gain schedule
  narrows. Up to the gain write 1,500 symbols after the frame start these
  runs give 0.039 to 0.073 slot, and after it at most 0.035 slot. Through
  acquisition o_lock is set in the Sync field, 96 to 270 symbols ahead of
  the frame start, so the window also holds the Sync and header symbols at
  the wide shifts. No run slips and every run passes the loop check. Two
  attempts at the loop have been made. The gain schedule restarts in the
  Forced stage at header symbol 0 after a preset, which is in the RTL and
  in these figures. Other constants of the Payload stage were tried on a
  copy of the loop equations outside the project, were not taken into the
  RTL and have not been run over this window. The margin against a slip at
  M=128 through acquisition is known only from the 100 seeds of
  shortacq128.
- The synthesized cpd_top has not passed a top-level test, which is a
  miss after two attempts. In the previous release the netlist was lost
  with its build folder. In this one, the joined netlist was ready only
  after the layouts had held most of the machine's memory for three hours,
  and the one `make netlist-test-top` run was ended by the out-of-memory
  killer at 16.4 GB in Verilator's first pass over the whole netlist. The
  build is estimated at about 11,600 s of CPU time. The reset X check of
  the joined netlist of the current RTL passes (`make netlist-xcheck-top`).
  No third attempt was made on that netlist, which was ready late in the
  last session while layouts and test runs held most of the machine's
  memory.
- Paths between units are timed only before placement, at both corners,
  in the joined netlist of `make synth-top`, with no clock tree and no
  hold repair, so the fast-corner hold slack of +1.4 ps there is not a
  placed figure. Among these paths is the next state of the soft reset,
  which cpd_ctl decodes from the AXI4-Lite write in the cycle in which it
  is accepted and which reaches the 26 soft reset copies across the block
  (+1,884.2 ps setup before placement). The fan-out of each copy is timed
  in the layouts of the units laid out whole and of cpd_pnr_outer. The
  fan-out of the copies in cpd_inner, cpd_cwbuf and cpd_acq and in the
  inner engines is timed only in the joined netlist, because those units
  are laid out as elements or blocks that do not hold the copy.
- The soft reset copy is the same seven-line register in each of the ten
  modules that hold one, written out in each instead of one shared module,
  because the synthesis and layouts above were run on this form.
- Fine-pointing controller: the whole-block layout has not finished after
  one run (see Fine-pointing controller), the best figure being +695.8 ps
  of setup slack at the slow corner after global routing.
- Fine-pointing controller: `make fpc-limit-cycle` meets its figure at the
  setpoints of its case file. Closed-loop runs of the model at other
  setpoints, made outside the make targets while the reference controller
  was designed, hunt by 1 LSB in about 6 of 60 axis segments with the
  half-LSB deadband, because every drive step rings the mirror's resonance,
  which the notch cancels and the loop therefore does not damp.
- Fine-pointing controller: the bit-exact check compares o_irq only in the
  cycles the Fine-Pointing Controller chapter fixes. A status bit other than
  COMMIT_DONE and COMMIT_REFUSED is fixed only to be set by cycle t + 63,
  so its exact rise is not checked.
- Fine-pointing controller: the telemetry proof shows that a record's two
  beats come from one FIFO slot, not their contents, which the model check
  covers in simulation. Six harness checks have no concurrent twin in the
  RTL (listed in the proofs chapter), and the drive stage's cover run limits
  the targets to the given words.
- Fine-pointing controller: the tick timeout at its largest value
  (`test-fpc-cov-timeout-max`, in `make fpc-long`, outside `make test`)
  stops on its cycle limit with only 3 samples taken, so the case does not
  run as written. The timeout tick came in the specified cycle. The
  saturation of the 32-bit counters and the wrap of the tick number are not
  reached by any test. Verilator does not count a function's `return` arms,
  so 7 lines and 7 branches of the controller are shown as missed though
  they run.
- Fine-pointing controller: the acquisition cases use a detector window of
  1.2 sigma in the plant, so that Σ falls off the detector, and a slew
  bound of 32 LSB. The reference slew of 4,096 LSB with a scan step of 384
  LSB rings the mirror and was not tried for acquisition.
- The real macros' read-during-write behaviour is not known. No mapped RAM
  is read and written on one address in a cycle, which the inner RAMs and
  cpd_dbuf assert, and `test-dec`, `test-cwbuf`, `test-cwbuf-64`,
  `test-inner` and `test-top-m16-forced` pass with the macro models in
  their write-through and random options (`RAM_RDW=new` and `RAM_RDW=x`).
  `test-dec-rdw-new` keeps the decision buffers under write-through in
  `make test`. Collisions during a reset are not checked by the
  assertions.
- The watch set of `make acq-acceptance` is one fixed run a case, and its
  M=32, ns=12 cases never carry an event past a window's open slot. That
  path is tested only by `test-ingest-carry_sat` and `test-ingest-watch`.
- The constrained-random scenarios do not draw live acquisition. The third
  draw (`test-top-rand3-*`) adds ENABLE writes between bursts, ITER_MAX
  writes of 0 and 9 to 15, refused FM_MODE writes, a hard reset during
  traffic, several soft resets and headers with three bit errors, and ran
  at seeds 1 to 12 on the default build and 1 to 6 on the MAX_M=64 build,
  not on the EN_ACQ=0 build. Only MAX_M=64 seeds 5 and 6 drew a three-error
  header. Records before a hard reset are checked only as a prefix of the
  expected list, so a record missing just before the reset is not caught,
  and default seeds 11 and 12 leave 0 and 1 records after their soft
  resets.
- A new burst start discards the slots of the 4 windows before the window
  it loads, which are still inside cpd_ingest (design review row 32). A
  codeword whose last slot, guard slots included, completes in those
  windows is reported truncated, so forced bursts must start at least 5
  windows (40 slots) after the last slot of the burst before them to keep
  its last codeword. The edge is tested at M=16 and M=64 at nominal rate
  and at ±50 ppm at M=16 (`test-top-lastbeat-*`). No scenario keeps a
  codeword at M=128 at that edge, where the guard slots of a symbol span
  several windows.
- About 30,000 flops of the inner engines are pipeline copies (53 bits
  over 15 stages and 176 bits over 6 stages in each engine). The nominal
  NCO rate is defined three times (cpd_acq_pkg, cpd_track and
  cpd_ctl_pkg), and `SPAN` in both cpd_inner_branch and cpd_inner_ext.
- A whole CI run on 2 cores stays near or over the 120-minute limit, and
  the aim of 90 minutes is missed (see Testing). The test step alone needs
  over 12,000 s of CPU time, and a 2-core run of this release on the loaded
  shared machine had passed 97 of 185 test targets after 80 minutes, when it
  was ended to free the cores. About 5,000 s more must come out of the
  top-level cycles or builds, which no change of this release did. It was
  not measured on an idle machine.
- Mutant row 7 (cpd_inner schedule) is proved equivalent by
  `make formal-proof-inner_alpha` with the engines as free stand-ins that
  end a phase only after the window schedule stops. That condition is the
  assertion a_done_after_run, checked in every simulation of cpd_inner but
  not proved with the real engines (induction at k = 24 did not finish).
  Rows 21 and 23 are waived by written argument in `dv/mutants/waivers.txt`,
  without an eqy proof, because the differences are sequential.
- `test-acq-accept-subset` passes seed 3 with a margin of one count: the
  unit bench's reference receiver, which has no tracking loop, finds a best
  marker match of 29 against a threshold of 28 at that seed's 37 ppm offset
  (`make test-acq-accept-subset`).
- One acquisition unit run of the watch set at M=32, ns=12, nb=0.05 was
  seen to stop on a cpd_ingest assertion during development of the sync
  threshold change. It did not come back in 294 runs of that case and its
  neighbours, and its cause is not known. `make formal` now proves four of
  the cpd_ingest assertions by induction (`ingest-slots`), with a stand-in
  for the tracking loop whose steps are assumed to stay within the loop
  filter limits, which nothing checks on the real loop. `a_no_overflow` and
  `a_guard_once` of the beat packer are checked only to depth 14
  (`ingest-pack`), which never fills the buffer past 16 of its 32 counts,
  and to depths of 19 to 40 outside CI. The stop was therefore on one of
  those two or outside the proved conditions. A failed acceptance run now
  prints the simulator's error lines.
- A new burst whose signal is below about 0.4 times that of the current
  burst can be missed by the new-preamble watch, and then ends the current
  burst by loss of signal instead. The watch runs on after a burst that
  ends at its declared length until loss of signal ends its frame, so a
  weak new burst that arrives in that span is found only by the search
  that starts at the loss of signal. When its light keeps the old frame
  from going dark, no loss of signal comes and the new burst is not
  framed. The unit case of a new burst at a quarter of the old signal
  (test-acq-weaker_ns8) stops the old frame from the testbench for that
  reason.
- CNT_DEC_BUSY is checked exactly only for its range. The live-path
  scenarios bound it from below by the phase lengths and, at M=16 with the
  output always ready, from above by the latency bound; the other
  scenarios check only that it is positive.
- The Mode-Change Latency bounds after a forced start with no preamble
  (Interface chapter) are checked by no test. The top-level model puts a
  preamble and sync ahead of every burst, so the mode-change scenarios
  check only the bounds after preamble and sync.
- A header in error because its M is above MAX_M is covered at the top
  level only on the forced-timing path, not through acquisition.
- cpd_outer and cpd_llrmem keep about 160 kbit in flops, because arrays of
  4,096 bits or less stay out of macros, which makes each over 500,000
  cells.
- The count buffers map onto 384 fakeram7_128x64 tiles, under a cap of 8
  macros an array. Two fakeram_256x128 an array would give 128 macros at
  about 30% more macro area.
- User data equal to the scrambling sequence would still produce a long run
  of one PPM symbol in the payload.
- The cover points are written out both in the top-level testbench and in
  the unit benches that hit them (count buffers, control, sequencer).
