# =============================================================================
# fpc_cent.mk : controller centroid testbench and seed table check
# =============================================================================

FPC_CENT_BUILD  := $(BUILD_DIR)/fpc/cent
FPC_CENT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                   --top-module cpd_fpc_cent_tb -CFLAGS -O1 -j $(SIM_JOBS) $(SIM_VFLAGS)
FPC_CENT_RTL    := rtl/fpc/cpd_fpc_pkg.sv rtl/fpc/cpd_fpc_seed_pkg.sv rtl/fpc/cpd_fpc_cent.sv
FPC_CENT_TB     := dv/unit/fpc_cent/cpd_fpc_cent_tb.sv

TESTS += test-fpc-cent

.PHONY: test-fpc-cent fpc-seed

# -----------------------------------------------------------------------------
# Generated seed table stays in step with its script
# -----------------------------------------------------------------------------
fpc-seed:
	@mkdir -p $(FPC_CENT_BUILD)
	$(PYTHON) tools/gen_fpc_seed.py --out $(FPC_CENT_BUILD)/cpd_fpc_seed_pkg.sv
	verible-verilog-format --inplace $(FPC_CENT_BUILD)/cpd_fpc_seed_pkg.sv
	diff -q $(FPC_CENT_BUILD)/cpd_fpc_seed_pkg.sv rtl/fpc/cpd_fpc_seed_pkg.sv

# -----------------------------------------------------------------------------
# Centroid against the reference, every leading-one position
# -----------------------------------------------------------------------------
$(FPC_CENT_BUILD)/obj/cpd_fpc_cent_tb: $(FPC_CENT_RTL) $(FPC_CENT_TB)
	@mkdir -p $(FPC_CENT_BUILD)
	$(VERILATOR) $(FPC_CENT_VFLAGS) --Mdir $(FPC_CENT_BUILD)/obj $(FPC_CENT_RTL) $(FPC_CENT_TB) \
	  -o cpd_fpc_cent_tb > $(FPC_CENT_BUILD)/build.log 2>&1 || { cat $(FPC_CENT_BUILD)/build.log; exit 1; }

test-fpc-cent: fpc-seed $(FPC_CENT_BUILD)/obj/cpd_fpc_cent_tb
	$(PYTHON) dv/unit/fpc_cent/cent_ref.py --out $(FPC_CENT_BUILD)/case
	$(SIM_RUN) $(FPC_CENT_BUILD)/obj/cpd_fpc_cent_tb +case=$(FPC_CENT_BUILD)/case \
	  | tee $(FPC_CENT_BUILD)/run.log
	@grep -q "^PASS" $(FPC_CENT_BUILD)/run.log
