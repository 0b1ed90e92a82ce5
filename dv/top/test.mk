# Top-level tests

TOP_BUILD := $(BUILD)/top
TOP_CASES := registers commit_order e2e_list1 traffic list_sizes wake_modes abort flush flush_pop \
  limits largest_occasion two_paths throughput wake_steady wake_steady_noisy wake_history \
  cover_dispositions cover_queue cover_payloads clock_gating clock_scan ctrl_bits
# A known failing case runs every time, prints its summary with a prefix and does not fail
# the target; each is listed with its reason under known issues in the README
TOP_KNOWN_FAILING :=
TOP_TESTS := $(addprefix test-top-,$(TOP_CASES))
TOP_TB_FILES := dv/top/plw_tb_if.sv dv/top/plw_tb_pkg.sv dv/top/plw_tb_clock_gate.sv dv/top/plw_tb_top.sv
TOP_BIN := $(TOP_BUILD)/obj/Vplw_tb_top
TOP_MODEL_FILES := $(wildcard dv/model/plw_model/*.py) dv/top/plw_vectors.py \
  dv/top/plw_model_adapter.py dv/top/write_vectors.py
TOP_SUMMARY := '^[0-9]+ passed, [0-9]+ failed$$'
TOP_RUN_FLAGS ?=

.PHONY: $(TOP_TESTS) top-bin

top-bin: $(TOP_BIN)

# Compile once, every case reuses the binary
$(TOP_BIN): $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) dv/top/test.mk
	@echo "== build top-level testbench"
	mkdir -p $(TOP_BUILD)
	@$(VERILATOR) $(VSIM_FLAGS) --timescale 1ps/1ps --top-module plw_tb_top \
	  -Mdir $(TOP_BUILD)/obj -o Vplw_tb_top $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) \
	  > $(TOP_BUILD)/build.log 2>&1 || \
	  { tail -40 $(TOP_BUILD)/build.log; echo "0 passed, 1 failed"; exit 1; }

$(TOP_BUILD)/%/program.txt: dv/tests/cases/%.py $(TOP_MODEL_FILES) $(VENV)/.done
	@echo "== vectors for $*"
	rm -rf $(TOP_BUILD)/$*
	@$(PYTHON) dv/top/write_vectors.py --case $* --out $(TOP_BUILD)/$* || \
	  { rm -rf $(TOP_BUILD)/$*; echo "0 passed, 1 failed"; exit 1; }

# Keep the simulator's closing banner in the log only, so the summary line comes last. A run
# that ends without its summary line (an assertion stop or a crash) counts as one failure. A
# known failing case prints its summary with a prefix instead, so that it is not counted.
TOP_KNOWN = $(filter $*,$(TOP_KNOWN_FAILING))
TOP_HIDE_SUMMARY := -e '/^[0-9]* passed, [0-9]* failed$$/d'
$(TOP_TESTS): test-top-%: $(TOP_BIN) $(TOP_BUILD)/%/program.txt
	@echo "== top-level test $*"
	@$(TOP_BIN) +vectors=$(TOP_BUILD)/$* $(VSIM_RUN_FLAGS) $(TOP_RUN_FLAGS) 2>&1 | tee $(TOP_BUILD)/$*/sim.log | \
	  sed -e '/^- /d' $(if $(TOP_KNOWN),$(TOP_HIDE_SUMMARY)); \
	  status=$${PIPESTATUS[0]}; \
	  summary=$$(grep -E $(TOP_SUMMARY) $(TOP_BUILD)/$*/sim.log | tail -1); \
	  [ -n "$$summary" ] || { echo "test-top-$* stopped without a summary (exit $$status)"; \
	    summary="0 passed, 1 failed"; }; \
	  if echo "$$summary" | grep -Eq '^[0-9]+ passed, 0 failed$$' && [ $$status -eq 0 ]; then \
	    result=pass; else result=fail; fi; \
	  if [ -n "$(TOP_KNOWN)" ]; then echo "known failing case $*: $$summary"; exit 0; fi; \
	  grep -Eq $(TOP_SUMMARY) $(TOP_BUILD)/$*/sim.log || echo "$$summary"; \
	  [ "$$result" = pass ]
