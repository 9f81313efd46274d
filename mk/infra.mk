# =============================================================================
# infra.mk : RAM wrapper tests
# =============================================================================

RAM_BUILD      := $(BUILD_DIR)/infra/ram
RAM_VFLAGS     := --binary --timing --assert -Wall -Wno-fatal --top-module cpd_ram_tb \
                  -CFLAGS -O1 -j 0

TESTS += test-ram test-ram-macros

.PHONY: test-ram test-ram-macros

# -----------------------------------------------------------------------------
# Flop arrays and macro mapping
# -----------------------------------------------------------------------------
test-ram:
	@mkdir -p $(RAM_BUILD)/flops
	$(VERILATOR) $(RAM_VFLAGS) -GMAPPED=0 --Mdir $(RAM_BUILD)/flops \
	  -f dv/unit/ram/cpd_ram_tb.f -o cpd_ram_tb
	$(RAM_BUILD)/flops/cpd_ram_tb

test-ram-macros:
	@mkdir -p $(RAM_BUILD)/macros
	$(VERILATOR) $(RAM_VFLAGS) -GMAPPED=1 +define+CPD_RAM_MACROS --Mdir $(RAM_BUILD)/macros \
	  -f dv/models/cpd_fakeram.f -f dv/unit/ram/cpd_ram_tb.f -o cpd_ram_tb
	$(RAM_BUILD)/macros/cpd_ram_tb
