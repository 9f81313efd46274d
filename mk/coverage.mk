# =============================================================================
# coverage.mk : merged line, branch and cover-point figures
# =============================================================================

COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_MIN_LINE   := 90
COV_MIN_BRANCH := 90

.PHONY: coverage coverage-annotate

# -----------------------------------------------------------------------------
# Figures of the data that make test left behind
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/bin/cov_report.py --data $(COV_DATA) --merged $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --report $(COV_DIR)/report.txt \
	  --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH)

# Annotated sources, outside CI
coverage-annotate: coverage
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat
