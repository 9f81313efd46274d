# =============================================================================
# inner.mk : inner decoder unit tests
# =============================================================================

INNER_BUILD  := $(BUILD_DIR)/inner
INNER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 -j $(SIM_JOBS) \
                $(SIM_VFLAGS)
INNER_RTL    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_maxstar.sv rtl/common/cpd_ram_1r1w.sv \
                $(shell cat rtl/inner/inner.f)
INNER_DUMP   := PYTHONPATH=dv/model $(PYTHON) dv/model/dump_dec_case.py case \
                --out $(INNER_BUILD)/cases --iterations 3

# Name, M, rate, ns and nb of each case. Every M runs near the threshold and
# well above it. The strong case has no background and a saturated metric
# table, and the weak one a nearly flat table.
INNER_CASES  := m16_easy:16:2/3:2.4:0.05 m16_hard:16:2/3:1.2:0.05 \
                m32_easy:32:1/2:2.2:0.05 m32_hard:32:1/3:1.0:0.05 \
                m64_easy:64:1/2:2.0:0.05 m64_hard:64:2/3:1.8:0.05 \
                m128_easy:128:1/3:1.5:0.05 m128_hard:128:1/2:1.1:0.05 \
                m16_strong:16:1/3:6.0:0.0 m64_weak:64:1/3:0.3:1.0

# Further soft resets in the interrupted phase, which runs at M=32 for an M=16
# case and at M=16 otherwise: in the drain after its last window slot, and in
# its first cycles
INNER_SRST   := m16_easy:525 m64_hard:330 m128_easy:3

TESTS += test-inner

.PHONY: test-inner

# -----------------------------------------------------------------------------
# Inner phases, bit exact against the decoder model
# -----------------------------------------------------------------------------
INNER_STAMP  := $(INNER_BUILD)/cases/written

$(INNER_STAMP): dv/model/dump_dec_case.py $(wildcard dv/model/cpd_model/*.py) mk/inner.mk
	@mkdir -p $(INNER_BUILD)/cases
	@rm -f $@
	@for c in $(INNER_CASES); do \
	  IFS=: read name m rate ns nb <<< "$$c"; \
	  $(INNER_DUMP) --name $$name --m $$m --rate $$rate --ns $$ns --nb $$nb || exit 1; \
	done
	@touch $@

MUTANT_SHARED += $(INNER_BUILD)/cases

$(INNER_BUILD)/tb/cpd_inner_tb: $(INNER_RTL) dv/unit/inner/cpd_inner_tb.sv
	@mkdir -p $(INNER_BUILD)/tb
	$(VERILATOR) $(INNER_VFLAGS) --top-module cpd_inner_tb --Mdir $(INNER_BUILD)/tb \
	  $(INNER_RTL) dv/unit/inner/cpd_inner_tb.sv -o cpd_inner_tb

test-inner: $(INNER_STAMP) $(INNER_BUILD)/tb/cpd_inner_tb
	@fail=0; for c in $(INNER_CASES); do \
	  name=$${c%%:*}; \
	  $(SIM_RUN) $(INNER_BUILD)/tb/cpd_inner_tb +case=$(INNER_BUILD)/cases/$$name +srst_at=200 \
	    > $(INNER_BUILD)/$$name.log 2>&1; \
	  grep -E "^(INFO|PASS|FAIL|ERROR)" $(INNER_BUILD)/$$name.log | grep -v "image matches"; \
	  grep -q "^PASS" $(INNER_BUILD)/$$name.log || $(CASE_FAILED); \
	done; \
	for c in $(INNER_SRST); do \
	  name=$${c%%:*}; \
	  $(SIM_RUN) $(INNER_BUILD)/tb/cpd_inner_tb +case=$(INNER_BUILD)/cases/$$name +srst_at=$${c##*:} \
	    > $(INNER_BUILD)/$${name}_srst.log 2>&1; \
	  grep -E "^(INFO soft|PASS|FAIL|ERROR)" $(INNER_BUILD)/$${name}_srst.log; \
	  grep -q "^PASS" $(INNER_BUILD)/$${name}_srst.log || $(CASE_FAILED); \
	done; exit $$fail

# -----------------------------------------------------------------------------
# The MAX_M = 64 build, with the RAMs mapped onto the PDK macro models
# -----------------------------------------------------------------------------
# Built without coverage counters, which double the build. MAX_M changes only
# sizes in the inner decoder, whose lines test-inner counts, and the macro
# branch of the RAM wrapper is counted by test-ram-macros.
INNER_CASES_64  := m16_easy m64_hard
INNER_VFLAGS_64 := $(filter-out $(SIM_COVFLAGS),$(INNER_VFLAGS))

TESTS += test-inner-max64

.PHONY: test-inner-max64

$(INNER_BUILD)/tb64/cpd_inner_tb: $(INNER_RTL) dv/unit/inner/cpd_inner_tb.sv $(wildcard dv/models/*.sv)
	@mkdir -p $(INNER_BUILD)/tb64
	$(VERILATOR) $(INNER_VFLAGS_64) -GMAX_M=64 +define+CPD_RAM_MACROS --top-module cpd_inner_tb \
	  --Mdir $(INNER_BUILD)/tb64 -f dv/models/cpd_fakeram.f $(INNER_RTL) \
	  dv/unit/inner/cpd_inner_tb.sv -o cpd_inner_tb

test-inner-max64: $(INNER_STAMP) $(INNER_BUILD)/tb64/cpd_inner_tb
	@fail=0; for name in $(INNER_CASES_64); do \
	  $(SIM_RUN) $(INNER_BUILD)/tb64/cpd_inner_tb +case=$(INNER_BUILD)/cases/$$name \
	    > $(INNER_BUILD)/max64_$$name.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $(INNER_BUILD)/max64_$$name.log; \
	  grep -q "^PASS" $(INNER_BUILD)/max64_$$name.log || $(CASE_FAILED); \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Recursion step against max* and normalization, random and end values
# -----------------------------------------------------------------------------
TESTS += test-inner-recur

.PHONY: test-inner-recur

INNER_RECUR_RTL := rtl/pkg/cpd_pkg.sv rtl/inner/cpd_inner_pkg.sv rtl/inner/cpd_inner_recur.sv

$(INNER_BUILD)/recur/cpd_inner_recur_tb: $(INNER_RECUR_RTL) dv/unit/inner/cpd_inner_recur_tb.sv
	@mkdir -p $(INNER_BUILD)/recur
	$(VERILATOR) $(INNER_VFLAGS) --top-module cpd_inner_recur_tb --Mdir $(INNER_BUILD)/recur \
	  $(INNER_RECUR_RTL) dv/unit/inner/cpd_inner_recur_tb.sv -o cpd_inner_recur_tb

test-inner-recur: $(INNER_BUILD)/recur/cpd_inner_recur_tb
	@$(SIM_RUN) $(INNER_BUILD)/recur/cpd_inner_recur_tb > $(INNER_BUILD)/recur.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)" $(INNER_BUILD)/recur.log; \
	  grep -q "^PASS" $(INNER_BUILD)/recur.log
