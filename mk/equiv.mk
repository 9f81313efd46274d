# =============================================================================
# equiv.mk : logic equivalence of one module against an earlier commit
# =============================================================================

# Both sides are read as the simulators read them and flattened. SYNTHESIS is
# left undefined because it maps the larger RAM arrays onto PDK macros, which
# are black boxes here. Every net matched by name must be proved, so a cone
# that is not decided within the induction depth fails the target.
EQUIV_TAG   = $(MODULE)$(subst =,,$(addprefix _,$(PARAMS)))
EQUIV_DIR   = $(BUILD_DIR)/equiv/$(EQUIV_TAG)
EQUIV_SEQ  ?= 5
EQUIV_READ  = read_slang --top $(MODULE) $(addprefix -G ,$(PARAMS)) \
              -f rtl/lint/elab.f -f dv/models/cpd_fakeram.f -f rtl/cpd_top.f \
              $(wildcard syn/$(MODULE).sv)
EQUIV_PREP  = hierarchy -top $(MODULE); proc; flatten; memory; opt_clean

.PHONY: equiv

equiv:
	@test -n "$(MODULE)" || { echo "equiv: MODULE is not set"; exit 1; }
	@test -n "$(BASE)" || { echo "equiv: BASE is not set"; exit 1; }
	rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/base
	git archive $(BASE) rtl syn dv/models | tar -x -C $(EQUIV_DIR)/base
	cd $(EQUIV_DIR)/base && TMPDIR=/tmp $(YOSYS) -q -l ../gold.log \
	  -p "$(EQUIV_READ); $(EQUIV_PREP); rename $(MODULE) gold; write_rtlil ../gold.il"
	TMPDIR=/tmp $(YOSYS) -q -l $(EQUIV_DIR)/gate.log \
	  -p "$(EQUIV_READ); $(EQUIV_PREP); rename $(MODULE) gate; write_rtlil $(EQUIV_DIR)/gate.il"
	TMPDIR=/tmp $(YOSYS) -q -l $(EQUIV_DIR)/equiv.log \
	  -p "read_rtlil $(EQUIV_DIR)/gold.il; read_rtlil $(EQUIV_DIR)/gate.il" \
	  -p "equiv_make gold gate equiv; hierarchy -top equiv; async2sync" \
	  -p "equiv_struct -icells; equiv_simple -seq $(EQUIV_SEQ); equiv_induct -seq $(EQUIV_SEQ)" \
	  -p "equiv_status -assert"
	@grep -E "Of those cells" $(EQUIV_DIR)/equiv.log | tail -1
	@echo "equiv $(EQUIV_TAG): equivalent to $(BASE)"
