# =============================================================================
# outer.mk : outer decoder, decision buffer, sequencer and interleaver tests
# =============================================================================

OUTER_BUILD  := $(BUILD_DIR)/outer
OUTER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -j 0
OUTER_RTL    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_maxstar.sv rtl/common/cpd_ram_sp.sv \
                rtl/common/cpd_ram_1r1w.sv $(shell cat rtl/outer/outer.f rtl/dec/dec.f)
OUTER_DUMP   := PYTHONPATH=dv/model $(PYTHON) dv/model/dump_dec_case.py
comma        := ,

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

# -----------------------------------------------------------------------------
# Sequencer, decision buffers and CRC pass with a stand-in inner phase
# -----------------------------------------------------------------------------
OUTER_DEC_CASES := m16r13_easy m16r12_first m16r23_hard m16r13_hard m16r12_easy m16r23_first \
                   m16r12_limit3 m16r23_easy

TESTS += test-dec

.PHONY: test-dec

$(OUTER_BUILD)/cases/m16r12_limit3/mode.txt:
	$(OUTER_DUMP) case --out $(OUTER_BUILD)/cases --name m16r12_limit3 --m 16 --rate 1/2 \
	  --ns 1.6 --nb 0.05 --iterations 3 --early-stop 0

test-dec: outer-cases $(OUTER_BUILD)/cases/m16r12_limit3/mode.txt
	@mkdir -p $(OUTER_BUILD)/tb_dec
	$(VERILATOR) $(OUTER_VFLAGS) --top-module tb_dec --Mdir $(OUTER_BUILD)/tb_dec \
	  $(OUTER_RTL) dv/unit/dec/tb_dec.sv -o tb_dec
	$(OUTER_BUILD)/tb_dec/tb_dec \
	  +cases=$(subst $(eval) ,$(comma),$(addprefix $(OUTER_BUILD)/cases/,$(OUTER_DEC_CASES))) \
	  > $(OUTER_BUILD)/tb_dec.log 2>&1; grep -E "^(INFO|PASS|FAIL|ERROR)" $(OUTER_BUILD)/tb_dec.log
	@grep -q "^PASS" $(OUTER_BUILD)/tb_dec.log
