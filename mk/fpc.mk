# =============================================================================
# fpc.mk : controller testbench, scenarios and target measurements
# =============================================================================

FPC_TB_BUILD  := $(BUILD_DIR)/fpc
FPC_TB_DIR    := dv/fpc/tb
FPC_CASES     := dv/tests/cases/fpc
FPC_REF       := $(FPC_CASES)/ref_controller.json
FPC_TB_FILES  := dv/tb/cpd_axil_master.sv dv/tb/cpd_axis_sink.sv \
                 $(addprefix $(FPC_TB_DIR)/,cpd_fpc_plant.sv cpd_fpc_qd_driver.sv cpd_fpc_trace.sv \
                 cpd_fpc_measure.sv cpd_fpc_cover.sv cpd_fpc_tb.sv)
FPC_TB_SIM    := $(FPC_TB_BUILD)/sim/cpd_fpc_tb
FPC_TB_RTL    := rtl/fpc/fpc.f $(shell grep -v '^//' rtl/fpc/fpc.f 2>/dev/null)
FPC_TB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                 --top-module cpd_fpc_tb $(SIM_XFLAGS) $(SIM_COVFLAGS) -j $(SIM_JOBS)
FPC_GEN       := OMP_NUM_THREADS=1 $(PYTHON) $(FPC_TB_DIR)/gen_stimulus.py
FPC_REPLAY    := PYTHONPATH=dv/fpc/model OMP_NUM_THREADS=1 $(PYTHON) -m cpd_fpc_model.replay
FPC_SHOW      := 'simrun|RESULT|MEASURE|ERROR|WATCHDOG|TEST|Assertion|%Error'

# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
# Each name has a case file $(FPC_CASES)/<name>.json. Every run is compared
# with the model's replay of its trace, so a test passes only when the
# simulation and the replay both pass.
FPC_REGS      := regs-map regs-strobes regs-responses
FPC_OPEN      := open-idle open-open open-scan open-track open-hold open-dac-offset \
                 open-offload open-telemetry-dec open-statistics
FPC_CORNERS   := sigma-below-min sigma-at-min light-one-quadrant light-two-quadrants \
                 full-scale-4096 dark-above-sum commit-at-update commit-mid-update \
                 commit-while-pending hold-from-open hold-from-scan mode-request-at-tick \
                 srst-mid-update srst-half-record reset-mid-update reset-half-record overrun \
                 timeout-at-limit telemetry-hold narrow-limits-idle narrow-limits-open \
                 narrow-limits-scan narrow-limits-track narrow-limits-hold open-beyond-limits \
                 scan-beyond-limits los-samples-arriving los-samples-stopped scan-fail-restart \
                 scan-fail-idle scan-dwell-below-acq hold-max-scan hold-max-idle
FPC_RESETS    := reset-alone reset-mid-traffic reset-first-cycle srst-alone srst-mid-traffic \
                 srst-first-cycle
FPC_CLOSED    := closed-track closed-reference
FPC_COVER     := cov-timeout-sample cov-law-saturation cov-scan-saturation \
                 cov-mode-requests cov-srst-modes cov-out-extremes cov-regs-strobes-all
FPC_RANDOM    := 1 2 3
FPC_ALIGNED   := 1 2
FPC_SCENARIOS := $(FPC_REGS) $(FPC_OPEN) $(FPC_CORNERS) $(FPC_RESETS) $(FPC_CLOSED) $(FPC_COVER) \
                 $(addprefix random-,$(FPC_RANDOM)) $(addprefix aligned-,$(FPC_ALIGNED)) \
                 aligned-d

TESTS += $(addprefix test-fpc-,$(FPC_SCENARIOS))

.PHONY: $(addprefix test-fpc-,$(FPC_SCENARIOS)) fpc-sim

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# Concurrent test targets share the simulator, so its build runs under a
# lock and a target that waited checks again whether it is out of date.
$(FPC_TB_SIM): $(FPC_TB_RTL) $(FPC_TB_FILES)
	@mkdir -p $(FPC_TB_BUILD)
	flock $(FPC_TB_BUILD)/sim.lock sh -c '\
	  if [ -f $@ ] && [ -z "$$(find $^ -newer $@ | head -1)" ]; then exit 0; fi; \
	  touch $(FPC_TB_BUILD)/sim.start; \
	  $(VERILATOR) $(FPC_TB_VFLAGS) --Mdir $(FPC_TB_BUILD)/sim -f rtl/fpc/fpc.f \
	    $(FPC_TB_FILES) -o cpd_fpc_tb && \
	  touch -r $(FPC_TB_BUILD)/sim.start $@'

fpc-sim: $(FPC_TB_SIM)

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# $(1) case name, $(2) run folder. The case is expanded into commands and
# sequences, the bench runs them, and the model replays the trace.
define fpc_run
	@rm -rf $(2) && mkdir -p $(2)
	$(FPC_GEN) --case $(FPC_CASES)/$(1).json --reference $(FPC_REF) --out $(2) $(3)
	$$(SIM_RUN) $(FPC_TB_SIM) +cmd=$(2)/commands.txt +trace=$(2)/trace.txt \
	  +observed=$(2)/observed.txt +result=$(2)/result.txt $$$$(cat $(2)/plusargs.txt) \
	  > $(2)/sim.log 2>&1; status=$$$$?; grep -E $(FPC_SHOW) $(2)/sim.log | head -40; \
	  test $$$$status -eq 0 && grep -q '^TEST PASSED' $(2)/sim.log
	$(FPC_REPLAY) --trace $(2)/trace.txt --observed $(2)/observed.txt > $(2)/replay.log 2>&1; \
	  status=$$$$?; tail -20 $(2)/replay.log; exit $$$$status
endef

define fpc_scenario
test-fpc-$(1): $(FPC_TB_SIM)
$(call fpc_run,$(1),$(FPC_TB_BUILD)/$(1))
endef

$(foreach name,$(FPC_SCENARIOS),$(eval $(call fpc_scenario,$(name))))

# -----------------------------------------------------------------------------
# Long scenarios
# -----------------------------------------------------------------------------
# TICK_TO at 2^24 - 1 takes about two minutes of simulation, so it runs only
# with make fpc-long, outside make test.
FPC_LONG := cov-timeout-max

.PHONY: fpc-long $(addprefix test-fpc-,$(FPC_LONG))

$(foreach name,$(FPC_LONG),$(eval $(call fpc_scenario,$(name))))

fpc-long: $(addprefix test-fpc-,$(FPC_LONG))

# -----------------------------------------------------------------------------
# Plant check
# -----------------------------------------------------------------------------
# The plant's normal distribution against SciPy, over -12 to +12 sigma
TESTS += test-fpc-plant-phi

.PHONY: test-fpc-plant-phi

define fpc_plant_phi
test-fpc-plant-phi: $(FPC_TB_SIM)
$(call fpc_run,plant-phi,$(FPC_TB_BUILD)/plant-phi)
	$(FPC_GEN) --check-phi $(FPC_TB_BUILD)/plant-phi/phi.txt
endef

$(eval $(fpc_plant_phi))

# -----------------------------------------------------------------------------
# More random seeds
# -----------------------------------------------------------------------------
# Each seed runs the random case, or the aligned one, under another sequence
# name, outside make test, for example make fpc-random FPC_RAND_SEEDS="24 25".
FPC_RAND_SEEDS ?= $(shell seq 4 23)

.PHONY: fpc-random $(addprefix fpc-random-,$(FPC_RAND_SEEDS)) \
        $(addprefix fpc-aligned-,$(FPC_RAND_SEEDS)) $(addprefix fpc-aligned-d-,$(FPC_RAND_SEEDS))

# $(1) case, $(2) seed
define fpc_random
fpc-$(1)-$(2): $(FPC_TB_SIM)
$(call fpc_run,$(1)-1,$(FPC_TB_BUILD)/$(1)-seed-$(2),--seed $(1)-$(2))
endef

$(foreach seed,$(FPC_RAND_SEEDS),$(eval $(call fpc_random,random,$(seed))))
$(foreach seed,$(FPC_RAND_SEEDS),$(eval $(call fpc_random,aligned,$(seed))))

define fpc_random_d
fpc-aligned-d-$(1): $(FPC_TB_SIM)
$(call fpc_run,aligned-d,$(FPC_TB_BUILD)/aligned-d-seed-$(1),--seed aligned-d-$(1))
endef

$(foreach seed,$(FPC_RAND_SEEDS),$(eval $(call fpc_random_d,$(seed))))

fpc-random: $(addprefix fpc-random-,$(FPC_RAND_SEEDS)) $(addprefix fpc-aligned-,$(FPC_RAND_SEEDS)) \
            $(addprefix fpc-aligned-d-,$(FPC_RAND_SEEDS))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# Each target runs its cases and then checks their result lines, each of
# which carries the figure, the limit and pass or FAIL. A target with no
# result line fails.
FPC_TARGETS := rate latency ratio rejection limit-cycle antiwindup acquisition

FPC_TARGET_CASES_rate        := target-rate
FPC_TARGET_CASES_latency     := target-latency
FPC_TARGET_CASES_ratio       := target-ratio
FPC_TARGET_CASES_rejection   := target-rejection
FPC_TARGET_CASES_limit-cycle := target-limit-cycle-deadband target-limit-cycle-zero
FPC_TARGET_CASES_antiwindup  := target-antiwindup
FPC_TARGET_CASES_acquisition := target-acquisition-a target-acquisition-b \
                                target-acquisition-c target-acquisition-d

.PHONY: $(addprefix fpc-,$(FPC_TARGETS)) fpc-targets

define fpc_target_case
fpc-case-$(1): $(FPC_TB_SIM)
$(call fpc_run,$(1),$(FPC_TB_BUILD)/$(1))
endef

$(foreach target,$(FPC_TARGETS),$(foreach name,$(FPC_TARGET_CASES_$(target)),\
  $(eval $(call fpc_target_case,$(name)))))

define fpc_target
fpc-$(1): $(addprefix fpc-case-,$(FPC_TARGET_CASES_$(1)))
	@cat $(addprefix $(FPC_TB_BUILD)/,$(addsuffix /result.txt,$(FPC_TARGET_CASES_$(1)))) \
	  > $(FPC_TB_BUILD)/fpc-$(1).txt
	@cat $(FPC_TB_BUILD)/fpc-$(1).txt
	@grep -q '^RESULT fpc-$(1) ' $(FPC_TB_BUILD)/fpc-$(1).txt
	@! grep -v ' pass$$$$' $(FPC_TB_BUILD)/fpc-$(1).txt
endef

$(foreach target,$(FPC_TARGETS),$(eval $(call fpc_target,$(target))))

# The targets of under a minute each run in make test as well. Acquisition
# runs about 170,000 updates and stays outside.
FPC_TARGETS_CI := rate latency ratio rejection limit-cycle antiwindup

TESTS += $(addprefix fpc-,$(FPC_TARGETS_CI))

fpc-targets: $(addprefix fpc-,$(FPC_TARGETS))
