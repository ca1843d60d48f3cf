# ============================================================================
# model.mk
# Self-test of the reference model and record checker
# ============================================================================

UNIT_TESTS += test-model-selftest

.PHONY: test-model-selftest
test-model-selftest:
	@mkdir -p $(BUILD)/results $(BUILD)/model
	@if $(PYTHON) dv/model/selftest.py > $(BUILD)/model/selftest.log 2>&1; then \
	    { echo PASS; tail -1 $(BUILD)/model/selftest.log; } > $(BUILD)/results/model-selftest.txt; \
	else \
	    { echo FAIL; tail -1 $(BUILD)/model/selftest.log; } > $(BUILD)/results/model-selftest.txt; exit 1; \
	fi
