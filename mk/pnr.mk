# =============================================================================
# pnr.mk : unit layouts on ASAP7 and netlist checks
# =============================================================================

PNR_BUILD := $(BUILD_DIR)/pnr
PNR_CORES ?= 2

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------
# Units under 40,000 cells are laid out whole. Larger units are laid out as
# one replicated element with its control, from a wrapper in syn/.
PNR_WHOLE    := cpd_chest cpd_seq cpd_ctl cpd_ingest cpd_track cpd_dbuf cpd_fpc_top
PNR_ELEMENTS := cpd_pnr_inner cpd_pnr_outer cpd_pnr_llr_bank cpd_pnr_cw_bank cpd_pnr_acq_fold

# One inner engine is past 40,000 cells, so its blocks are also laid out alone
PNR_BLOCKS   := cpd_inner_branch cpd_inner_recur cpd_inner_ext
PNR_LAYOUTS  := $(PNR_WHOLE) $(PNR_ELEMENTS) $(PNR_BLOCKS)

# Units nobody else changes go first
PNR_FIRST    := cpd_chest cpd_seq cpd_ctl cpd_pnr_inner cpd_pnr_outer cpd_pnr_llr_bank \
                cpd_pnr_cw_bank

PNR_FLIST_cpd_pnr_inner    := rtl/inner/inner.f syn/cpd_pnr_inner.sv
PNR_FLIST_cpd_pnr_outer    := rtl/outer/outer.f syn/cpd_pnr_outer.sv
PNR_FLIST_cpd_pnr_llr_bank := syn/cpd_pnr_llr_bank.sv
PNR_FLIST_cpd_pnr_cw_bank  := syn/cpd_pnr_cw_bank.sv
PNR_FLIST_cpd_pnr_acq_fold := rtl/ingest/ingest.f rtl/acq/acq.f syn/cpd_pnr_acq_fold.sv
PNR_FLIST_cpd_inner_branch := rtl/inner/inner.f
PNR_FLIST_cpd_inner_recur  := rtl/inner/inner.f
PNR_FLIST_cpd_inner_ext    := rtl/inner/inner.f

pnr_files = $(abspath $(if $(filter cpd_fpc_top,$(1)),,$(SYN_CORE)) $(foreach item,$(or $(PNR_FLIST_$(1)),$(SYN_FLIST_$(1))),\
            $(if $(filter %.f,$(item)),$(call syn_expand,$(item)),$(item))))

LAYOUT   ?= cpd_chest
PNR_WORK  = $(abspath $(PNR_BUILD)/$(LAYOUT))
PNR_FLOW  = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) \
            SYN_DESIGN=$(LAYOUT) SYN_ROOT=$(CURDIR) SYN_FILES="$(call pnr_files,$(LAYOUT))" \
            SYNTH_HIERARCHICAL=0 NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-figures pnr-first pnr-report $(addprefix pnr-,$(PNR_LAYOUTS))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter $(LAYOUT),$(PNR_LAYOUTS))" || { echo "pnr: no layout $(LAYOUT)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	-{ git rev-parse --short HEAD && git status --short rtl syn; } > $(PNR_WORK)/commit.txt 2>&1
	TMPDIR=/tmp $(PNR_FLOW) finish
	$(MAKE) --no-print-directory pnr-figures LAYOUT=$(LAYOUT)

# Per-corner figures of a finished layout, then its summary line
pnr-figures:
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_figures.tcl RUN_LOG_NAME_STEM=6_pnr_figures
	$(PYTHON) syn/pnr_report.py $(PNR_WORK)

$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%:
	$(MAKE) --no-print-directory pnr LAYOUT=$*

# One after another; run several make pnr LAYOUT=... side by side instead
pnr-first:
	@fail=0; for layout in $(PNR_FIRST); do \
	  $(MAKE) --no-print-directory pnr LAYOUT=$$layout > $(PNR_BUILD)/$$layout.log 2>&1 || fail=1; \
	done; exit $$fail

# Every layout that was asked for must have its reports
pnr-report:
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_BUILD)/,$(or $(PNR_REPORT_LAYOUTS),$(PNR_LAYOUTS)))

# -----------------------------------------------------------------------------
# Netlist checks
# -----------------------------------------------------------------------------
NETLIST_BUILD  := $(BUILD_DIR)/netlist
NETLIST_TOP    ?= $(SYN_BUILD)/cpd_top/results/asap7/cpd_top/base/1_2_yosys.v
ASAP7_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_MODELS := $(filter %.sv,$(shell sed -e 's://.*$$::' dv/models/cpd_fakeram.f))
XCHECK          = $(PYTHON) dv/netlist/xcheck.py --cells $(ASAP7_CELLS) --models $(NETLIST_MODELS)

# Routed netlists of the layouts (NETLIST_STAGE=1_2_yosys takes the
# synthesized one). The macro models are compiled with SYNTHESIS set, because
# Icarus reads no concurrent assertion.
NETLIST_STAGE ?= 6_final
pnr_netlist    = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/$(NETLIST_STAGE).v

.PHONY: netlist-xcheck netlist-xcheck-layouts netlist-xcheck-top netlist-test-top \
        $(addprefix netlist-xcheck-,$(PNR_LAYOUTS))

netlist-xcheck:
	@test -f $(call pnr_netlist,$(LAYOUT)) || { echo "xcheck: no $(NETLIST_STAGE) netlist of $(LAYOUT)"; exit 1; }
	$(XCHECK) --netlist $(call pnr_netlist,$(LAYOUT)) --top $(LAYOUT) \
	  --out $(NETLIST_BUILD)/xcheck_$(LAYOUT)_$(NETLIST_STAGE)

$(addprefix netlist-xcheck-,$(PNR_LAYOUTS)): netlist-xcheck-%:
	$(MAKE) --no-print-directory netlist-xcheck LAYOUT=$*

netlist-xcheck-layouts:
	@fail=0; for layout in $(or $(PNR_REPORT_LAYOUTS),$(PNR_LAYOUTS)); do \
	  $(MAKE) --no-print-directory netlist-xcheck LAYOUT=$$layout || fail=1; \
	done; exit $$fail

netlist-xcheck-top:
	@test -f $(NETLIST_TOP) || { echo "xcheck: no cpd_top netlist at $(NETLIST_TOP)"; exit 1; }
	$(XCHECK) --netlist $(NETLIST_TOP) --top cpd_top --out $(NETLIST_BUILD)/xcheck_cpd_top

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# The top-level testbench uses unpacked structs and concurrent assertions,
# which Icarus does not compile, so the netlist scenario runs in Verilator
# from random initial state, with the shell in dv/netlist in place of cpd_top.
# The case is one M = 16 codeword at rate 2/3, about 23,000 cycles with its
# decode.
NETLIST_CASE       ?= netlist-m16
NETLIST_JOBS       ?= 2

# Every kept module of this many cells or more is verilated and compiled on
# its own, so that no one step holds the whole netlist. The control file is
# generated from the netlist's module list.
NETLIST_HIER_CELLS ?= 20000

# The cover points probe nets inside cpd_top, so an empty cover module stands
# in for them. Two-state models replace the PDK's flops and latches.
NETLIST_TB_FILES    = $(filter-out dv/tb/cpd_cover.sv dv/tb/cpd_cover_hb.sv %.vlt,$(TOP_TB_FILES)) \
                      dv/netlist/cpd_cover_netlist.sv
NETLIST_VCELLS      = $(filter-out %_SEQ_RVT_TT_220101.v,$(ASAP7_CELLS)) dv/netlist/cpd_asap7_seq.sv
# The gate model is compiled without optimization. On the inner engine this
# halved the build and made the run 2.8 times slower, which at full size
# saves hours of build for minutes of run.
NETLIST_COPT       := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
NETLIST_VFLAGS      = --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                      -Wno-style -Wno-MULTIDRIVEN --top-module cpd_tb_top $(SIM_XFLAGS) \
                      -DSYNTHESIS --hierarchical $(NETLIST_COPT) -j $(NETLIST_JOBS)

netlist-test-top:
	@test -f $(NETLIST_TOP) || { echo "netlist test: no cpd_top netlist at $(NETLIST_TOP)"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)/$(NETLIST_CASE)
	$(TOP_MODEL) --case $(TOP_CASES)/$(NETLIST_CASE).json --out $(NETLIST_BUILD)/$(NETLIST_CASE)
	test "$$(cat $(NETLIST_BUILD)/$(NETLIST_CASE)/build.txt)" = default
	sed -e 's/^module cpd_top\b/module cpd_top_gate/' $(NETLIST_TOP) > $(NETLIST_BUILD)/cpd_top_gate.v
	$(PYTHON) dv/netlist/hier_blocks.py --netlist $(NETLIST_BUILD)/cpd_top_gate.v --top cpd_top_gate \
	  --min-cells $(NETLIST_HIER_CELLS) --out $(NETLIST_BUILD)/cpd_top_gate.vlt
	/usr/bin/time -v -o $(NETLIST_BUILD)/build_time.txt $(VERILATOR) $(NETLIST_VFLAGS) \
	  --Mdir $(NETLIST_BUILD)/sim_gate $(NETLIST_BUILD)/cpd_top_gate.vlt rtl/pkg/cpd_pkg.sv \
	  dv/netlist/cpd_top_netlist.sv $(NETLIST_BUILD)/cpd_top_gate.v $(NETLIST_VCELLS) \
	  $(NETLIST_MODELS) $(NETLIST_TB_FILES) -o cpd_tb_top
	$(NETLIST_BUILD)/sim_gate/cpd_tb_top +verilator+rand+reset+2 +verilator+seed+1 \
	  $$(cat $(NETLIST_BUILD)/$(NETLIST_CASE)/plusargs.txt) > $(NETLIST_BUILD)/$(NETLIST_CASE)/sim.log 2>&1; \
	  status=$$?; grep -E 'MISMATCH|ERROR|WATCHDOG|TEST' $(NETLIST_BUILD)/$(NETLIST_CASE)/sim.log | head -40; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' $(NETLIST_BUILD)/$(NETLIST_CASE)/sim.log
