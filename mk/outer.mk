# =============================================================================
# outer.mk : outer decoder, decision buffer, sequencer and interleaver tests
# =============================================================================

OUTER_BUILD  := $(BUILD_DIR)/outer
OUTER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -j 0
OUTER_RTL    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_maxstar.sv rtl/common/cpd_ram_sp.sv \
                rtl/common/cpd_ram_1r1w.sv $(shell cat rtl/outer/outer.f rtl/dec/dec.f)
OUTER_DUMP   := PYTHONPATH=dv/model $(PYTHON) dv/model/dump_dec_case.py

# Outer phase cases: every rate, two signal levels and a single-iteration case
OUTER_CASES  := m16r13_easy m16r13_hard m16r13_first m16r12_easy m16r12_hard m16r12_first \
                m16r23_easy m16r23_hard m16r23_first

TESTS += test-outer

.PHONY: test-outer outer-cases

# -----------------------------------------------------------------------------
# Outer phase, bit exact against the decoder model
# -----------------------------------------------------------------------------
outer-cases:
	@mkdir -p $(OUTER_BUILD)/cases
	$(OUTER_DUMP) standard --out $(OUTER_BUILD)/cases --only m16

test-outer: outer-cases
	@mkdir -p $(OUTER_BUILD)/tb_outer
	$(VERILATOR) $(OUTER_VFLAGS) --top-module tb_outer --Mdir $(OUTER_BUILD)/tb_outer \
	  $(OUTER_RTL) dv/unit/outer/tb_outer.sv -o tb_outer
	@fail=0; for c in $(OUTER_CASES); do \
	  $(OUTER_BUILD)/tb_outer/tb_outer +case=$(OUTER_BUILD)/cases/$$c > $(OUTER_BUILD)/$$c.log 2>&1; \
	  grep -E "^(INFO|PASS|FAIL|ERROR)" $(OUTER_BUILD)/$$c.log | grep -v "iteration [2-8] " ; \
	  grep -q "^PASS" $(OUTER_BUILD)/$$c.log || fail=1; \
	done; exit $$fail
