# =============================================================================
# syn.mk : synthesis and two-corner timing on ASAP7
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

# Unit lists leave out the package and the shared wrappers, which the lists
# of the two top levels carry themselves
SYN_FILES = $(abspath $(if $(filter cpd_top cpd_fpc_top,$(DESIGN)),,$(SYN_CORE)) \
            $(foreach list,$(SYN_FLIST),$(call syn_expand,$(list))))

# Modules above the flow's minimum size are kept as their own hierarchy. The
# front end gives every instance its own copy, so identical instances are
# still mapped one by one.
SYN_HIER ?= 1

# Units named here are left as black boxes, for a partial top level that fits
# the machine. Paths through them are not timed.
SYN_BLACKBOXES ?=

# Top-level parameter overrides, as name and value pairs ("ENGINE 1")
SYN_PARAMS ?=

# A run is named after its design unless it is one variant of it
SYN_NAME ?= $(DESIGN)$(if $(SYN_BLACKBOXES),_partial)

# -----------------------------------------------------------------------------
# Flow run, timing and summary
# -----------------------------------------------------------------------------
SYN_WORK     = $(abspath $(SYN_BUILD)/$(SYN_NAME))
SYN_RESULTS  = $(SYN_WORK)/results/asap7/$(DESIGN)/base
SYN_REPORTS  = $(SYN_WORK)/reports/asap7/$(DESIGN)/base
SYN_LOGS     = $(addprefix $(SYN_WORK)/logs/asap7/$(DESIGN)/base/,1_1_yosys_canonicalize.log 1_2_yosys.log)
SYN_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
               SYN_DESIGN=$(DESIGN) SYN_ROOT=$(CURDIR) SYN_FILES="$(SYN_FILES)" \
               SYNTH_HIERARCHICAL=$(SYN_HIER) SYNTH_BLACKBOXES="$(SYN_BLACKBOXES)" \
               VERILOG_TOP_PARAMS="$(SYN_PARAMS)"

.PHONY: synth synth-netlist synth-units synth-table synth-top synth-parts \
        $(addprefix synth-,$(SYN_UNITS))

# A netlist with black boxes is left untimed
synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYN_FLIST)" || { echo "synth: no file list for $(DESIGN)"; exit 1; }
	@mkdir -p $(SYN_WORK)
	rm -f $(SYN_WORK)/summary.json $(SYN_WORK)/sta.txt
	-{ git rev-parse --short HEAD && git status --short rtl; } > $(SYN_WORK)/commit.txt 2>&1
	TMPDIR=/tmp $(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v

	$(PYTHON) syn/summary.py --design $(DESIGN) --stat $(SYN_REPORTS)/synth_stat.txt \
	  --logs $(SYN_LOGS) --target "make synth-netlist DESIGN=$(DESIGN)" \
	  --out $(SYN_WORK)/summary.json

synth: synth-netlist
	$(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_WORK)/wc_libs.txt
	$(SYN_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p' > $(SYN_WORK)/bc_libs.txt
	SYN_LIBS="$$(cat $(SYN_WORK)/wc_libs.txt)" SYN_BC_LIBS="$$(cat $(SYN_WORK)/bc_libs.txt)" \
	  SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v SYN_DESIGN=$(DESIGN) SYN_SDC=syn/cpd.sdc \
	  SYN_PATHS=$(SYN_PATHS) sta -no_splash -exit syn/sta.tcl > $(SYN_WORK)/sta.txt 2>&1
	$(PYTHON) syn/summary.py --design $(DESIGN) --stat $(SYN_REPORTS)/synth_stat.txt \
	  --sta $(SYN_WORK)/sta.txt --logs $(SYN_LOGS) \
	  --target "make synth DESIGN=$(DESIGN)$(if $(SYN_PARAMS), SYN_PARAMS=\"$(SYN_PARAMS)\")" \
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
	$(PYTHON) syn/summary.py --table $(addprefix $(SYN_BUILD)/,$(addsuffix /summary.json,$(SYN_PARTS) cpd_top))

# -----------------------------------------------------------------------------
# Bottom-up cpd_top
# -----------------------------------------------------------------------------
# The whole design in one run needs more than 8 GB and three hours, because
# the front end gives each of the 16 engines its own copy. Each unit is
# therefore synthesized alone, the top level with every unit as a black box,
# and the netlists are joined and timed as one.
SYN_JOBS      ?= 2
SYN_TOP_WORK   = $(abspath $(SYN_BUILD)/cpd_top)
SYN_TOP_NET    = $(SYN_TOP_WORK)/results/asap7/cpd_top/base/1_2_yosys.v
SYN_TOP_LIBS   = $(SYN_TOP_WORK)/wc_libs.txt
SYN_TOP_BC     = $(SYN_TOP_WORK)/bc_libs.txt
SYN_TIME      := /usr/bin/time -f "Elapsed time: %E[h:]min:sec. Peak memory: %MKB."

# Units kept as hierarchies are those that need it to fit the machine
SYN_FLAT      := cpd_seq cpd_track cpd_chest cpd_ingest cpd_dbuf cpd_ctl
SYN_NESTED    := cpd_cwbuf cpd_acq cpd_outer cpd_llrmem

# Engines differ only in ENGINE == 0, ENGINE[0] and ENGINE == ENGINES - 1,
# so four variants stand for all 16
SYN_VARIANTS  := 0 1 2 15
SYN_ENGINE_OF := 0=0 1=1 2=2 3=1 4=2 5=1 6=2 7=1 8=2 9=1 10=2 11=1 12=2 13=1 14=2 15=15

SYN_PARTS     := cpd_top_glue cpd_inner_shell $(SYN_FLAT) \
                 $(addprefix cpd_inner_engine_e,$(SYN_VARIANTS)) $(SYN_NESTED)

# Flow settings of each part
syn_part_design = $(if $(filter cpd_top_glue,$(1)),cpd_top,$(if $(filter cpd_inner_shell,$(1)),cpd_inner,$(if \
                  $(filter cpd_inner_engine_e%,$(1)),cpd_inner_engine,$(1))))
syn_part_args   = $(if $(filter cpd_top_glue,$(1)),synth-netlist SYN_HIER=0 SYN_BLACKBOXES="$(SYN_UNITS)",$(if \
                  $(filter cpd_inner_shell,$(1)),synth-netlist SYN_HIER=0 SYN_BLACKBOXES=cpd_inner_engine,$(if \
                  $(filter cpd_inner_engine_e%,$(1)),synth SYN_HIER=0 SYN_PARAMS="ENGINE $(1:cpd_inner_engine_e%=%)",$(if \
                  $(filter $(SYN_FLAT),$(1)),synth SYN_HIER=0,synth SYN_HIER=1))))
syn_part_net    = $(SYN_BUILD)/$(1)/results/asap7/$(call syn_part_design,$(1))/base/1_2_yosys.v
syn_part_stat   = $(SYN_BUILD)/$(1)/reports/asap7/$(call syn_part_design,$(1))/base/synth_stat.txt

SYN_SOURCES   := $(shell find rtl -name '*.sv' -o -name '*.f') syn/config.mk syn/cpd.sdc

# A part whose timing fails still joins the netlist. Its own row fails the
# table at the end.
$(SYN_BUILD)/%.done: $(SYN_SOURCES)
	@mkdir -p $(SYN_BUILD)
	@rm -f $@ $(call syn_part_net,$*)
	-$(MAKE) --no-print-directory $(call syn_part_args,$*) DESIGN=$(call syn_part_design,$*) \
	  SYN_NAME=$* > $(SYN_BUILD)/$*.log 2>&1
	@test -f $(call syn_part_net,$*) || { echo "$*: no netlist, see $(SYN_BUILD)/$*.log"; exit 1; }
	@echo "$*: $$(tail -1 $(SYN_BUILD)/$*.log)"
	@touch $@

synth-parts: $(addprefix $(SYN_BUILD)/,$(addsuffix .done,$(SYN_PARTS)))

synth-top:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-parts
	@mkdir -p $(dir $(SYN_TOP_NET))
	rm -f $(SYN_TOP_WORK)/summary.json $(SYN_TOP_WORK)/sta.txt
	$(MAKE) --no-print-directory -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYN_TOP_WORK) SYN_DESIGN=cpd_top SYN_ROOT=$(CURDIR) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_TOP_LIBS)
	$(MAKE) --no-print-directory -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYN_TOP_WORK) SYN_DESIGN=cpd_top SYN_ROOT=$(CURDIR) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p' > $(SYN_TOP_BC)

	$(PYTHON) syn/stitch.py --top cpd_top --glue $(call syn_part_net,cpd_top_glue) \
	  --units $(foreach part,cpd_inner_shell $(SYN_FLAT) $(SYN_NESTED),$(call syn_part_net,$(part))) \
	  --variant-module cpd_inner_engine --variant-param ENGINE \
	  --variant $(foreach value,$(SYN_VARIANTS),$(value)=$(call syn_part_net,cpd_inner_engine_e$(value))) \
	  --variant-of $(SYN_ENGINE_OF) --expect MAX_M=128 EN_ACQ=1 \
	  --liberty $$(cat $(SYN_TOP_LIBS)) --interfaces $(SYN_TOP_WORK)/interfaces.v --out $(SYN_TOP_NET)

	for lib in $$(cat $(SYN_TOP_LIBS)); do echo "read_liberty -lib $$lib"; done > $(SYN_TOP_WORK)/check.ys
	echo "read_verilog $(SYN_TOP_WORK)/interfaces.v" >> $(SYN_TOP_WORK)/check.ys
	echo "hierarchy -check -top cpd_top" >> $(SYN_TOP_WORK)/check.ys
	TMPDIR=/tmp $(YOSYS) -q -l $(SYN_TOP_WORK)/check.log $(SYN_TOP_WORK)/check.ys
	! grep -n "Resizing cell port" $(SYN_TOP_WORK)/check.log

	SYN_LIBS="$$(cat $(SYN_TOP_LIBS))" SYN_BC_LIBS="$$(cat $(SYN_TOP_BC))" SYN_NETLIST=$(SYN_TOP_NET) \
	  SYN_DESIGN=cpd_top SYN_SDC=syn/cpd.sdc SYN_PATHS=$(SYN_PATHS) \
	  SYN_CROSSINGS=1 $(SYN_TIME) -o $(SYN_TOP_WORK)/sta_run.txt sta -no_splash -exit syn/sta.tcl \
	  > $(SYN_TOP_WORK)/sta.txt 2>&1
	-$(PYTHON) syn/summary.py --design cpd_top --sta $(SYN_TOP_WORK)/sta.txt \
	  --stat $(foreach part,cpd_top_glue cpd_inner_shell $(SYN_FLAT) $(SYN_NESTED),$(call syn_part_stat,$(part))) \
	  $(foreach value,$(SYN_VARIANTS),$(call syn_part_stat,cpd_inner_engine_e$(value)):$(words $(filter %=$(value),$(SYN_ENGINE_OF)))) \
	  --logs $(SYN_TOP_WORK)/sta_run.txt --target "make synth-top" --out $(SYN_TOP_WORK)/summary.json
	$(PYTHON) syn/summary.py --table $(addprefix $(SYN_BUILD)/,$(addsuffix /summary.json,$(SYN_PARTS) cpd_top))
