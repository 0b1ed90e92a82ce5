# Random top-level test on fixed seeds

RANDOM_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 9030 20041 20047 30001
RANDOM_KNOWN_FAILING :=
SEEDS ?= 8
REGRESS_FIRST ?= 1001
REGRESS_SEEDS := $(shell seq $(REGRESS_FIRST) $$(( $(REGRESS_FIRST) + $(SEEDS) - 1 )))
RANDOM_CASE := randomized
RANDOM_GOALS := $(patsubst test-top-random-%,%,$(filter test-top-random-%,$(MAKECMDGOALS)))
RANDOM_ALL := $(sort $(RANDOM_SEEDS) $(RANDOM_KNOWN_FAILING) $(REGRESS_SEEDS) $(RANDOM_GOALS))
RANDOM_RUNS := $(addprefix test-top-random-,$(RANDOM_ALL))

TOP_TESTS += test-top-random

.PHONY: test-top-random regress $(RANDOM_RUNS)

# Run the seeds JOBS at a time unless make already runs jobs in parallel
test-top-random: $(TOP_BIN) $(VENV)/.done
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) \
	  $(addprefix test-top-random-,$(RANDOM_SEEDS) $(RANDOM_KNOWN_FAILING))
	@echo "== random seeds done: $(RANDOM_SEEDS), known failing: $(or $(RANDOM_KNOWN_FAILING),none)"

# Run every seed to its end, then fail if any of them failed
regress: $(TOP_BIN) $(VENV)/.done
	@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -k RANDOM_KEEP_GOING=1 \
	  $(addprefix test-top-random-,$(REGRESS_SEEDS)); \
	  failed=""; \
	  for seed in $(REGRESS_SEEDS); do \
	    grep -q '^pass$$' $(TOP_BUILD)/$(RANDOM_CASE)_$$seed/result 2>/dev/null || failed="$$failed $$seed"; \
	  done; \
	  echo "== regress: $(SEEDS) seeds from $(REGRESS_FIRST), failing:$${failed:- none}"; \
	  [ -z "$$failed" ]

$(TOP_BUILD)/$(RANDOM_CASE)_%/program.txt: dv/tests/cases/$(RANDOM_CASE).py $(TOP_MODEL_FILES) \
  $(VENV)/.done
	@echo "== vectors for random seed $*"
	rm -rf $(TOP_BUILD)/$(RANDOM_CASE)_$*
	@$(PYTHON) dv/top/write_vectors.py --case $(RANDOM_CASE) --seed $* \
	  --out $(TOP_BUILD)/$(RANDOM_CASE)_$* || \
	  { rm -rf $(TOP_BUILD)/$(RANDOM_CASE)_$*; echo "0 passed, 1 failed"; exit 1; }

# The seed also seeds the simulator, so it fixes the stalls and ready patterns too. A known
# failing seed prints its summary with a prefix and never fails the target.
$(RANDOM_RUNS): test-top-random-%: $(TOP_BIN) $(TOP_BUILD)/$(RANDOM_CASE)_%/program.txt
	@echo "== random seed $*"
	@dir=$(TOP_BUILD)/$(RANDOM_CASE)_$*; rm -f $$dir/result; \
	  $(TOP_BIN) +vectors=$$dir +verilator+rand+reset+2 +verilator+seed+$* $(COVER_RUN_FLAGS) \
	    $(TOP_RUN_FLAGS) 2>&1 | \
	    tee $$dir/sim.log | sed -e '/^- /d' -e '/^[0-9]* passed, [0-9]* failed$$/d' -e 's/^/seed $*: /'; \
	  status=$${PIPESTATUS[0]}; \
	  summary=$$(grep -E $(TOP_SUMMARY) $$dir/sim.log | tail -1); \
	  [ -n "$$summary" ] || { echo "seed $* stopped without a summary (exit $$status)"; \
	    summary="0 passed, 1 failed"; }; \
	  if echo "$$summary" | grep -Eq $(TEST_PASSED) && [ $$status -eq 0 ]; then \
	    echo pass > $$dir/result; else echo fail > $$dir/result; fi; \
	  if echo " $(RANDOM_KNOWN_FAILING) " | grep -q " $* "; then \
	    echo "known failing seed $*: $$summary"; exit 0; fi; \
	  echo "$$summary"; \
	  [ -n "$(RANDOM_KEEP_GOING)" ] || grep -q '^pass$$' $$dir/result
