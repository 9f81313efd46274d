.. ============================================================================
.. verification.rst : simulation, coverage and continuous integration
.. ============================================================================

Verification
============

The block is verified in Verilator against the bit-true Python model. Unit
testbenches check one unit at a time, and the top-level testbench
(cpd_tb_top) plays Poisson photon streams into cpd_top and compares every
output record with the model. Every simulator is built once with random
initial state and coverage counters, so that the same runs give the test
results and the coverage figures.

Simulation builds
-----------------

The flags common to every simulator are set once in the Makefile and used by
every make fragment. They are listed in the following table.

=================================== ==========================================
Flag                                Effect
=================================== ==========================================
``--x-assign unique``               Every X assignment takes a random value
``--x-initial unique``              Every flop and RAM word starts random
``--coverage-line``                 Line and branch counters in every module
``--coverage-user``                 Counters of every cover property
``-j 3`` (``SIM_JOBS``)             Compile jobs of one simulator build
=================================== ==========================================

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

A synchronous reset defines the flops only from the first clock edge on.
The top-level and count-buffer testbenches therefore hold assertions off
until that first edge has passed, and every later cycle is checked.

Coverage
--------

``make test`` clears ``build/coverage/data`` and fills it with one data file
per simulator run. ``make coverage`` merges the files with
verilator_coverage, counts the lines and branches of every file under rtl/,
and reports them per unit (the rtl/ folder of each file). A line or branch
counts as hit when any run hit it, in any build. The target fails when the
design as a whole is below 90% of its lines or of its branches, or when a
cover point of the test plan was never hit. The full report, with every
missed line and branch, is written to ``build/coverage/report.txt``.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one range of lines
a line with its reason. They cover only code that cannot run in simulation,
such as constant functions evaluated during elaboration. No unit is excluded
whole.

COVERAGE_FIGURES

Cover points
------------

The cover points of the test plan are cover properties in dv/tb/cpd_cover.sv,
which cpd_tb_top instantiates once and which reaches into cpd_top by
hierarchical reference. Points that only a unit testbench reaches are
written at the end of that testbench. A point with a copy in both places is
hit when either copy is. The points and the tests that hit them are listed in
the following table.

COVER_TABLE

Continuous integration
----------------------

``bash .ci/run`` installs the packages it uses, then runs the make targets
lint, test, coverage, elab, formal and mutants, and ends with the line
``N passed, N failed``. The test runner starts the long acceptance scenario
and one scenario of each top-level build first, so that the three top-level
simulators are compiled while the unit tests run. Each top-level simulator is
built once per run under a lock, and every scenario of that build uses it.

CI_TIMES
