# Reference model self-checks

.PHONY: test-model
test-model: venv
	@echo "== model self-checks"
	mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/tests/run_checks.py 2>&1 | tee $(BUILD)/model/checks.log; exit $${PIPESTATUS[0]}
	@echo "== register header against the model and the interface specification"
	$(PYTHON) dv/model/tests/check_header.py --build $(BUILD)/model 2>&1 | tee $(BUILD)/model/header.log; \
	  exit $${PIPESTATUS[0]}

UNIT_TESTS += test-model

.PHONY: test-model-polar
test-model-polar: venv
	@echo "== polar construction of the model against the reference"
	mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/tests/check_polar.py 2>&1 | tee $(BUILD)/model/polar.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || exit 1; \
	  grep -Eq $(TEST_PASSED) $(BUILD)/model/polar.log || \
	    { echo "test-model-polar ended without a passing summary"; exit 1; }

UNIT_TESTS += test-model-polar
