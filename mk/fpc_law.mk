# =============================================================================
# fpc_law.mk : fine-pointing control law unit test and lint
# =============================================================================

FPC_LAW_BUILD  := $(BUILD_DIR)/fpc_law
FPC_LAW_BIN    := $(FPC_LAW_BUILD)/obj/tb_law
FPC_LAW_TB_F   := dv/unit/law/law_tb.f
FPC_LAW_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS $(or $(UNIT_COPT),-O1) -j $(SIM_JOBS) --top-module tb_law $(SIM_VFLAGS)
FPC_LAW_RTL    := rtl/fpc/cpd_fpc_pkg.sv rtl/fpc/cpd_fpc_mac.sv rtl/fpc/cpd_fpc_drive.sv \
                  rtl/fpc/cpd_fpc_law.sv
FPC_LAW_SRC    := $(FPC_LAW_RTL) $(FPC_LAW_TB_F) $(wildcard dv/unit/law/*)
FPC_LAW_SEEDS  := 1 2 3 4
FPC_LAW_TICKS  := 20000

FPC_LAW_TESTS  := test-fpc-law test-fpc-law-lint

TESTS += $(FPC_LAW_TESTS)

.PHONY: $(FPC_LAW_TESTS)

# -----------------------------------------------------------------------------
# Testbench build
# -----------------------------------------------------------------------------
$(FPC_LAW_BIN): $(FPC_LAW_SRC)
	@mkdir -p $(FPC_LAW_BUILD)/obj
	$(VERILATOR) $(FPC_LAW_VFLAGS) --Mdir $(FPC_LAW_BUILD)/obj -f $(FPC_LAW_TB_F) -o tb_law \
	  > $(FPC_LAW_BUILD)/build.log 2>&1 || { cat $(FPC_LAW_BUILD)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Random loop sets, plans and centroids against the reference, several seeds
# -----------------------------------------------------------------------------
# The generator fails a seed that misses a corner case, and a run passes only
# on the bench's own PASS line.
test-fpc-law: $(FPC_LAW_BIN)
	@set -e; for seed in $(FPC_LAW_SEEDS); do \
	  out=$(FPC_LAW_BUILD)/seed$$seed; mkdir -p $$out; \
	  $(PYTHON) dv/unit/law/law_gen.py --seed $$seed --ticks $(FPC_LAW_TICKS) \
	    --out $$out/stim.txt > $$out/gen.log || { cat $$out/gen.log; exit 1; }; \
	  $(SIM_RUN) $(FPC_LAW_BIN) +stim=$$out/stim.txt > $$out/sim.log 2>&1 || \
	    { cat $$out/sim.log; exit 1; }; \
	  grep -q '^tb_law: PASS' $$out/sim.log || { cat $$out/sim.log; exit 1; }; \
	  grep '^tb_law: PASS' $$out/sim.log; \
	done

# -----------------------------------------------------------------------------
# Lint of the law's modules
# -----------------------------------------------------------------------------
test-fpc-law-lint:
	@mkdir -p $(FPC_LAW_BUILD)
	$(VERILATOR) --lint-only -Wall --top-module cpd_fpc_law rtl/lint/cpd_fpc_lint.vlt \
	  $(FPC_LAW_RTL)
	$(SLANG) --top cpd_fpc_law $(FPC_LAW_RTL)
