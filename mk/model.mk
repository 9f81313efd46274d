# =============================================================================
# model.mk : decoder model self-tests and SISO case generation
# =============================================================================

MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_TEST  := cd $(MODEL_DIR) && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=. $(PYTHON)

TESTS += test-model-code test-model-llr test-model-siso test-model-decode test-model-dump \
         test-model-forced test-model-frame-end

.PHONY: test-model test-model-code test-model-llr test-model-siso test-model-decode test-model-dump \
        test-model-forced test-model-frame-end model-cases

# -----------------------------------------------------------------------------
# Self-tests
# -----------------------------------------------------------------------------
test-model: test-model-code test-model-llr test-model-siso test-model-decode test-model-dump \
            test-model-forced test-model-frame-end

test-model-code:
	$(MODEL_TEST) tests/test_code.py

test-model-llr:
	$(MODEL_TEST) tests/test_llrcheck.py

test-model-siso:
	$(MODEL_TEST) tests/test_siso.py

test-model-decode:
	$(MODEL_TEST) tests/test_decoder.py

test-model-dump:
	$(MODEL_TEST) tests/test_dump.py

test-model-forced:
	$(MODEL_TEST) tests/test_forced_mode.py

test-model-frame-end:
	$(MODEL_TEST) tests/test_frame_end.py

# -----------------------------------------------------------------------------
# Standard SISO unit-test cases
# -----------------------------------------------------------------------------
model-cases:
	@mkdir -p $(MODEL_BUILD)/cases
	PYTHONPATH=$(MODEL_DIR) $(PYTHON) $(MODEL_DIR)/dump_dec_case.py standard --out $(MODEL_BUILD)/cases
