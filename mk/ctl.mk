# =============================================================================
# ctl.mk : control unit testbench and register header check
# =============================================================================

CTL_BUILD   := $(BUILD_DIR)/ctl
CTL_TB_F    := dv/unit/ctl/ctl_tb.f
# Every run of this bench takes well under a second, so it is compiled
# without optimization, which halves the build.
CTL_VFLAGS  := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
               --top-module cpd_ctl_tb +incdir+dv/unit/ctl -CFLAGS -O0 -j $(SIM_JOBS) $(SIM_VFLAGS)
CTL_SRC     := $(wildcard rtl/pkg/*.sv rtl/ctl/*.sv rtl/ctl/*.f dv/unit/ctl/*)

# Unit builds: default, MAX_M = 64 and EN_ACQ = 0
CTL_BUILDS         := default max_m_64 no_acq
CTL_PARAMS_default :=
CTL_PARAMS_max_m_64 := -GMAX_M=64
CTL_PARAMS_no_acq  := -GEN_ACQ=0

CTL_TESTS := test-ctl-regs test-ctl-regs-m64 test-ctl-regs-noacq test-ctl-records \
             test-ctl-srst test-ctl-overflow test-ctl-reset test-ctl-header test-ctl-live \
             test-ctl-live-noacq test-ctl-srst-states test-ctl-long-stall test-ctl-abandon \
             test-ctl-arm-race test-ctl-stale-header test-ctl-start-drain \
             test-ctl-arm-enable

TESTS += $(CTL_TESTS)

.PHONY: $(CTL_TESTS)

$(CTL_BUILD)/sim_%/cpd_ctl_tb: $(CTL_SRC)
	@mkdir -p $(CTL_BUILD)
	flock $(CTL_BUILD)/sim.lock $(VERILATOR) $(CTL_VFLAGS) $(CTL_PARAMS_$*) \
	  --Mdir $(CTL_BUILD)/sim_$* -f $(CTL_TB_F) -o cpd_ctl_tb

# Each run takes a test name and a list of seeds
define ctl_run
	for seed in $(3); do \
	  $(SIM_RUN) $(CTL_BUILD)/sim_$(1)/cpd_ctl_tb +TEST=$(2) +SEED=$$seed || exit 1; \
	done
endef

test-ctl-regs: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,regs,1)

test-ctl-regs-m64: $(CTL_BUILD)/sim_max_m_64/cpd_ctl_tb
	$(call ctl_run,max_m_64,regs,1)

test-ctl-regs-noacq: $(CTL_BUILD)/sim_no_acq/cpd_ctl_tb
	$(call ctl_run,no_acq,regs,1)

test-ctl-records: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,records,1 2 3 4 5 6 7 8)

test-ctl-srst: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,srst,1 2 3 4 5 6 7 8)

test-ctl-overflow: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,overflow,1 2)

test-ctl-reset: $(CTL_BUILD)/sim_default/cpd_ctl_tb $(CTL_BUILD)/sim_no_acq/cpd_ctl_tb
	$(call ctl_run,default,reset,1 2 3 4)
	$(call ctl_run,no_acq,reset,1 2)

test-ctl-live: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,live,1 2 3)

test-ctl-live-noacq: $(CTL_BUILD)/sim_no_acq/cpd_ctl_tb
	$(call ctl_run,no_acq,live,1 2 3)

test-ctl-srst-states: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,srst_states,1)

test-ctl-long-stall: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,long_stall,1)

test-ctl-abandon: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,abandon,1)

test-ctl-arm-race: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,arm_race,1)

test-ctl-stale-header: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,stale_header,1 2)

test-ctl-start-drain: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,start_drain,1)

test-ctl-arm-enable: $(CTL_BUILD)/sim_default/cpd_ctl_tb
	$(call ctl_run,default,arm_enable,1)

test-ctl-header:
	$(PYTHON) sw/check_regs.py --header sw/cpd_regs.h --datasheet doc/interface.rst
