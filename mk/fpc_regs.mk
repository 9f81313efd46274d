# =============================================================================
# fpc_regs.mk : controller register header check and register unit bench
# =============================================================================

FPC_REGS_TESTS := test-fpc-regs-header

TESTS += $(FPC_REGS_TESTS)

.PHONY: $(FPC_REGS_TESTS)

# The chapter gives 209 values (make test-fpc-regs-header), so fewer than 200
# means a table was missed.
test-fpc-regs-header:
	$(PYTHON) sw/check_regs.py --kind fpc --min-values 200 --header sw/cpd_fpc_regs.h \
	  --datasheet doc/fpc/interface.rst

FPC_REGS_BUILD  := $(BUILD_DIR)/fpc_regs
FPC_REGS_TB_F   := dv/fpc/unit/regs/regs_tb.f
FPC_REGS_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                   --top-module cpd_fpc_regs_tb -CFLAGS -O0 -j $(SIM_JOBS) $(SIM_VFLAGS)
FPC_REGS_SRC    := $(wildcard rtl/fpc/*.sv dv/fpc/unit/regs/*)

TESTS += test-fpc-regs

.PHONY: test-fpc-regs

$(FPC_REGS_BUILD)/sim/cpd_fpc_regs_tb: $(FPC_REGS_SRC)
	@mkdir -p $(FPC_REGS_BUILD)
	$(VERILATOR) $(FPC_REGS_VFLAGS) --Mdir $(FPC_REGS_BUILD)/sim -f $(FPC_REGS_TB_F) \
	  -o cpd_fpc_regs_tb

test-fpc-regs: $(FPC_REGS_BUILD)/sim/cpd_fpc_regs_tb
	$(SIM_RUN) $<
