# =============================================================================
# fpc_regs.mk : controller register header check and register unit bench
# =============================================================================

FPC_REGS_TESTS := test-fpc-regs-header

TESTS += $(FPC_REGS_TESTS)

.PHONY: $(FPC_REGS_TESTS)

# The chapter gives 209 values (make test-fpc-regs-header), so fewer than 200
# means a table was missed.
test-fpc-regs-header:
	$(PYTHON) sw/check_regs.py --kind fpc --min-values 200 --header sw/cpd_fpc_regs.h \
	  --datasheet doc/fpc/interface.rst
