# =============================================================================
# buffers.mk : channel estimate and count buffer unit tests
# =============================================================================

BUF_BUILD  := $(BUILD_DIR)/buffers
BUF_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -CFLAGS -O1 -j 0
BUF_PKG    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_ram_sp.sv

TESTS += test-chest

.PHONY: test-chest chest-table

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
	$(BUF_BUILD)/chest/obj/tb_chest +case=$(BUF_BUILD)/chest | tee $(BUF_BUILD)/chest/run.log
	@grep -q "^PASS" $(BUF_BUILD)/chest/run.log
