# =============================================================================
# track_accept.mk : tracking accuracy, RTL against the generator's slot clock
# =============================================================================

TRA_BUILD      := $(BUILD_DIR)/track_accept
TRA_SEEDS      ?= 20
TRA_MORE       ?= shortacq16 shortacq128
TRA_MORE_SEEDS ?= 100
TRA_JOBS       ?= 2
TRA_BIN        := $(TRA_BUILD)/obj/tb_track_accept
TRA_VFLAGS     := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS -O1 -j 2 --top-module tb_track_accept $(SIM_VFLAGS)
TRA_SRC        := $(shell cat rtl/acq/acq.f rtl/ingest/ingest.f rtl/track/track.f | grep -v '^//') \
                  dv/unit/track_accept/tb_track_accept.sv dv/unit/track_accept/track_accept.f

TESTS += test-track-accept-subset test-track-accept-m128

.PHONY: test-track-accept-subset test-track-accept-m128 track-acceptance

$(TRA_BIN): $(TRA_SRC)
	@mkdir -p $(TRA_BUILD)/obj
	$(VERILATOR) $(TRA_VFLAGS) --Mdir $(TRA_BUILD)/obj -f dv/unit/track_accept/track_accept.f \
	  -o tb_track_accept > $(TRA_BUILD)/build.log 2>&1 || { cat $(TRA_BUILD)/build.log; exit 1; }

# CI runs short bursts at M=16 and M=128 at one seed. track-acceptance runs
# every case, the long bursts, forced and through acquisition, the stress
# cases, the reset gains and the short bursts, at TRA_SEEDS seeds each, and
# the cases of TRA_MORE at TRA_MORE_SEEDS. It reports the worst seed of each
# case, with the stress cases in a table of their own.
test-track-accept-subset: $(TRA_BIN)
	SIM_BIN=$(TRA_BIN) $(SIM_ENV) $(PYTHON) dv/unit/track_accept/track_accept.py --sim dv/bin/simrun \
	  --out $(TRA_BUILD)/subset --subset

test-track-accept-m128: $(TRA_BIN)
	SIM_BIN=$(TRA_BIN) $(SIM_ENV) $(PYTHON) dv/unit/track_accept/track_accept.py --sim dv/bin/simrun \
	  --out $(TRA_BUILD)/subset --cases short128

track-acceptance: $(TRA_BIN)
	SIM_BIN=$(TRA_BIN) $(SIM_ENV) $(PYTHON) dv/unit/track_accept/track_accept.py --sim dv/bin/simrun \
	  --out $(TRA_BUILD)/accept --seeds $(TRA_SEEDS) --more-cases $(TRA_MORE) \
	  --more-seeds $(TRA_MORE_SEEDS) --jobs $(TRA_JOBS)
