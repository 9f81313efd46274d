# =============================================================================
# rxfront.mk : slot assignment and tracking unit tests
# =============================================================================

RXF_BUILD  := $(BUILD_DIR)/rxfront
RXF_BIN    := $(RXF_BUILD)/obj/cpd_rxfront_tb
# Each case runs for well under a second, so the bench is compiled without
# optimization.
RXF_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM \
              -CFLAGS -O0 -j $(SIM_JOBS) --top-module cpd_rxfront_tb $(SIM_VFLAGS)
RXF_SRC    := rtl/pkg/cpd_pkg.sv $(shell cat rtl/ingest/ingest.f rtl/track/track.f) \
              dv/unit/rxfront/cpd_rxfront_tb.sv
RXF_INGEST := basic wrap ppm_pos ppm_neg m32 m64 m128 full winerr sat limit_low limit_high \
              carry_sat watch
RXF_TRACK  := mode64 nomode los pullin restart stop stoplate srst rst acq
RXF_TESTS  := $(addprefix test-ingest-,$(RXF_INGEST)) $(addprefix test-track-,$(RXF_TRACK))

TESTS += $(RXF_TESTS)

.PHONY: $(RXF_TESTS)

# -----------------------------------------------------------------------------
# Testbench build
# -----------------------------------------------------------------------------
$(RXF_BIN): $(RXF_SRC) dv/unit/rxfront/rxfront.f
	@mkdir -p $(RXF_BUILD)/obj
	$(VERILATOR) $(RXF_VFLAGS) --Mdir $(RXF_BUILD)/obj -f dv/unit/rxfront/rxfront.f \
	  -o cpd_rxfront_tb > $(RXF_BUILD)/build.log 2>&1 || { cat $(RXF_BUILD)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Cases, reference from the Python model of the timing chapter
# -----------------------------------------------------------------------------
$(addprefix test-ingest-,$(RXF_INGEST)): test-ingest-%: $(RXF_BIN)
	$(PYTHON) dv/unit/rxfront/rxfront_case.py --case $* --out $(RXF_BUILD)/cases/$*
	$(SIM_RUN) $(RXF_BIN) +case=$(RXF_BUILD)/cases/$*

$(addprefix test-track-,$(RXF_TRACK)): test-track-%: $(RXF_BIN)
	$(PYTHON) dv/unit/rxfront/rxfront_case.py --case $* --out $(RXF_BUILD)/cases/$*
	$(SIM_RUN) $(RXF_BIN) +case=$(RXF_BUILD)/cases/$*
