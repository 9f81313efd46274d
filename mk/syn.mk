# =============================================================================
# syn.mk : synthesis and slow corner timing on ASAP7
# =============================================================================

SYN_BUILD   := $(BUILD_DIR)/syn
DESIGN      ?= cpd_top
SYN_PATHS   ?= 20
SYN_UNITS   := cpd_ingest cpd_track cpd_chest cpd_cwbuf cpd_outer cpd_dbuf cpd_seq \
               cpd_llrmem cpd_inner cpd_ctl cpd_acq

# -----------------------------------------------------------------------------
# Sources of each design
# -----------------------------------------------------------------------------
SYN_CORE                   := rtl/pkg/cpd_pkg.sv rtl/common/cpd_maxstar.sv \
                              rtl/common/cpd_ram_sp.sv rtl/common/cpd_ram_1r1w.sv

SYN_FLIST_cpd_top          := rtl/cpd_top.f
SYN_FLIST_cpd_ingest       := rtl/ingest/ingest.f
SYN_FLIST_cpd_track        := rtl/ingest/ingest.f rtl/track/track.f
SYN_FLIST_cpd_chest        := rtl/chest/chest.f
SYN_FLIST_cpd_cwbuf        := rtl/cwbuf/cwbuf.f
SYN_FLIST_cpd_inner        := rtl/inner/inner.f
SYN_FLIST_cpd_inner_engine := rtl/inner/inner.f
SYN_FLIST_cpd_outer        := rtl/outer/outer.f
SYN_FLIST_cpd_dbuf         := rtl/dec/dec.f
SYN_FLIST_cpd_seq          := rtl/dec/dec.f
SYN_FLIST_cpd_llrmem       := rtl/dec/dec.f
SYN_FLIST_cpd_ctl          := rtl/ctl/ctl.f
SYN_FLIST_cpd_acq          := rtl/ingest/ingest.f rtl/acq/acq.f

SYN_FLIST ?= $(SYN_FLIST_$(DESIGN))

# Nested file lists are expanded in place and comments dropped
syn_expand = $(foreach word,$(filter-out -f,$(shell sed -e 's://.*$$::' $(1))),$(if \
             $(filter %.f,$(word)),$(call syn_expand,$(word)),$(word)))

# Unit lists leave out the package and the shared wrappers
SYN_FILES = $(abspath $(if $(filter cpd_top,$(DESIGN)),,$(SYN_CORE)) \
            $(foreach list,$(SYN_FLIST),$(call syn_expand,$(list))))

# Modules above the flow's minimum size are kept, so that each of the 16
# identical engines is mapped once
SYN_HIER ?= 1

# Units named here are left as black boxes, for a partial top level that fits
# the machine. Paths through them are not timed.
SYN_BLACKBOXES ?=

# The soft reset register of the top level, left out of timing like the ports
SYN_RESET_REGS_cpd_top := *u_srst.active_r*
SYN_RESET_REGS = $(or $(SYN_RESET_REGS_$(DESIGN)),none)

# -----------------------------------------------------------------------------
# Flow run, timing and summary
# -----------------------------------------------------------------------------
SYN_WORK     = $(abspath $(SYN_BUILD)/$(DESIGN)$(if $(SYN_BLACKBOXES),_partial))
SYN_RESULTS  = $(SYN_WORK)/results/asap7/$(DESIGN)/base
SYN_REPORTS  = $(SYN_WORK)/reports/asap7/$(DESIGN)/base
SYN_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
               SYN_DESIGN=$(DESIGN) SYN_ROOT=$(CURDIR) SYN_FILES="$(SYN_FILES)" \
               SYNTH_HIERARCHICAL=$(SYN_HIER) SYNTH_BLACKBOXES="$(SYN_BLACKBOXES)"

.PHONY: synth synth-units synth-table $(addprefix synth-,$(SYN_UNITS))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYN_FLIST)" || { echo "synth: no file list for $(DESIGN)"; exit 1; }
	@mkdir -p $(SYN_WORK)
	-{ git rev-parse --short HEAD && git status --short rtl; } > $(SYN_WORK)/commit.txt 2>&1
	TMPDIR=/tmp $(SYN_FLOW) synth
	$(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_WORK)/wc_libs.txt
	SYN_LIBS="$$(cat $(SYN_WORK)/wc_libs.txt)" SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	  SYN_DESIGN=$(DESIGN) SYN_SDC=syn/cpd.sdc SYN_PATHS=$(SYN_PATHS) \
	  SYN_RESET_REGS='$(SYN_RESET_REGS)' \
	  sta -no_splash -exit syn/sta.tcl > $(SYN_WORK)/sta_wc.txt 2>&1
	$(PYTHON) syn/summary.py --design $(DESIGN) --stat $(SYN_REPORTS)/synth_stat.txt \
	  --sta $(SYN_WORK)/sta_wc.txt \
	  --out $(SYN_WORK)/summary.json

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(MAKE) --no-print-directory synth DESIGN=$*

# Units one after another, so that at most one flow runs per make
synth-units:
	@mkdir -p $(SYN_BUILD)
	@fail=0; for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth DESIGN=$$unit > $(SYN_BUILD)/$$unit.log 2>&1 || fail=1; \
	  echo "$$unit: $$(tail -1 $(SYN_BUILD)/$$unit.log)"; \
	done; exit $$fail

synth-table:
	$(PYTHON) syn/summary.py --table $(addprefix $(SYN_BUILD)/,$(addsuffix /summary.json,cpd_top $(SYN_UNITS)))
