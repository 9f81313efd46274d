# =============================================================================
# formal.mk : SymbiYosys proofs of ownership, order and progress
# =============================================================================

FORMAL_BUILD   := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_JOBS    ?= 1

# Name and script of each proof. Engine, mode and depth are read from the
# script, so the report always shows what was run.
FORMAL_PROOFS  := cwbuf-own:dv/formal/cpd_cwbuf_own.sby \
                  ctl-order:dv/formal/cpd_ctl_order.sby \
                  ctl-axil:dv/formal/cpd_ctl_axil.sby \
                  take:dv/formal/cpd_take.sby \
                  dbuf-own:dv/formal/cpd_dbuf_own.sby \
                  pi-n60:dv/formal/cpd_outer_pi_n60.sby \
                  pi-n120:dv/formal/cpd_outer_pi_n120.sby \
                  inner-alpha:dv/formal/cpd_inner_alpha.sby \
                  ingest-slots:dv/formal/cpd_ingest_slots.sby \
                  ingest-pack:dv/formal/cpd_ingest_pack.sby

formal_names    = $(foreach entry,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(entry))))
formal_script   = $(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_PROOFS)))

.PHONY: formal

# The proofs run side by side, then the table is printed, and any proof that
# is not a pass (fail, error, unknown, time-out or not run) fails the target.
formal:
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-run-,$(formal_names)) || true
	@printf "%-16s %-22s %-6s %-6s %-8s %6s\n" proof engine mode depth result time
	@fail=0; for name in $(formal_names); do \
	  if [ -f $(FORMAL_BUILD)/$$name.result ]; then cat $(FORMAL_BUILD)/$$name.result; \
	  else printf "%-16s %-22s %-6s %-6s %-8s\n" $$name - - - "NOT RUN"; fi; \
	  grep -q " PASS " $(FORMAL_BUILD)/$$name.result 2> /dev/null || fail=1; \
	done; exit $$fail

# -----------------------------------------------------------------------------
# One proof of the table
# -----------------------------------------------------------------------------
# A pattern rule, so that proofs added to the table by later fragments run too
formal-run-%:
	@script=$(call formal_script,$*); \
	engine=$$(sed -n '/^\[engines\]/{n;p}' $$script); \
	mode=$$(sed -n 's/^mode //p' $$script); depth=$$(sed -n 's/^depth //p' $$script); \
	start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $$script \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	secs=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -1); \
	test -n "$$result" || result=TIMEOUT; \
	printf "%-16s %-22s %-6s %-6s %-8s %4d s\n" $* "$$engine" "$$mode" "$${depth:--}" \
	  $$result $$secs > $(FORMAL_BUILD)/$*.result; \
	test "$$result" = PASS

# -----------------------------------------------------------------------------
# One proof by the name of its script, dv/formal/cpd_<name>.sby
# -----------------------------------------------------------------------------
formal-proof-%:
	@mkdir -p $(FORMAL_BUILD)
	@test -f dv/formal/cpd_$*.sby || { echo "formal: no script dv/formal/cpd_$*.sby"; exit 1; }
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* dv/formal/cpd_$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; tail -1 $(FORMAL_BUILD)/$*.log
	@grep -q "DONE (PASS" $(FORMAL_BUILD)/$*.log
