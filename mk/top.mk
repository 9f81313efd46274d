# =============================================================================
# top.mk : top-level testbench builds and scenarios
# =============================================================================

TOP_BUILD    := $(BUILD_DIR)/top
TOP_CASES    := dv/tests/cases
TOP_TB_FILES := dv/tb/cpd_fe_bfm.sv dv/tb/cpd_axil_master.sv dv/tb/cpd_axis_sink.sv \
                dv/tb/cpd_scoreboard.sv dv/tb/cpd_tb_top.sv
TOP_VFLAGS   := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                -Wno-style --top-module cpd_tb_top -CFLAGS -O2 -j 0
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

# Registers, counters, resets, weak links, header errors and MAX_M = 64
TOP_SCENARIOS += regs-default regs-max-m-64 regs-no-acq counters-m16 counters-drop \
                 srst-first-beat hard-reset-first-cycle weak-signal no-background \
                 header-errors record-overflow maxm64-rates-low maxm64-rates-high \
                 maxm64-change-64-16 maxm64-change-16-64

# Long scenarios: acceptance1 runs two 20-codeword bursts, about 440,000
# cycles and 5 to 10 minutes with its model
TOP_LONG      := acceptance1

TESTS += $(addprefix test-top-,$(TOP_SCENARIOS) $(TOP_LONG))

.PHONY: $(addprefix test-top-,$(TOP_SCENARIOS) $(TOP_LONG)) top-sims

# -----------------------------------------------------------------------------
# Simulators
# -----------------------------------------------------------------------------
# One simulator per build option set. Concurrent test targets share it, so
# the build runs under a lock, and a target that waited on the lock checks
# again whether the simulator is still out of date.
TOP_RTL := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)

$(TOP_BUILD)/sim_%/cpd_tb_top: $(TOP_RTL) $(TOP_TB_FILES)
	@mkdir -p $(TOP_BUILD)
	@test -f rtl/top/cpd_top.sv || { echo "top sim: rtl/top/cpd_top.sv is missing"; exit 1; }
	flock $(TOP_BUILD)/sim.lock sh -c '\
	  if [ -f $@ ] && [ -z "$$(find $^ -newer $@ | head -1)" ]; then exit 0; fi; \
	  $(VERILATOR) $(TOP_VFLAGS) $(addprefix -G,$(PARAMS_$*)) \
	    --Mdir $(TOP_BUILD)/sim_$* -f $(TOP_FLIST) $(TOP_TB_FILES) -o cpd_tb_top'
	@touch $@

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
	$(TOP_BUILD)/sim_$$$$(cat $(TOP_BUILD)/$(1)/build.txt)/cpd_tb_top \
	  $$$$(cat $(TOP_BUILD)/$(1)/plusargs.txt) > $(TOP_BUILD)/$(1)/sim.log 2>&1; \
	  status=$$$$?; grep -E 'MEASURE|MISMATCH|ERROR|WATCHDOG|LATENCY|TEST|expected|actual' \
	  $(TOP_BUILD)/$(1)/sim.log | head -60; \
	  test $$$$status -eq 0 && grep -q '^TEST PASSED' $(TOP_BUILD)/$(1)/sim.log
endef

$(foreach name,$(TOP_SCENARIOS) $(TOP_LONG),$(eval $(call top_scenario,$(name))))
