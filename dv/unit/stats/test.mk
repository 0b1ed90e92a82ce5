# Decoder statistics on the reference model

STATS_BUILD := $(BUILD)/stats
STATS_DIR := dv/unit/stats
STATS_ARGS ?=

.PHONY: test-stats stats

test-stats: venv
	@echo "== decoder statistics, CI check"
	mkdir -p $(STATS_BUILD)
	$(PYTHON) $(STATS_DIR)/check_stats.py --jobs $(JOBS) 2>&1 | tee $(STATS_BUILD)/check.log; \
	  exit $${PIPESTATUS[0]}

UNIT_TESTS += test-stats

# Full measurement, outside CI
stats: venv
	@echo "== decoder statistics, full measurement"
	mkdir -p $(STATS_BUILD)
	$(PYTHON) $(STATS_DIR)/measure_stats.py --jobs $(JOBS) --report $(STATS_BUILD)/report.txt $(STATS_ARGS) \
	  2>&1 | tee $(STATS_BUILD)/measure.log; exit $${PIPESTATUS[0]}
