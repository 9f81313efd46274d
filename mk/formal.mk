# =============================================================================
# formal.mk : SymbiYosys proofs of ownership, order and progress
# =============================================================================

FORMAL_BUILD   := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 900

# Name and script of each proof run here. Engine and depth are read from the
# script, so the report always shows what was run.
FORMAL_PROOFS  := cwbuf-own:dv/formal/cpd_cwbuf_own.sby \
                  ctl-order:dv/formal/cpd_ctl_order.sby \
                  ctl-axil:dv/formal/cpd_ctl_axil.sby \
                  take:dv/formal/cpd_take.sby

# Proof targets of other fragments, each with the script that gives its
# engine and depth. formal-dbuf joins when a fragment defines it, and
# FORMAL_EXTRA takes any further ones.
FORMAL_EXTRA   ?=
FORMAL_OTHERS   = formal-pi:dv/formal/cpd_outer_pi_n120.sby $(FORMAL_EXTRA)

.PHONY: formal

# Every proof runs, then the table is printed, and any proof that is not a
# pass (fail, error, unknown or time-out) fails the target.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	@fail=0; rm -f $(FORMAL_BUILD)/report.txt; \
	for entry in $(FORMAL_PROOFS); do \
	  name=$${entry%%:*}; script=$${entry#*:}; \
	  engine=$$(sed -n '/^\[engines\]/{n;p}' $$script); \
	  mode=$$(sed -n 's/^mode //p' $$script); depth=$$(sed -n 's/^depth //p' $$script); \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$$name $$script \
	    > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  secs=$$(( $$(date +%s) - start )); \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$$name.log | tail -1); \
	  test -n "$$result" || result=TIMEOUT; \
	  test "$$result" = PASS || fail=1; \
	  printf "%-12s %-16s %-6s %-6s %-8s %6d s\n" $$name "$$engine" "$$mode" "$${depth:--}" \
	    $$result $$secs >> $(FORMAL_BUILD)/report.txt; \
	done; \
	others="$(FORMAL_OTHERS)"; \
	if $(MAKE) -n --no-print-directory formal-dbuf > /dev/null 2>&1; then others="$$others formal-dbuf"; fi; \
	for entry in $$others; do \
	  target=$${entry%%:*}; script=$${entry#*:}; engine="see its target"; mode=-; depth=-; \
	  if [ "$$script" != "$$entry" ]; then \
	    engine=$$(sed -n '/^\[engines\]/{n;p}' $$script); \
	    mode=$$(sed -n 's/^mode //p' $$script); depth=$$(sed -n 's/^depth //p' $$script); \
	  fi; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target > $(FORMAL_BUILD)/$$target.log 2>&1; then result=PASS; \
	  else result=FAIL; fail=1; fi; \
	  secs=$$(( $$(date +%s) - start )); \
	  printf "%-12s %-16s %-6s %-6s %-8s %6d s\n" $$target "$$engine" "$$mode" "$${depth:--}" \
	    $$result $$secs >> $(FORMAL_BUILD)/report.txt; \
	done; \
	printf "%-12s %-16s %-6s %-6s %-8s %8s\n" proof engine mode depth result time; \
	cat $(FORMAL_BUILD)/report.txt; \
	exit $$fail

# -----------------------------------------------------------------------------
# One proof by the name of its script, dv/formal/cpd_<name>.sby
# -----------------------------------------------------------------------------
# Also runs equivalence proofs of surviving mutants, such as inner_alpha
formal-proof-%:
	@mkdir -p $(FORMAL_BUILD)
	@test -f dv/formal/cpd_$*.sby || { echo "formal: no script dv/formal/cpd_$*.sby"; exit 1; }
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* dv/formal/cpd_$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; tail -1 $(FORMAL_BUILD)/$*.log
	@grep -q "DONE (PASS" $(FORMAL_BUILD)/$*.log
