# =============================================================================
# infra.mk : RAM wrapper tests
# =============================================================================

RAM_BUILD      := $(BUILD_DIR)/infra/ram
RAM_VFLAGS     := --binary --timing --assert -Wall -Wno-fatal --top-module cpd_ram_tb \
                  -CFLAGS -O0 -j $(SIM_JOBS) $(SIM_VFLAGS)

TESTS += test-ram test-ram-macros

.PHONY: test-ram test-ram-macros

# -----------------------------------------------------------------------------
# Flop arrays and macro mapping
# -----------------------------------------------------------------------------
test-ram:
	@mkdir -p $(RAM_BUILD)/flops
	$(VERILATOR) $(RAM_VFLAGS) -GMAPPED=0 --Mdir $(RAM_BUILD)/flops \
	  -f dv/unit/ram/cpd_ram_tb.f -o cpd_ram_tb
	$(SIM_RUN) $(RAM_BUILD)/flops/cpd_ram_tb

test-ram-macros:
	@mkdir -p $(RAM_BUILD)/macros
	$(VERILATOR) $(RAM_VFLAGS) -GMAPPED=1 +define+CPD_RAM_MACROS --Mdir $(RAM_BUILD)/macros \
	  -f dv/models/cpd_fakeram.f -f dv/unit/ram/cpd_ram_tb.f -o cpd_ram_tb
	$(SIM_RUN) $(RAM_BUILD)/macros/cpd_ram_tb

# -----------------------------------------------------------------------------
# Top level on the macro mapping (outside CI)
# -----------------------------------------------------------------------------
TOP_MACRO_BUILD := $(BUILD_DIR)/infra/topmacro
TOP_MACRO_CASE  ?= header-mode

.PHONY: top-macros

top-macros:
	@mkdir -p $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)
	$(TOP_MODEL) --case $(TOP_CASES)/$(TOP_MACRO_CASE).json --out $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)
	@test "$$(cat $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)/build.txt)" = default || \
	  { echo "top-macros: $(TOP_MACRO_CASE) does not run on the default build"; exit 1; }
	$(VERILATOR) $(TOP_VFLAGS) +define+CPD_RAM_MACROS --Mdir $(TOP_MACRO_BUILD)/sim_default \
	  -f dv/models/cpd_fakeram.f -f $(TOP_FLIST) $(TOP_TB_FILES) -o cpd_tb_top
	$(SIM_RUN) $(TOP_MACRO_BUILD)/sim_default/cpd_tb_top $$(cat $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)/plusargs.txt) \
	  > $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)/sim.log 2>&1; status=$$?; \
	  grep -E 'MEASURE|MISMATCH|ERROR|TEST' $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)/sim.log | head -20; \
	  test $$status -eq 0 && grep -q '^TEST PASSED' $(TOP_MACRO_BUILD)/$(TOP_MACRO_CASE)/sim.log

# -----------------------------------------------------------------------------
# Read-during-write behaviour of the macro models
# -----------------------------------------------------------------------------
# RAM_RDW=new makes a register file write through when a read meets a write on
# one address, and a single-port RAM show the word it writes. RAM_RDW=x returns
# a fresh random word in both cases. Either option also maps the wrappers onto
# the macro models, in every Verilator build of the run.
RAM_RDW            ?=
RAM_RDW_DEFINE_new := CPD_RAM_RDW_NEW
RAM_RDW_DEFINE_x   := CPD_RAM_RDW_X

ifneq ($(RAM_RDW),)
ifeq ($(RAM_RDW_DEFINE_$(RAM_RDW)),)
$(error RAM_RDW=$(RAM_RDW) is not an option, use new or x)
endif
# Several benches are only rebuilt when a source changes, so a run under the
# option must not share their build folders with the default runs.
ifeq ($(abspath $(BUILD_DIR)),$(abspath build))
$(error RAM_RDW=$(RAM_RDW) needs its own build folder, such as BUILD_DIR=build/rdw_$(RAM_RDW))
endif
# The bench flags are fixed as each fragment is read, so the option goes on
# the Verilator command. -y finds the models where a bench does not list them.
VERILATOR := $(VERILATOR) +define+CPD_RAM_MACROS +define+$(RAM_RDW_DEFINE_$(RAM_RDW)) -y dv/models
endif

# -----------------------------------------------------------------------------
# Decision buffers on write-through register files
# -----------------------------------------------------------------------------
# The bench of test-dec with the RAMs on the macro models in the write-through
# option, one case a rate. The drain merges into words it has just written.
RDW_BUILD     := $(BUILD_DIR)/infra/rdw
RDW_DEC_CASES := m16r13_easy m16r12_first m16r23_hard

TESTS += test-dec-rdw-new

.PHONY: test-dec-rdw-new

# Cases are written to a folder of their own, because this fragment's targets
# run beside those of outer.mk, whose case folder is rewritten by each target.
test-dec-rdw-new:
	@rm -rf $(RDW_BUILD)/cases
	@mkdir -p $(RDW_BUILD)/cases $(RDW_BUILD)/tb_dec
	@for c in $(RDW_DEC_CASES); do \
	  $(OUTER_DUMP) standard --out $(RDW_BUILD)/cases --only $$c > /dev/null || exit 1; \
	done
	$(VERILATOR) $(OUTER_VFLAGS) $(DEC_COPT) +define+CPD_RAM_MACROS +define+CPD_RAM_RDW_NEW \
	  --top-module tb_dec --Mdir $(RDW_BUILD)/tb_dec -f dv/models/cpd_fakeram.f $(OUTER_RTL) \
	  dv/unit/dec/tb_dec.sv -o tb_dec > $(RDW_BUILD)/build.log 2>&1 || { cat $(RDW_BUILD)/build.log; exit 1; }
	$(SIM_RUN) $(RDW_BUILD)/tb_dec/tb_dec \
	  +cases=$(subst $(eval) ,$(comma),$(addprefix $(RDW_BUILD)/cases/,$(RDW_DEC_CASES))) \
	  > $(RDW_BUILD)/tb_dec.log 2>&1; grep -E "^(PASS|FAIL|ERROR|RDW)|%Error" $(RDW_BUILD)/tb_dec.log
	@grep -q "^PASS" $(RDW_BUILD)/tb_dec.log

# -----------------------------------------------------------------------------
# Mutant runs
# -----------------------------------------------------------------------------
# The mutant runner sets both, because one failing case is enough to kill a
# mutant. STOP_AT_FAIL=1 ends a unit target at its first failing case, which
# the case loops report through CASE_FAILED. UNIT_COPT replaces the -O1 of
# the acquisition bench, whose build costs more than its short failing runs.
# The count buffer bench keeps -O1, because without optimization its cases
# cost more than the build saves.
# Left empty, every case runs and each bench keeps its own level.
STOP_AT_FAIL ?=
UNIT_COPT    ?=
CASE_FAILED   = { fail=1; test -z "$(STOP_AT_FAIL)" || exit 1; }
