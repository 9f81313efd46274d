# =============================================================================
# Makefile : lint, test, elaboration and model targets
# =============================================================================

.DEFAULT_GOAL := help

SHELL        := /bin/bash
PYTHON       ?= python3
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys

BUILD_DIR    := build
TOP          := cpd_top
TOP_FLIST    := rtl/cpd_top.f
LINT_WAIVERS := rtl/lint/cpd_lint.vlt
ELAB_WAIVERS := rtl/lint/elab_waivers.txt
# Wall-clock guard of one target. The first top-level target of each build
# also compiles its simulator, which took over 30 minutes on a loaded
# machine. Hangs are caught earlier by each testbench's cycle watchdog.
TEST_TIMEOUT ?= 3600

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
BUILDS          := default max_m_64 no_acq
PARAMS_default  :=
PARAMS_max_m_64 := MAX_M=64
PARAMS_no_acq   := EN_ACQ=0

# -----------------------------------------------------------------------------
# Simulation flags common to every Verilator build
# -----------------------------------------------------------------------------
# Every simulator starts from random flop and RAM contents, and carries line,
# branch and cover-property counters, so one build serves tests and coverage.
# Runs go through dv/bin/simrun, which fixes the seed from the test name and
# gives each run its own coverage data file.
SIM_JOBS     ?= 3
SIM_XFLAGS   := --x-assign unique --x-initial unique
SIM_COVFLAGS := --coverage-line --coverage-user
SIM_VFLAGS   := $(SIM_XFLAGS) $(SIM_COVFLAGS)
COV_DIR      := $(BUILD_DIR)/coverage
COV_DATA     := $(COV_DIR)/data
SIM_RUN       = SIM_NAME=$@ SIM_COV_DIR=$(COV_DATA) dv/bin/simrun
SIM_ENV       = SIM_NAME=$@ SIM_COV_DIR=$(COV_DATA)

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# Every Verilator build compiles the same run-time library, so objects are
# cached in the build folder where ccache is installed. The cache folder is
# passed on to the make runs of the mutant trees. A mutant changes most of the
# C++ files of its bench, because Verilator inlines the mutated module into
# its parents, so a mutant row takes little more than the library from the
# cache.
CCACHE := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE   ?= $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

# Unit fragments append to these
TESTS         :=
TESTS_FIRST   :=
MUTANT_UNITS  :=
MUTANT_SHARED :=

-include mk/*.mk

.PHONY: help lint test elab coverage mutants fer regress $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# -----------------------------------------------------------------------------
# Help
# -----------------------------------------------------------------------------
help:
	@echo "make lint         Verilator -Wall and slang on cpd_top, every shipped build"
	@echo "make test         every target in TESTS, ends with 'N passed, N failed'"
	@echo "make elab         Yosys elaboration check, every shipped build"
	@echo "make coverage     line, branch and cover-point figures of the last test run"
	@echo "make mutants      mutants of the units in MUTANT_UNITS"
	@echo "make fer          frame error rate, bit-true against floating point (long)"
	@echo "make regress      full acceptance sets and random seeds of which CI runs a part (long)"
	@echo "make top-macros   one top-level scenario on the RAM macro mapping (long)"
	@echo "make equiv        MODULE=name BASE=commit [PARAMS=\"P=V ...\"], Yosys equivalence"
	@echo "Builds: $(BUILDS)"
	@echo "Tests:  $(TESTS)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@test -f rtl/top/cpd_top.sv || { echo "lint $*: rtl/top/cpd_top.sv is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/infra/lint/$*
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) \
	  $(LINT_WAIVERS) -f $(TOP_FLIST)
	$(SLANG) --top $(TOP) -f rtl/lint/slang.f \
	  $(addprefix -G ,$(PARAMS_$*)) \
	  -f $(TOP_FLIST)
	@echo "lint $*: clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Coverage data of an earlier run is cleared, so the figures of make coverage
# belong to this run alone.
test:
	rm -rf $(COV_DATA)
	@mkdir -p $(COV_DATA)
	$(PYTHON) dv/bin/run_tests.py --first '$(TESTS_FIRST)' --timeout $(TEST_TIMEOUT) \
	  --known-failures dv/known_failures.txt --times dv/test_times.txt \
	  --log-dir $(BUILD_DIR)/infra/tests -- $(TESTS)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@test -f rtl/top/cpd_top.sv || { echo "elab $*: rtl/top/cpd_top.sv is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/infra/elab/$*
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/infra/elab/$*/yosys.log \
	  -p "read_slang --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f rtl/lint/slang.f -f rtl/lint/elab.f -f dv/models/cpd_fakeram.f -f $(TOP_FLIST)" \
	  -p "script syn/elab.ys" \
	  -p "write_rtlil $(BUILD_DIR)/infra/elab/$*/design.il"
	$(PYTHON) dv/bin/elab_check.py --waivers $(ELAB_WAIVERS) \
	  --log $(BUILD_DIR)/infra/elab/$*/yosys.log \
	  --rtlil $(BUILD_DIR)/infra/elab/$*/design.il
	@echo "elab $*: clean"

# -----------------------------------------------------------------------------
# Mutants and accuracy
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.tsv \
	  --build-dir $(BUILD_DIR)/infra/mutants --timeout $(TEST_TIMEOUT) \
	  $(addprefix --unit ,$(MUTANT_UNITS)) $(addprefix --share ,$(MUTANT_SHARED))

print-%:
	@echo $($*)

fer:
	@mkdir -p $(BUILD_DIR)/fer
	$(PYTHON) dv/model/fer.py --out $(BUILD_DIR)/fer

# -----------------------------------------------------------------------------
# Release regression
# -----------------------------------------------------------------------------
# The full sets of which CI runs fixed subsets. Every part runs even if an
# earlier one fails, and the target fails if any part failed.
REGRESS_PARTS := acq-acceptance track-acceptance top-random-1 top-random-2 top-random-3

.PHONY: $(addprefix regress-,$(REGRESS_PARTS))

regress:
	@fail=0; for part in $(REGRESS_PARTS); do \
	  $(MAKE) --no-print-directory regress-$$part || { echo "regress: $$part failed"; fail=1; }; \
	done; exit $$fail

regress-acq-acceptance regress-track-acceptance: regress-%:
	$(MAKE) --no-print-directory $*

$(addprefix regress-top-random-,1 2 3): regress-top-random-%:
	$(MAKE) --no-print-directory top-random RAND_DRAW=$* RAND_JOBS=$(or $(TEST_JOBS),1)
