# =============================================================================
# fpc_signoff.mk : controller lint, elaboration, synthesis and layout
# =============================================================================

FPC_TOP          := cpd_fpc_top
FPC_FLIST        := rtl/fpc/fpc.f
FPC_LINT_WAIVERS := rtl/lint/cpd_fpc_lint.vlt
FPC_ELAB_DIR     := $(BUILD_DIR)/infra/elab/fpc

.PHONY: lint-fpc elab-fpc synth-fpc pnr-fpc

lint: lint-fpc
elab: elab-fpc

# -----------------------------------------------------------------------------
# Lint and elaboration
# -----------------------------------------------------------------------------
lint-fpc:
	@test -f rtl/fpc/$(FPC_TOP).sv || { echo "lint fpc: rtl/fpc/$(FPC_TOP).sv is missing"; exit 1; }
	$(VERILATOR) --lint-only -Wall --top-module $(FPC_TOP) $(FPC_LINT_WAIVERS) -f $(FPC_FLIST)
	$(SLANG) --top $(FPC_TOP) -f rtl/lint/slang.f -f $(FPC_FLIST)
	@echo "lint fpc: clean"

elab-fpc:
	@mkdir -p $(FPC_ELAB_DIR)
	TMPDIR=/tmp $(YOSYS) -q -l $(FPC_ELAB_DIR)/yosys.log \
	  -p "read_slang --top $(FPC_TOP) -f rtl/lint/slang.f -f $(FPC_FLIST)" \
	  -p "hierarchy -check -top $(FPC_TOP)" -p "proc" -p "flatten" \
	  -p "hierarchy -top $(FPC_TOP)" -p "check -nolatches" -p "stat" \
	  -p "write_rtlil $(FPC_ELAB_DIR)/design.il"
	$(PYTHON) dv/bin/elab_check.py --waivers $(ELAB_WAIVERS) \
	  --log $(FPC_ELAB_DIR)/yosys.log --rtlil $(FPC_ELAB_DIR)/design.il
	@echo "elab fpc: clean"

# -----------------------------------------------------------------------------
# Synthesis and layout, outside CI
# -----------------------------------------------------------------------------
SYN_FLIST_cpd_fpc_top := $(FPC_FLIST)

synth-fpc:
	$(MAKE) --no-print-directory synth DESIGN=$(FPC_TOP) SYN_HIER=0

pnr-fpc:
	$(MAKE) --no-print-directory pnr LAYOUT=$(FPC_TOP)

# -----------------------------------------------------------------------------
# Netlist checks, outside CI
# -----------------------------------------------------------------------------
FPC_SYN_NET ?= $(SYN_BUILD)/$(FPC_TOP)/results/asap7/$(FPC_TOP)/base/1_2_yosys.v

.PHONY: netlist-xcheck-fpc

netlist-xcheck-fpc:
	@test -f $(FPC_SYN_NET) || { echo "xcheck: no $(FPC_TOP) netlist at $(FPC_SYN_NET)"; exit 1; }
	$(XCHECK) --netlist $(FPC_SYN_NET) --top $(FPC_TOP) --out $(NETLIST_BUILD)/xcheck_$(FPC_TOP)

# -----------------------------------------------------------------------------
# Top-level test on the netlist, outside CI
# -----------------------------------------------------------------------------
# The controller's bench runs one closed-loop case on the synthesized netlist
# from random initial state, and the model replays its trace as for the RTL.
# The PDK's flops are replaced by the two-state models of dv/netlist, and the
# cover module by an empty one.
FPC_NETLIST_CASE  ?= closed-track
FPC_NETLIST_BUILD  = $(NETLIST_BUILD)/fpc
FPC_NETLIST_SIM    = $(FPC_NETLIST_BUILD)/sim/cpd_fpc_tb
FPC_NETLIST_TB    := rtl/pkg/cpd_pkg.sv rtl/fpc/cpd_fpc_pkg.sv \
                     $(filter-out %/cpd_fpc_cover.sv,$(FPC_TB_FILES)) dv/netlist/cpd_fpc_cover_netlist.sv

.PHONY: netlist-test-fpc

netlist-test-fpc:
	@test -f $(FPC_SYN_NET) || { echo "netlist test: no $(FPC_TOP) netlist at $(FPC_SYN_NET)"; exit 1; }
	@mkdir -p $(FPC_NETLIST_BUILD)
	/usr/bin/time -v -o $(FPC_NETLIST_BUILD)/build_time.txt $(VERILATOR) --binary --timing --assert \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --top-module cpd_fpc_tb \
	  $(SIM_XFLAGS) -DSYNTHESIS $(NETLIST_COPT) -j $(SIM_JOBS) --Mdir $(FPC_NETLIST_BUILD)/sim \
	  $(FPC_SYN_NET) $(NETLIST_VCELLS) $(FPC_NETLIST_TB) -o cpd_fpc_tb > $(FPC_NETLIST_BUILD)/build.log 2>&1 \
	  || { tail -30 $(FPC_NETLIST_BUILD)/build.log; exit 1; }
	$(MAKE) --no-print-directory FPC_TB_SIM=$(FPC_NETLIST_SIM) FPC_TB_BUILD=$(FPC_NETLIST_BUILD) \
	  test-fpc-$(FPC_NETLIST_CASE) SIM_NAME=netlist-test-fpc
