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
