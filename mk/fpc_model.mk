# =============================================================================
# fpc_model.mk : controller model self-tests and reference controller
# =============================================================================

FPC_MODEL_DIR   := dv/fpc/model
FPC_MODEL_BUILD := $(BUILD_DIR)/fpc_model
FPC_CASES       := dv/tests/cases/fpc
FPC_MODEL_TEST  := cd $(FPC_MODEL_DIR) && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=. $(PYTHON)

TESTS += test-fpc-model test-fpc-ref

.PHONY: test-fpc-model test-fpc-ref fpc-ref

# -----------------------------------------------------------------------------
# Self-tests
# -----------------------------------------------------------------------------
test-fpc-model:
	$(FPC_MODEL_TEST) -m unittest discover -s tests -t . -p 'test_*.py' -v

# -----------------------------------------------------------------------------
# Reference controller
# -----------------------------------------------------------------------------
fpc-ref:
	$(PYTHON) tools/gen_fpc_ref.py --plant $(FPC_CASES)/plant.json --out $(FPC_CASES)/ref_controller.json

test-fpc-ref:
	@mkdir -p $(FPC_MODEL_BUILD)
	$(PYTHON) tools/gen_fpc_ref.py --plant $(FPC_CASES)/plant.json --out $(FPC_MODEL_BUILD)/ref_controller.json
	diff -u $(FPC_CASES)/ref_controller.json $(FPC_MODEL_BUILD)/ref_controller.json
