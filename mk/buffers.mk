# =============================================================================
# buffers.mk : channel estimate and count buffer unit tests
# =============================================================================

BUF_BUILD  := $(BUILD_DIR)/buffers
BUF_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -CFLAGS -O1 -j $(SIM_JOBS) $(SIM_VFLAGS)
BUF_PKG    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_ram_sp.sv

TESTS += test-chest test-chest-accuracy

.PHONY: test-chest test-chest-accuracy chest-table

# -----------------------------------------------------------------------------
# Generated table stays in step with its script
# -----------------------------------------------------------------------------
chest-table:
	@mkdir -p $(BUF_BUILD)
	$(PYTHON) tools/gen_chest_table.py --out $(BUF_BUILD)/cpd_chest_table_pkg.sv
	verible-verilog-format --inplace $(BUF_BUILD)/cpd_chest_table_pkg.sv
	diff -q $(BUF_BUILD)/cpd_chest_table_pkg.sv rtl/chest/cpd_chest_table_pkg.sv

# -----------------------------------------------------------------------------
# Channel estimate
# -----------------------------------------------------------------------------
test-chest: chest-table
	@mkdir -p $(BUF_BUILD)/chest
	$(PYTHON) dv/unit/chest/chest_ref.py --out $(BUF_BUILD)/chest
	$(VERILATOR) $(BUF_VFLAGS) --top-module tb_chest --Mdir $(BUF_BUILD)/chest/obj \
	  rtl/pkg/cpd_pkg.sv $(shell cat rtl/chest/chest.f) dv/unit/chest/tb_chest.sv -o tb_chest \
	  > $(BUF_BUILD)/chest/build.log 2>&1 || { cat $(BUF_BUILD)/chest/build.log; exit 1; }
	$(SIM_RUN) $(BUF_BUILD)/chest/obj/tb_chest +case=$(BUF_BUILD)/chest | tee $(BUF_BUILD)/chest/run.log
	@grep -q "^PASS" $(BUF_BUILD)/chest/run.log

# Slope and table error against the exact formula, limits as the chapter states
test-chest-accuracy:
	cd dv/unit/chest && $(PYTHON) chest_accuracy.py

# -----------------------------------------------------------------------------
# Count buffers, both buffer sizes
# -----------------------------------------------------------------------------
CWBUF_RTL := rtl/pkg/cpd_pkg.sv rtl/common/cpd_ram_sp.sv $(shell cat rtl/chest/chest.f rtl/cwbuf/cwbuf.f)
CWBUF_TB  := dv/tb/cpd_assert_holdoff.sv dv/tb/cpd_cover_hb.sv dv/unit/cwbuf/tb_cwbuf.sv

TESTS += test-cwbuf test-cwbuf-64

.PHONY: test-cwbuf test-cwbuf-64

test-cwbuf: MAX_M_TEST := 128
test-cwbuf-64: MAX_M_TEST := 64

test-cwbuf test-cwbuf-64:
	@mkdir -p $(BUF_BUILD)/cwbuf$(MAX_M_TEST)
	$(PYTHON) dv/unit/cwbuf/cwbuf_ref.py --max-m $(MAX_M_TEST) --out $(BUF_BUILD)/cwbuf$(MAX_M_TEST)
	$(VERILATOR) $(BUF_VFLAGS) --top-module tb_cwbuf -GMAX_M=$(MAX_M_TEST) \
	  --Mdir $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/obj $(CWBUF_RTL) $(CWBUF_TB) -o tb_cwbuf \
	  > $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/build.log 2>&1 || { cat $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/build.log; exit 1; }
	@fail=0; for c in $$(cat $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/scenarios.txt); do \
	  $(SIM_RUN) $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/obj/tb_cwbuf +case=$(BUF_BUILD)/cwbuf$(MAX_M_TEST)/$$c \
	    > $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/$$c.log 2>&1; \
	  echo "$$c: $$(grep -E '^(PASS|FAIL)' $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/$$c.log | tail -1)"; \
	  grep -q "^PASS" $(BUF_BUILD)/cwbuf$(MAX_M_TEST)/$$c.log || $(CASE_FAILED); \
	done; exit $$fail
