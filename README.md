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

## Layout

| Folder | Content |
|---|---|
| `rtl/` | One folder a unit with its `.f` list, `rtl/cpd_top.f` for the whole design |
| `dv/model/` | Bit-true Python model, floating-point reference and FER run |
| `dv/tb/` | Top-level testbench: front-end BFM, AXI4-Lite master, AXI4-Stream sink, scoreboard |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Top-level scenarios |
| `dv/formal/` | SymbiYosys proofs of the interleaver address generator and of decision buffer ownership |
| `dv/mutants/` | Mutant table and scripts |
| `syn/` | Synthesis configuration, SDC and elaboration check |

## Testing

The test command is `bash .ci/run`. It installs the packages it needs and
runs the steps below, ending with one line `N passed, N failed`. A run took
35 minutes on 8 cores, most of it in the top-level scenarios and the
mutants, well past the ten minutes it aims at.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, MAX_M=64 and EN_ACQ=0 builds |
| `make test` | Model self-tests, unit tests and top-level scenarios (`TEST_JOBS=N` runs test families side by side) |
| `make elab` | Yosys elaboration of each build, no latch, loop, undriven or multiply driven net |
| `make mutants` | Mutants of the units listed in `dv/mutants/ci_units.txt` |

Targets outside CI: `make fer` (accuracy, about 30 minutes),
`make acq-acceptance` (all 200 bursts and 200 background-only runs),
`make track-acceptance`, `make top-macros` (a top-level scenario on the RAM
macro mapping) and `make synth`. CI runs fixed subsets of the two
acceptance runs instead: `test-acq-accept-subset` (seeds 1 to 8 of both
sets), `test-track-accept-subset` and `test-track-accept-m128`.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3
with NumPy and SciPy, and the OpenROAD flow scripts for synthesis.

## Measured results

The figures below were measured with the make target named beside each.
Accuracy figures are 10·log10(ns) at nb = 0.05 per slot.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decoder occupancy, M=16 rate 2/3, 8 iterations | at most 90% | 83.0% | `make test-top-acceptance1` |
| Last slot to last output bit, M=16 rate 2/3 | at most 10,500 cycles | 9,374 worst, 9,337 mean | `make test-top-acceptance1` |
| Input stalls, lost or duplicated codewords (40 codewords, backpressure) | none | none | `make test-top-acceptance1` |
| Inner phase at M = 16, 32, 64, 128 | | 343, 536, 920, 1,560 cycles | `make test-inner` |
| Outer phase at rate 1/3, 1/2, 2/3 | | 397, 589, 749 cycles | `make test-outer` |
| Required ns at FER 1e-2, M=16 rate 2/3 | bit-true within 0.3 dB of float | 3.056 dB against 2.981 dB, gap 0.074 dB | `make fer` |
| Required ns at FER 1e-2, M=64 rate 1/2 | bit-true within 0.3 dB of float | 1.967 dB against 1.924 dB, gap 0.044 dB | `make fer` |
| Acquisition within the preamble, ns=2, nb=0.05, ±50 ppm | at least 198 of 200 | 200 of 200 (RTL) | `make acq-acceptance` |
| False syncs in background-only bursts | at most 1 of 200 | 0 of 200 | `make acq-acceptance` |
| RMS slot-phase error after lock, 1 ppm/s drift | at most 0.03 slot | 0.014 to 0.021 (4 cases, seed 1) | `make track-acceptance` |

The FER run uses up to 600 codewords a point on a 0.1 dB grid and a
maximum-likelihood fit of the waterfall (`dv/model/fer.py`).

Synthesis at the slow corner before placement, 3.0 ns clock, with the stock
ASAP7 flow, gave the figures below (`make synth DESIGN=<unit>`). Every timed
unit meets 3.0 ns. cpd_inner, cpd_acq and the whole cpd_top did not finish
synthesis within the session, so paths between units are not timed.

| Unit | Cells | Flops | Macros | Worst slack (ps) |
|---|---|---|---|---|
| cpd_ingest | 10,330 | 916 | | +1,752 |
| cpd_track | 6,928 | 745 | | +1,384 |
| cpd_chest | 9,563 | 613 | | +1,817 |
| cpd_cwbuf | 71,597 | 3,365 | 384 fakeram7_128x64 | +860 |
| cpd_outer | 524,117 | 75,396 | | +1,330 |
| cpd_dbuf | 11,391 | 1,562 | 6 fakeregfile_64x64 | +1,442 |
| cpd_seq | 1,745 | 377 | | +1,583 |
| cpd_llrmem | 585,182 | 101,952 | | +1,761 |
| cpd_ctl | 14,026 | 2,066 | | +1,568 |

Storage against the plan's budget is given below.

| Memory | Budget (bits) | As built (bits) |
|---|---|---|
| Count buffers | 2,457,600 | 2,457,600 in 64 RAMs of 300 x 128 |
| LLR memory | 100,800 | 100,800 in 96 lane RAMs of 175 x 6, flops |
| Decision buffers | 22,400 | 22,400 in 2 RAMs of 175 x 64 (6 fakeregfile_64x64), plus 16 staging words of 64 bits in flops |
| Window buffers and boundary metrics | about 140,000 | about 124,000 from the RTL (outer 59,712 in flops, inner 64,512 in shared RAMs), plus the inner boundary metrics |
| Fold bins | about 7,200 | 9 x 80 bins in registers, not measured |

## Known issues

Tests and mutants expected to fail are listed in `dv/known_failures.txt`.
The list below holds the misses, weaknesses and unbuilt parts.

- Synthesis of cpd_inner, cpd_acq and the whole cpd_top did not finish in
  the time available, so inter-unit paths and the inner engines' timing are
  not confirmed. A quick estimate with ideal wires put the inner recursion
  at 1.32 ns and showed high-fanout nets that only placement will buffer.
- `make pnr`, coverage and the formal targets for ordering and for count
  buffer ownership are not built yet. The interleaver proof
  (`make formal-pi`) is bounded at depth 40, past the end of both passes. An unbounded proof with abc pdr did
  not converge in 10 minutes.
- cpd_outer and cpd_llrmem keep about 160 kbit in flops, because arrays of
  4,096 bits or less stay out of macros, which makes each over 500,000
  cells. A layout of the full design will need them in RAM macros.
- The count buffers map onto 384 fakeram7_128x64 tiles, under a cap of 8
  macros an array. Two fakeram_256x128 an array would give 128 macros at
  about 30% more macro area. Read data of a mapped single-port RAM after a
  write is undefined in the macro model. No consumer relies on it.
- The tracking target is met at the acceptance seed in every case. Over
  seeds 2 to 5 one acquisition case at M=128 reaches 0.034 slot and the
  short forced cases reach 0.038 slot.
- The timing chapter states that slots complete in order because the NCO
  step stays above 7.98 slots. With the correction limit of 1/16 slot the
  step can fall to about 7.94 slots, so a window's last event can lie past
  the next window's first one. This has not been analysed in the RTL, and
  no test has shown a fault.
- The new-preamble watch margin shrinks on bright links: at ns=4, nb=0.05
  the worst M=16 payload fold reaches 96 against the watch minimum of 128.
- User data equal to the scrambling sequence would still produce a long run
  of one PPM symbol in the payload.
- Every top-level scenario uses forced timing. Acquisition through the fold
  runs in the cpd_acq unit tests and the tracking bench, not in the
  top-level testbench, and the model has no fold or sync.
- Event-record queue overflow is tested in the cpd_ctl unit test only, and a
  soft reset that meets a record whose first beat has already been sent is
  not exercised at the top level.
- The top-level scenarios for codewords with very weak signal and with no
  background photons are not written yet. The chest unit test covers the
  arithmetic.
- Of the 31 mutant rows in `dv/mutants/mutants.tsv` (deliberate test bugs,
  applied to copies), 28 are killed by their unit's tests and rows 21 and 23
  are waived as equivalent, with reasons in `dv/mutants/waivers.txt`. Row 7
  (cpd_inner) survives. It is argued equivalent, but no eqy or mcy proof has
  been run, so it stands in `dv/known_failures.txt`.
