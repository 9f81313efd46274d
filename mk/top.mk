# =============================================================================
# top.mk : top-level testbench builds and scenarios
# =============================================================================

TOP_BUILD    := $(BUILD_DIR)/top
TOP_CASES    := dv/tests/cases
TOP_TB_FILES := dv/tb/cpd_fe_bfm.sv dv/tb/cpd_axil_master.sv dv/tb/cpd_axis_sink.sv \
                dv/tb/cpd_scoreboard.sv dv/tb/cpd_assert_holdoff.sv dv/tb/cpd_cover_hb.sv dv/tb/cpd_cover.sv \
                dv/tb/cpd_tb_top.sv dv/tb/cpd_tb_top_lines.vlt
# Verilator makes as many compile units as compile jobs by default, and gcc
# takes far longer over three units of this size than over twelve smaller ones.
# Line counters on every instance of the 16 engines and 96 lane RAMs gave a
# coverage set-up function of 10 MB of C++ and a build of over an hour of CPU
# time, so the control file limits them to the units with one instance.
TOP_VBASE    := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                -Wno-style --top-module cpd_tb_top --output-groups 12 $(SIM_XFLAGS) \
                --coverage-user --coverage-line
# The optimization levels go to Verilator's make rules, not to -CFLAGS, which
# would also apply to the set-up code. That code runs once and makes up 40% of
# the C++, so it is compiled without optimization.
TOP_COPT     := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
TOP_VFLAGS   := $(TOP_VBASE) $(TOP_COPT) -j $(SIM_JOBS)
TOP_MODEL    := PYTHONPATH=dv/model $(PYTHON) -m cpd_model.top

# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
# Each name has a case file $(TOP_CASES)/<name>.json, which also names the
# shipped build the scenario runs on.
TOP_SCENARIOS := m16-forced header-mode ppm-slip-plus ppm-slip-minus lanes-full zero-data \
                 modes-m16 modes-m32 modes-m64 modes-m128 \
                 mode-change-128-16 mode-change-16-128 mode-change-64-16 mode-change-16-64 \
                 m16-between-m128 buffers-full \
                 truncated-long-gap truncated-short-gap truncated-no-gap \
                 soft-reset reset-first-cycle maxm64-modes noacq-forced
TOP_SCENARIOS += slot-order-limit

# Registers, counters, resets, weak links, header errors and MAX_M = 64
TOP_SCENARIOS += regs-default regs-max-m-64 regs-no-acq counters-m16 counters-drop \
                 srst-first-beat hard-reset-first-cycle weak-signal no-background \
                 header-errors record-overflow maxm64-rates-low maxm64-rates-high \
                 maxm64-change-64-16 maxm64-change-16-64

# Long scenarios: acceptance1 runs two 20-codeword bursts, about 440,000
# cycles and 5 to 10 minutes with its model
TOP_LONG      := acceptance1

# -----------------------------------------------------------------------------
# Scenarios through acquisition
# -----------------------------------------------------------------------------
# The acq- scenarios run the default build with no forced timing, so the
# block folds, presets and syncs on the events. The acq-long scenarios carry
# 12,600, 10,080, 8,400 and 9,600 payload symbols at M = 16, 32, 64 and 128
# (45,000 to 215,000 cycles). noacq-los-rearm arms its second burst only
# after loss of signal has ended the first.
TOP_SCENARIOS += acq-ppm-minus50 acq-ppm-0 acq-ppm-plus50 acq-slip-plus acq-slip-minus \
                 acq-lanes-full acq-truncated-long-gap acq-truncated-short-gap \
                 acq-truncated-no-gap acq-sync-nb0 acq-long-m16 acq-long-m32 acq-long-m64 \
                 acq-long-m128 noacq-los-rearm
# lastbeat-: a burst start around the end of a codeword; acq-header-maxm-:
# M=128 headers through acquisition on the MAX_M = 64 build (verification chapter)
TOP_SCENARIOS += lastbeat-m16-mid-forced lastbeat-m64-mid-forced lastbeat-m16-end-forced \
                 lastbeat-m64-end-forced lastbeat-m16-plus50-forced lastbeat-m16-minus50-forced \
                 acq-header-maxm-128 acq-header-maxm-128-payload \
                 lastbeat-m16-live-cut lastbeat-m16-live-kept

TESTS += $(addprefix test-top-,$(TOP_SCENARIOS) $(TOP_LONG))

.PHONY: $(addprefix test-top-,$(TOP_SCENARIOS) $(TOP_LONG)) top-sims

# -----------------------------------------------------------------------------
# Simulators
# -----------------------------------------------------------------------------
# One simulator per build option set. Concurrent test targets share it, so
# the build runs under a lock, and a target that waited on the lock checks
# again whether the simulator is still out of date. The simulator takes the
# time its build started, so a source edited during the build is newer.
TOP_RTL := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)

$(TOP_BUILD)/sim_%/cpd_tb_top: $(TOP_RTL) $(TOP_TB_FILES)
	@mkdir -p $(TOP_BUILD)
	@test -f rtl/top/cpd_top.sv || { echo "top sim: rtl/top/cpd_top.sv is missing"; exit 1; }
	flock $(TOP_BUILD)/sim_$*.lock sh -c '\
	  if [ -f $@ ] && [ -z "$$(find $^ -newer $@ | head -1)" ]; then exit 0; fi; \
	  touch $(TOP_BUILD)/sim_$*.start; \
	  $(VERILATOR) $(TOP_VFLAGS) $(addprefix -G,$(PARAMS_$*)) \
	    --Mdir $(TOP_BUILD)/sim_$* -f $(TOP_FLIST) $(TOP_TB_FILES) -o cpd_tb_top && \
	  touch -r $(TOP_BUILD)/sim_$*.start $@'

top-sims: $(addprefix $(TOP_BUILD)/sim_,$(addsuffix /cpd_tb_top,$(BUILDS)))

# -----------------------------------------------------------------------------
# Scenario runs
# -----------------------------------------------------------------------------
# The case is expanded first, so that its build options name the simulator.
define top_scenario
test-top-$(1):
	@mkdir -p $(TOP_BUILD)/$(1)
	$(TOP_MODEL) --case $(TOP_CASES)/$(1).json --out $(TOP_BUILD)/$(1)
	$$(MAKE) --no-print-directory $(TOP_BUILD)/sim_$$$$(cat $(TOP_BUILD)/$(1)/build.txt)/cpd_tb_top
	$$(SIM_RUN) $(TOP_BUILD)/sim_$$$$(cat $(TOP_BUILD)/$(1)/build.txt)/cpd_tb_top \
	  $$$$(cat $(TOP_BUILD)/$(1)/plusargs.txt) > $(TOP_BUILD)/$(1)/sim.log 2>&1; \
	  status=$$$$?; grep -E 'simrun|COVER|MEASURE|MISMATCH|ERROR|WATCHDOG|LATENCY|TEST|expected|actual' \
	  $(TOP_BUILD)/$(1)/sim.log | head -60; \
	  test $$$$status -eq 0 && grep -q '^TEST PASSED' $(TOP_BUILD)/$(1)/sim.log
endef

$(foreach name,$(TOP_SCENARIOS) $(TOP_LONG),$(eval $(call top_scenario,$(name))))

# -----------------------------------------------------------------------------
# Same traffic from two initial-state seeds
# -----------------------------------------------------------------------------
# The output beats of both runs must match one for one, so that no output
# depends on the power-up contents of a flop or RAM.
TOP_SEEDS_CASE := m16-forced
TOP_SEEDS      := 11 23

TESTS       += test-top-init-seeds
# The long scenario and one scenario of each other build start first, so that
# the three simulators compile while the unit tests run.
TESTS_FIRST += test-top-acceptance1 test-top-maxm64-modes test-top-noacq-forced

.PHONY: test-top-init-seeds

test-top-init-seeds:
	@mkdir -p $(TOP_BUILD)/$@
	$(TOP_MODEL) --case $(TOP_CASES)/$(TOP_SEEDS_CASE).json --out $(TOP_BUILD)/$@
	$(MAKE) --no-print-directory $(TOP_BUILD)/sim_$$(cat $(TOP_BUILD)/$@/build.txt)/cpd_tb_top
	@set -e; for seed in $(TOP_SEEDS); do \
	  SIM_SEED=$$seed $(SIM_RUN) $(TOP_BUILD)/sim_$$(cat $(TOP_BUILD)/$@/build.txt)/cpd_tb_top \
	    $$(cat $(TOP_BUILD)/$@/plusargs.txt) +beats_log=$(TOP_BUILD)/$@/beats_$$seed.txt \
	    > $(TOP_BUILD)/$@/sim_$$seed.log 2>&1 || { tail -20 $(TOP_BUILD)/$@/sim_$$seed.log; exit 1; }; \
	  grep -q '^TEST PASSED' $(TOP_BUILD)/$@/sim_$$seed.log; \
	  echo "seed $$seed: $$(wc -l < $(TOP_BUILD)/$@/beats_$$seed.txt) beats"; \
	done
	@test -s $(TOP_BUILD)/$@/beats_$(word 1,$(TOP_SEEDS)).txt
	diff $(addprefix $(TOP_BUILD)/$@/beats_,$(addsuffix .txt,$(TOP_SEEDS))) | head -20; \
	  cmp -s $(addprefix $(TOP_BUILD)/$@/beats_,$(addsuffix .txt,$(TOP_SEEDS)))

# -----------------------------------------------------------------------------
# Scenarios for the test plan's cover points
# -----------------------------------------------------------------------------
# Early stopping at every iteration count from 1 to 7, from three signal
# levels at M=16, and a soft reset in the header, the pad and the inner and
# outer phases of a decode
TOP_COV_SCENARIOS := cov-early-stop-strong cov-early-stop-mid cov-early-stop-weak \
                     cov-soft-reset-header cov-soft-reset-pad cov-soft-reset-inner \
                     cov-soft-reset-outer

TOP_SCENARIOS += $(TOP_COV_SCENARIOS)
TESTS         += $(addprefix test-top-,$(TOP_COV_SCENARIOS))

.PHONY: $(addprefix test-top-,$(TOP_COV_SCENARIOS))

$(foreach name,$(TOP_COV_SCENARIOS),$(eval $(call top_scenario,$(name))))

# -----------------------------------------------------------------------------
# Live acquisition with header errors, sync misses and loss of signal
# -----------------------------------------------------------------------------
# A corrected header and two headers in error, a damaged marker that runs the
# sync search to its end, and a preamble with no marker that ends in loss of
# signal in Sync, each followed by a good burst. These links have no
# background, so that the records do not depend on when the fold restarts
# after a frame that ends before its payload. The two -background scenarios
# have background and end with their header error or sync miss.
TOP_LIVE_SCENARIOS := live-header-errors live-header-errors-background live-sync-miss \
                      live-sync-miss-background live-los-sync

TOP_SCENARIOS += $(TOP_LIVE_SCENARIOS)
TESTS         += $(addprefix test-top-,$(TOP_LIVE_SCENARIOS))

.PHONY: $(addprefix test-top-,$(TOP_LIVE_SCENARIOS))

$(foreach name,$(TOP_LIVE_SCENARIOS),$(eval $(call top_scenario,$(name))))

# -----------------------------------------------------------------------------
# A burst after a burst's end
# -----------------------------------------------------------------------------
# A burst of one codeword at M = 16 ends at its declared length and a second
# burst follows after a gap of 0 to 5,000 windows. Both must give exactly
# their codeword records, with the second as burst 1, and STATUS.STATE must
# read SEARCH every 32 cycles from the end of each burst to the next preset
# and for 2,000 cycles after the last. The two directed- cases place the
# bursts at the windows of two seen failures. make top-burst-end runs drawn
# cases of the same kind outside CI, for example
# make top-burst-end BURST_END_SEEDS="1 2 3" BURST_END_JOBS=2.
TOP_BURST_END_SCENARIOS := burst-end-directed-a burst-end-directed-b burst-end-gap0 burst-end-gap200 \
                           burst-end-gap2000 burst-end-gap6100 burst-end-gap12000 burst-end-gap40000

TOP_SCENARIOS += $(TOP_BURST_END_SCENARIOS)
TESTS         += $(addprefix test-top-,$(TOP_BURST_END_SCENARIOS))

.PHONY: $(addprefix test-top-,$(TOP_BURST_END_SCENARIOS))

$(foreach name,$(TOP_BURST_END_SCENARIOS),$(eval $(call top_scenario,$(name))))

# Drawn cases: link, rates, gap and lead from dv/model/cpd_model/burstend.py,
# each summarized with its time in seconds as top-random does
BURST_END_SEEDS   ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
BURST_END_JOBS    ?= 1
BURST_END_MODEL   := PYTHONPATH=dv/model OMP_NUM_THREADS=1 $(PYTHON) -m cpd_model.burstend
BURST_END_SUMMARY := $(TOP_BUILD)/burst-end-summary.txt

.PHONY: top-burst-end $(addprefix test-top-burst-end-,$(BURST_END_SEEDS))

define top_burst_end
test-top-burst-end-$(1):
	@mkdir -p $(TOP_BUILD)/burst-end-$(1)
	$(BURST_END_MODEL) --seed $(1) --out $(TOP_BUILD)/burst-end-$(1)
	$$(MAKE) --no-print-directory $(TOP_BUILD)/sim_default/cpd_tb_top
	$$(SIM_RUN) $(TOP_BUILD)/sim_default/cpd_tb_top $$$$(cat $(TOP_BUILD)/burst-end-$(1)/plusargs.txt) \
	  > $(TOP_BUILD)/burst-end-$(1)/sim.log 2>&1; \
	  status=$$$$?; grep -E 'simrun|MEASURE|MISMATCH|ERROR|WATCHDOG|TEST|expected|actual' \
	  $(TOP_BUILD)/burst-end-$(1)/sim.log | head -60; \
	  test $$$$status -eq 0 && grep -q '^TEST PASSED' $(TOP_BUILD)/burst-end-$(1)/sim.log
endef

$(foreach seed,$(BURST_END_SEEDS),$(eval $(call top_burst_end,$(seed))))

top-burst-end:
	@mkdir -p $(TOP_BUILD)
	$(MAKE) --no-print-directory $(TOP_BUILD)/sim_default/cpd_tb_top
	@printf '%s\n' $(BURST_END_SEEDS) | xargs -P $(BURST_END_JOBS) -I{} sh -c \
	  'start=$$(date +%s); \
	   $(MAKE) --no-print-directory test-top-burst-end-{} > $(TOP_BUILD)/burst-end-{}.log 2>&1 \
	   && result=pass || result=FAIL; \
	   echo "test-top-burst-end-{}: $$result $$(( $$(date +%s) - start )) s"' \
	  | tee $(BURST_END_SUMMARY)
	@! grep -q FAIL $(BURST_END_SUMMARY)

# -----------------------------------------------------------------------------
# Constrained-random scenarios
# -----------------------------------------------------------------------------
# Each seed draws a legal case with dv/model/cpd_model/randcase.py when the
# target runs, expands it with the model and leaves the drawn case in
# case.json of its folder. test-top-rand-N runs the first draw of seed N and
# test-top-rand2-N the second draw, which adds further items to the same
# case. test-top-rand3-N runs the third draw, which adds resets, ENABLE and
# ITER_MAX writes, refused FM_MODE writes, headers with three bit errors and
# longer bursts to the second. CI runs the seeds below on the default build.
# make top-random runs a longer list outside CI, for example
# make top-random RAND_SEEDS="21 22 23" RAND_JOBS=2. RAND_DRAW picks the draw
# and RAND_BUILD another shipped build, whose folders then carry its name.
TOP_RAND_SEEDS  := 9 12 18 19
TOP_RAND2_SEEDS := 132 231
TOP_RAND3_SEEDS := 3 9
RAND_SEEDS      ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
RAND_JOBS       ?= 1
RAND_BUILD      ?= default
RAND_DRAW       ?= 1
TOP_RAND_MODEL  := PYTHONPATH=dv/model OMP_NUM_THREADS=1 $(PYTHON) -m cpd_model.randcase
RAND_PREFIX     := $(if $(filter 1,$(RAND_DRAW)),rand,rand$(RAND_DRAW))
RAND_SUFFIX     := $(if $(filter default,$(RAND_BUILD)),,-$(RAND_BUILD))

TESTS += $(addprefix test-top-rand-,$(TOP_RAND_SEEDS)) $(addprefix test-top-rand2-,$(TOP_RAND2_SEEDS)) \
         $(addprefix test-top-rand3-,$(TOP_RAND3_SEEDS))

RAND_TARGETS := $(addprefix test-top-rand-,$(sort $(TOP_RAND_SEEDS) $(RAND_SEEDS))) \
                $(addprefix test-top-rand2-,$(sort $(TOP_RAND2_SEEDS) $(RAND_SEEDS))) \
                $(addprefix test-top-rand3-,$(sort $(TOP_RAND3_SEEDS) $(RAND_SEEDS)))

.PHONY: top-random $(RAND_TARGETS)

# $(1) prefix, $(2) draw, $(3) seed
define top_random
test-top-$(1)-$(3):
	@mkdir -p $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)
	$(TOP_RAND_MODEL) --seed $(3) --draw $(2) --build $(RAND_BUILD) --out $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)
	$$(MAKE) --no-print-directory $(TOP_BUILD)/sim_$$$$(cat $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/build.txt)/cpd_tb_top
	$$(SIM_RUN) $(TOP_BUILD)/sim_$$$$(cat $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/build.txt)/cpd_tb_top \
	  $$$$(cat $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/plusargs.txt) > $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/sim.log 2>&1; \
	  status=$$$$?; grep -E 'simrun|MEASURE|MISMATCH|ERROR|WATCHDOG|LATENCY|TEST|expected|actual' \
	  $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/sim.log | head -60; \
	  test $$$$status -eq 0 && grep -q '^TEST PASSED' $(TOP_BUILD)/$(1)-$(3)$(RAND_SUFFIX)/sim.log
endef

$(foreach seed,$(sort $(TOP_RAND_SEEDS) $(RAND_SEEDS)),$(eval $(call top_random,rand,1,$(seed))))
$(foreach seed,$(sort $(TOP_RAND2_SEEDS) $(RAND_SEEDS)),$(eval $(call top_random,rand2,2,$(seed))))
$(foreach seed,$(sort $(TOP_RAND3_SEEDS) $(RAND_SEEDS)),$(eval $(call top_random,rand3,3,$(seed))))

# The simulator is built once before the seeds start, and every seed runs to
# the end so that the summary lists each one with its time in seconds.
RAND_SUMMARY := $(TOP_BUILD)/$(RAND_PREFIX)$(RAND_SUFFIX)-summary.txt

top-random:
	@mkdir -p $(TOP_BUILD)
	$(MAKE) --no-print-directory $(TOP_BUILD)/sim_$(RAND_BUILD)/cpd_tb_top
	@printf '%s\n' $(RAND_SEEDS) | xargs -P $(RAND_JOBS) -I{} sh -c \
	  'start=$$(date +%s); \
	   $(MAKE) --no-print-directory test-top-$(RAND_PREFIX)-{} > $(TOP_BUILD)/$(RAND_PREFIX)-{}$(RAND_SUFFIX).log 2>&1 \
	   && result=pass || result=FAIL; \
	   echo "test-top-$(RAND_PREFIX)-{} $(RAND_BUILD): $$result $$(( $$(date +%s) - start )) s"' \
	  | tee $(RAND_SUMMARY)
	@! grep -q FAIL $(RAND_SUMMARY)
