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
