# =============================================================================
# acq.mk : acquisition unit tests and acceptance runs
# =============================================================================

ACQ_BUILD  := $(BUILD_DIR)/acq
ACQ_BIN    := $(ACQ_BUILD)/obj/tb_acq
ACQ_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              -CFLAGS $(or $(UNIT_COPT),-O1) -j 2 --top-module tb_acq $(SIM_VFLAGS)
ACQ_SRC    := $(shell cat rtl/acq/acq.f rtl/ingest/ingest.f rtl/track/track.f | grep -v '^//') \
              dv/unit/acq/tb_acq.sv dv/unit/acq/acq_tb.f
ACQ_CASES  := ppm0 ppm_pos ppm_neg slip_pos slip_neg full8 nb0 bgonly miss srst reset winerr \
              watch16 watch32 watch64 watch128 stop enable cut
ACQ_LONG   := long16 long128 follow16 follow128
ACQ_ENDS   := end_ns8_c2_nb00 end_ns8_c2_nb02 end_ns12_c3_nb05 next_ns8_c2_d2000 \
              next_ns8_c2_d5000 next_ns8_c2_d8000 next_ns8_c2_d11000 tail floor_nb00 floor_nb02 \
              weaker_ns4 weaker_ns8 weakerlos_ns4 hdrtail_ns4
ACQ_SEEDS  := 1 2 3 4
ACQ_WATCH  := pay_m16_ns12_nb05 pay_m128_ns12_nb05 pay_m16_ns1_nb20 pay_m128_ns1_nb20 \
              trunc_m16_ns12_nb05 trunc_m128_ns12_nb05 trunc_m64_ns2_nb05 trunc_m32_ns1_nb20
ACQ_TESTS  := $(addprefix test-acq-,$(ACQ_CASES) $(ACQ_LONG) $(ACQ_ENDS) $(ACQ_WATCH)) \
              test-acq-accept-subset

TESTS += $(ACQ_TESTS)

.PHONY: $(ACQ_TESTS) acq-acceptance

# -----------------------------------------------------------------------------
# Testbench build
# -----------------------------------------------------------------------------
$(ACQ_BIN): $(ACQ_SRC)
	@mkdir -p $(ACQ_BUILD)/obj
	$(VERILATOR) $(ACQ_VFLAGS) --Mdir $(ACQ_BUILD)/obj -f dv/unit/acq/acq_tb.f -o tb_acq \
	  > $(ACQ_BUILD)/build.log 2>&1 || { cat $(ACQ_BUILD)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Directed cases, checked against the chapter reference and the sent timing
# -----------------------------------------------------------------------------
# The pay_ and trunc_ cases are the CI part of the watch set. Their names give
# the PPM order, ns and nb in hundredths.
$(addprefix test-acq-,$(ACQ_CASES) $(ACQ_WATCH)): test-acq-%: $(ACQ_BIN)
	$(PYTHON) dv/unit/acq/acq_case.py gen --case $* --out $(ACQ_BUILD)/cases/$*
	$(SIM_RUN) $(ACQ_BIN) +case=$(ACQ_BUILD)/cases/$* > $(ACQ_BUILD)/cases/$*/sim.log 2>&1 || \
	  { cat $(ACQ_BUILD)/cases/$*/sim.log; exit 1; }
	$(PYTHON) dv/unit/acq/acq_case.py check --case $* --out $(ACQ_BUILD)/cases/$*

# -----------------------------------------------------------------------------
# Seeded cases: long payloads, bursts that end at their declared length,
# a preamble that ends early in the second epoch, dim presets, a dimmer
# burst after a brighter one, a header in the second epoch
# -----------------------------------------------------------------------------
# The end_ cases give ns, the codeword count and nb in hundredths, the next_
# cases ns, the codeword count and the least gap before the second burst in
# slots. The weaker_, weakerlos_ and hdrtail_ cases give the ns of the first
# burst.
$(addprefix test-acq-,$(ACQ_LONG) $(ACQ_ENDS)): test-acq-%: $(ACQ_BIN)
	@set -e; for seed in $(ACQ_SEEDS); do \
	  out=$(ACQ_BUILD)/cases/$*-$$seed; \
	  $(PYTHON) dv/unit/acq/acq_case.py gen --case $* --seed $$seed --out $$out; \
	  $(SIM_RUN) $(ACQ_BIN) +case=$$out > $$out/sim.log 2>&1 || { cat $$out/sim.log; exit 1; }; \
	  $(PYTHON) dv/unit/acq/acq_case.py check --case $* --seed $$seed --out $$out; \
	done

# -----------------------------------------------------------------------------
# Acceptance: ns = 2, nb = 0.05, offsets across +-50 ppm
# -----------------------------------------------------------------------------
# CI runs seeds 1 to 8 of both sets through the RTL. acq-acceptance runs all
# 200 of each through the reference and the RTL, and the whole watch set.
test-acq-accept-subset: $(ACQ_BIN)
	SIM_BIN=$(ACQ_BIN) $(SIM_ENV) $(PYTHON) dv/unit/acq/acq_accept.py --sim dv/bin/simrun \
	  --out $(ACQ_BUILD)/accept-subset \
	  --bursts 8 --background 8 --rtl 8

acq-acceptance: $(ACQ_BIN)
	SIM_BIN=$(ACQ_BIN) $(SIM_ENV) $(PYTHON) dv/unit/acq/acq_accept.py --sim dv/bin/simrun \
	  --out $(ACQ_BUILD)/accept \
	  --bursts 200 --background 200 --rtl 200 --jobs 3 --watch-set
