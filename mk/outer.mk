# =============================================================================
# outer.mk : outer decoder, decision buffer, sequencer and interleaver tests
# =============================================================================

OUTER_BUILD  := $(BUILD_DIR)/outer
OUTER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(SIM_JOBS) \
                $(SIM_VFLAGS)
# The outer phase, interleaver and decoder (tb_dec) benches are compiled
# without optimization. A decoder run then takes about twice as long, but an
# -O1 build of that bench costs about 180 CPU-s more than its four runs save.
OUTER_COPT   := -CFLAGS -O0
DEC_COPT     := -CFLAGS -O0
OUTER_RTL    := rtl/pkg/cpd_pkg.sv rtl/common/cpd_maxstar.sv rtl/common/cpd_ram_sp.sv \
                rtl/common/cpd_ram_1r1w.sv $(shell cat rtl/outer/outer.f rtl/dec/dec.f)
OUTER_DUMP   := PYTHONPATH=dv/model $(PYTHON) dv/model/dump_dec_case.py
comma        := ,

# Outer phase cases: every rate, two signal levels and a single-iteration case
OUTER_CASES  := m16r13_easy m16r13_hard m16r13_first m16r12_easy m16r12_hard m16r12_first \
                m16r23_easy m16r23_hard m16r23_first

# Each case again after a soft reset in a phase at another rate, at the given
# cycle of that phase: in the first window slot, in mid-phase and in the drain
# after the last window slot
OUTER_SRST   := m16r13_easy:20 m16r13_hard:300 m16r13_first:580 m16r12_easy:5 \
                m16r12_hard:400 m16r12_first:740 m16r23_easy:31 m16r23_hard:200 \
                m16r23_first:390

TESTS += test-outer

.PHONY: test-outer outer-cases

# -----------------------------------------------------------------------------
# Outer phase, bit exact against the decoder model
# -----------------------------------------------------------------------------
# The cases are written once for test-outer, test-dec and test-dec-seeds, and
# again only when the model changes. The folder is cleared first, so no file
# of an older model run is left behind.
OUTER_STAMP := $(OUTER_BUILD)/cases/written

$(OUTER_STAMP): dv/model/dump_dec_case.py $(wildcard dv/model/cpd_model/*.py) mk/outer.mk
	@rm -rf $(OUTER_BUILD)/cases
	@mkdir -p $(OUTER_BUILD)/cases
	$(OUTER_DUMP) standard --out $(OUTER_BUILD)/cases --only m16
	$(OUTER_DUMP) case --out $(OUTER_BUILD)/cases --name m16r12_limit3 --m 16 --rate 1/2 \
	  --ns 1.6 --nb 0.05 --iterations 3 --early-stop 0
	@touch $@

MUTANT_SHARED += $(OUTER_BUILD)/cases

outer-cases: $(OUTER_STAMP)

test-outer: $(OUTER_STAMP)
	@mkdir -p $(OUTER_BUILD)/tb_outer
	$(VERILATOR) $(OUTER_VFLAGS) $(OUTER_COPT) --top-module tb_outer --Mdir $(OUTER_BUILD)/tb_outer \
	  $(OUTER_RTL) dv/unit/outer/tb_outer.sv -o tb_outer
	@fail=0; for c in $(OUTER_CASES); do \
	  $(SIM_RUN) $(OUTER_BUILD)/tb_outer/tb_outer +case=$(OUTER_BUILD)/cases/$$c > $(OUTER_BUILD)/$$c.log 2>&1; \
	  grep -E "^(INFO|PASS|FAIL|ERROR)" $(OUTER_BUILD)/$$c.log | grep -v "iteration [2-8] " ; \
	  grep -q "^PASS" $(OUTER_BUILD)/$$c.log || $(CASE_FAILED); \
	done; \
	for c in $(OUTER_SRST); do \
	  name=$${c%%:*}; \
	  $(SIM_RUN) $(OUTER_BUILD)/tb_outer/tb_outer +case=$(OUTER_BUILD)/cases/$$name +srst_at=$${c##*:} \
	    > $(OUTER_BUILD)/$${name}_srst.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR|INFO: soft)" $(OUTER_BUILD)/$${name}_srst.log; \
	  grep -q "^PASS" $(OUTER_BUILD)/$${name}_srst.log || $(CASE_FAILED); \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Sequencer, decision buffers and CRC pass with a stand-in inner phase
# -----------------------------------------------------------------------------
OUTER_DEC_CASES := m16r13_easy m16r12_first m16r23_hard m16r13_hard m16r12_easy m16r23_first \
                   m16r12_limit3 m16r23_easy

OUTER_DEC_ARGS  = +cases=$(subst $(eval) ,$(comma),$(addprefix $(OUTER_BUILD)/cases/,$(OUTER_DEC_CASES)))

# Both targets below share this build; make test runs them in turn
define outer_dec_build
	@mkdir -p $(OUTER_BUILD)/tb_dec
	$(VERILATOR) $(OUTER_VFLAGS) $(DEC_COPT) --top-module tb_dec --Mdir $(OUTER_BUILD)/tb_dec \
	  $(OUTER_RTL) dv/unit/dec/tb_dec.sv -o tb_dec
endef

TESTS += test-dec

.PHONY: test-dec

test-dec: $(OUTER_STAMP)
	$(outer_dec_build)
	$(SIM_RUN) $(OUTER_BUILD)/tb_dec/tb_dec $(OUTER_DEC_ARGS) \
	  > $(OUTER_BUILD)/tb_dec.log 2>&1; grep -E "^(INFO|PASS|FAIL|ERROR)" $(OUTER_BUILD)/tb_dec.log
	@grep -q "^PASS" $(OUTER_BUILD)/tb_dec.log

# -----------------------------------------------------------------------------
# The same run from further initial-state seeds
# -----------------------------------------------------------------------------
# Every flop, RAM and testbench variable starts from the seed's random value,
# so each seed must pass. The three seeds give the reset of the testbench a
# power-up value of 1, from which the bench once sent no descriptor.
OUTER_DEC_SEEDS := 11 777 4242

TESTS += test-dec-seeds

.PHONY: test-dec-seeds

test-dec-seeds: $(OUTER_STAMP)
	$(outer_dec_build)
	@fail=0; for seed in $(OUTER_DEC_SEEDS); do \
	  SIM_SEED=$$seed $(SIM_RUN) $(OUTER_BUILD)/tb_dec/tb_dec $(OUTER_DEC_ARGS) \
	    > $(OUTER_BUILD)/tb_dec_seed$$seed.log 2>&1; \
	  echo "seed $$seed: $$(grep -E '^(PASS|FAIL)' $(OUTER_BUILD)/tb_dec_seed$$seed.log)"; \
	  grep -E "^ERROR|%Fatal|%Error" $(OUTER_BUILD)/tb_dec_seed$$seed.log | head -5; \
	  grep -q "^PASS" $(OUTER_BUILD)/tb_dec_seed$$seed.log || $(CASE_FAILED); \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Interleaver permutation at N = 60 and 120
# -----------------------------------------------------------------------------
OUTER_PI_SIZES := 60 120
OUTER_PI_FILES := rtl/pkg/cpd_pkg.sv rtl/outer/cpd_outer_pi.sv dv/formal/cpd_outer_pi_perm.sv

TESTS += test-pi-perm formal-pi

.PHONY: test-pi-perm formal-pi

# Every pair of indices in simulation, with the concurrent assertions
test-pi-perm:
	@for n in $(OUTER_PI_SIZES); do \
	  mkdir -p $(OUTER_BUILD)/pi$$n; \
	  $(VERILATOR) $(OUTER_VFLAGS) $(OUTER_COPT) --top-module tb_pi_perm -GN=$$n -GF2=$$((210 % n)) \
	    -GBANKS=$$((n / 30)) --Mdir $(OUTER_BUILD)/pi$$n $(OUTER_PI_FILES) \
	    dv/formal/tb_pi_perm.sv -o tb_pi_perm > $(OUTER_BUILD)/pi$$n/build.log 2>&1 || exit 1; \
	  $(SIM_RUN) $(OUTER_BUILD)/pi$$n/tb_pi_perm > $(OUTER_BUILD)/pi$$n/run.log 2>&1; \
	  grep -E "^(simrun|PASS|ERROR|%Error)" $(OUTER_BUILD)/pi$$n/run.log; \
	  grep -q "^PASS" $(OUTER_BUILD)/pi$$n/run.log || exit 1; \
	done

# Bounded proof of depth 40, past the end of both passes, where the harness
# state no longer changes
formal-pi:
	@mkdir -p $(OUTER_BUILD)/formal
	@for n in $(OUTER_PI_SIZES); do \
	  sby -f -d $(OUTER_BUILD)/formal/n$$n dv/formal/cpd_outer_pi_n$$n.sby > /dev/null; \
	  tail -1 $(OUTER_BUILD)/formal/n$$n/logfile.txt; \
	  grep -q "DONE (PASS" $(OUTER_BUILD)/formal/n$$n/logfile.txt || exit 1; \
	done

# -----------------------------------------------------------------------------
# Decision buffer ownership
# -----------------------------------------------------------------------------
# Unbounded proof by k-induction of depth 4 on the sequencer, the decision
# buffers and the output stage, with free RAM data and a free CRC result
TESTS += formal-dbuf

.PHONY: formal-dbuf

formal-dbuf:
	@mkdir -p $(OUTER_BUILD)/formal
	TMPDIR=/tmp sby -f -d $(OUTER_BUILD)/formal/dbuf_own dv/formal/cpd_dbuf_own.sby > /dev/null; \
	  tail -1 $(OUTER_BUILD)/formal/dbuf_own/logfile.txt; \
	  grep -q "DONE (PASS" $(OUTER_BUILD)/formal/dbuf_own/logfile.txt

# -----------------------------------------------------------------------------
# Sequencer alone: schedule, early stop and a soft reset in every phase
# -----------------------------------------------------------------------------
TESTS += test-seq

.PHONY: test-seq

test-seq:
	@mkdir -p $(OUTER_BUILD)/tb_seq
	$(VERILATOR) $(OUTER_VFLAGS) --top-module tb_seq --Mdir $(OUTER_BUILD)/tb_seq \
	  rtl/pkg/cpd_pkg.sv rtl/dec/cpd_seq.sv dv/unit/dec/tb_seq.sv -o tb_seq \
	  > $(OUTER_BUILD)/tb_seq/build.log 2>&1 || { cat $(OUTER_BUILD)/tb_seq/build.log; exit 1; }
	$(SIM_RUN) $(OUTER_BUILD)/tb_seq/tb_seq > $(OUTER_BUILD)/tb_seq.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR|%Error)" $(OUTER_BUILD)/tb_seq.log | head -20
	@grep -q "^PASS" $(OUTER_BUILD)/tb_seq.log
