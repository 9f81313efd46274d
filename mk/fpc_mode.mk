# =============================================================================
# fpc_mode.mk : smoke bench of the controller mode and output units
# =============================================================================

FPC_MODE_BUILD  := $(BUILD_DIR)/fpc_mode
FPC_MODE_TB_F   := dv/fpc/unit/mode/mode_tb.f
FPC_MODE_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                   --top-module cpd_fpc_mode_tb -CFLAGS -O0 -j $(SIM_JOBS) $(SIM_VFLAGS)
FPC_MODE_SRC    := $(shell cat $(FPC_MODE_TB_F)) $(FPC_MODE_TB_F)

TESTS += test-fpc-mode

.PHONY: test-fpc-mode

$(FPC_MODE_BUILD)/cpd_fpc_mode_tb: $(FPC_MODE_SRC)
	@mkdir -p $(FPC_MODE_BUILD)
	$(VERILATOR) $(FPC_MODE_VFLAGS) --Mdir $(FPC_MODE_BUILD)/obj -f $(FPC_MODE_TB_F) -o ../cpd_fpc_mode_tb

# The bench prints PASS only when every check held
test-fpc-mode: $(FPC_MODE_BUILD)/cpd_fpc_mode_tb
	$(SIM_RUN) $(FPC_MODE_BUILD)/cpd_fpc_mode_tb | tee $(FPC_MODE_BUILD)/run.log
	@grep -q "^PASS" $(FPC_MODE_BUILD)/run.log
