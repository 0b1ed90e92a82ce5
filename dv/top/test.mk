# Top-level tests

TOP_BUILD := $(BUILD)/top
TOP_CASES := registers commit_order e2e_list1 traffic list_sizes wake_modes abort abort_shared \
  abort_twice abort_twice_made abort_flushed abort_meet abort_window abort_window_discard abort_window_late \
  abort_window_behind abort_window_reuse flush flush_pop limits largest_occasion two_paths throughput \
  throughput_cores throughput_mix \
  wake_steady wake_steady_noisy wake_history wake_stall cover_dispositions cover_queue cover_payloads \
  shortened_noisy \
  clock_gating clock_scan ctrl_bits wake_commit wake_order wake_window epoch_wrap command_checks \
  ring_wrap axi_errors config_checks wake_queue_full reset_access wake_stall_overflow \
  interrupt_events common_scrambling ring_offset crnti_zero
TOP_CASES += config_checks_cells command_checks_cells cell_duplicates cell_left_out \
  size_classes_many cell_wrap cell_mmax cell_cif cell_split cores_order cores_abort cores_backup \
  cores_reset cores_commit cores_wake cell_merge_all
TOP_CASES += cell_unconfigured cell_cif_merged cores_limit cell_scrambling cores_switch dup_wake_order \
  cell_cif_positions dup_commands
# A known failing case runs every time, prints its summary with a prefix and does not fail
# the target; each is listed with its reason under known issues in the README. A case of the
# parameter build is listed as params-NAME, one of the build with one list path as list1-NAME,
# and a case at one core as core1-NAME.
TOP_KNOWN_FAILING :=
TOP_TESTS := $(addprefix test-top-,$(TOP_CASES))

# Every case runs again with GLOBAL.CORES = 1 on the same build, from vectors that differ only
# in that field, except the cases that set the field themselves
TOP_OWN_CORES_CASES := throughput_cores throughput_mix cores_commit cores_limit cores_switch
TOP_CORE1_CASES = $(filter-out $(TOP_OWN_CORES_CASES),$(TOP_CASES) $(TOP_SMALL_CASES))
TOP_CORE1_TESTS = $(addprefix test-top-core1-,$(TOP_CORE1_CASES))
TOP_TB_FILES := dv/top/plw_tb_if.sv dv/top/plw_tb_pkg.sv dv/top/plw_tb_clock_gate.sv dv/top/plw_tb_top.sv
TOP_BIN := $(TOP_BUILD)/obj/Vplw_tb_top
TOP_MODEL_FILES := $(wildcard dv/model/plw_model/*.py) dv/top/plw_vectors.py \
  dv/top/plw_model_adapter.py dv/top/write_vectors.py
TOP_SUMMARY := '^[0-9]+ passed, [0-9]+ failed$$'
TOP_RUN_FLAGS ?=

.PHONY: $(TOP_TESTS) top-bin

top-bin: $(TOP_BIN)

# A second build with fewer list paths, for the cases that need a list size above the build's
# LIST_MAX. The model writes their vectors for that LIST_MAX.
TOP_SMALL_LIST_MAX := 2
TOP_SMALL_CASES := list_max
TOP_SMALL_TESTS := $(addprefix test-top-,$(TOP_SMALL_CASES))
TOP_SMALL_BUILD := $(BUILD)/top_list$(TOP_SMALL_LIST_MAX)
TOP_SMALL_BIN := $(TOP_SMALL_BUILD)/obj/Vplw_tb_top
TOP_TIME := /usr/bin/time -f "%e s, %M kB peak"

.PHONY: $(TOP_SMALL_TESTS) top-small-bin

top-small-bin: $(TOP_SMALL_BIN)

$(foreach case,$(TOP_SMALL_CASES),$(TOP_BUILD)/$(case)/program.txt \
  $(TOP_BUILD)/core1/$(case)/program.txt): TOP_VECTOR_FLAGS = --list-max $(TOP_SMALL_LIST_MAX)

# A third build with other values of the parameters that the integrator sets, on which some
# cases run again from vectors of their own. The model writes these for the queue depth and the
# decoder cores of the build, so that the cases whose outcome depends on the depth fill and
# refuse at that depth, and every commit sets GLOBAL.CORES to 1.
TOP_PARAM_QUEUE_DEPTH := 4
TOP_PARAM_DEC_CORES := 1
TOP_PARAM_FLAGS := -GLLR_READ_LATENCY=3 -GAXI_MAX_OUTSTANDING=2 -GAXI_ID=5 \
  -GOCC_QUEUE_DEPTH=$(TOP_PARAM_QUEUE_DEPTH) -GDEC_CORES=$(TOP_PARAM_DEC_CORES)
TOP_PARAM_CASES := e2e_list1 traffic cover_dispositions reset_access wake_modes commit_order \
  cover_queue flush wake_stall_overflow wake_queue_full interrupt_events throughput abort \
  cores_limit
TOP_PARAM_TESTS := $(addprefix test-top-params-,$(TOP_PARAM_CASES))
TOP_PARAM_BUILD := $(BUILD)/top_params
TOP_PARAM_BIN := $(TOP_PARAM_BUILD)/obj/Vplw_tb_top

.PHONY: $(TOP_PARAM_TESTS) top-param-bin

top-param-bin: $(TOP_PARAM_BIN)

# A fourth build with one list path, the smallest that plw_top allows, which runs the
# end-to-end case at list size 1 and the refusal of list size 2. Its C++ is compiled without
# optimization, because these two cases run for seconds.
TOP_LIST1_CASES := e2e_list1 list_max
TOP_LIST1_TESTS := $(addprefix test-top-list1-,$(TOP_LIST1_CASES))
TOP_LIST1_BUILD := $(BUILD)/top_list1
TOP_LIST1_BIN := $(TOP_LIST1_BUILD)/obj/Vplw_tb_top

.PHONY: $(TOP_LIST1_TESTS) top-list1-bin

top-list1-bin: $(TOP_LIST1_BIN)

# Build the testbench into folder $(1) with extra flags $(2)
define TOP_BUILD_TB
	@mkdir -p $(1)
	@$(TOP_TIME) -o $(1)/build_time.txt $(VERILATOR) $(VSIM_FLAGS) --timescale 1ps/1ps \
	  --top-module plw_tb_top $(2) -Mdir $(1)/obj -o Vplw_tb_top $(RTL_FILES) \
	  $(MACRO_MODEL_FILES) $(TOP_TB_FILES) > $(1)/build.log 2>&1 || \
	  { tail -40 $(1)/build.log; echo "0 passed, 1 failed"; exit 1; }
	@echo "build: $$(cat $(1)/build_time.txt)"
endef

# Compile once, every case reuses the binary
$(TOP_BIN): $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) dv/top/test.mk
	@echo "== build top-level testbench"
	$(call TOP_BUILD_TB,$(TOP_BUILD))

$(TOP_SMALL_BIN): $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) dv/top/test.mk
	@echo "== build top-level testbench with LIST_MAX $(TOP_SMALL_LIST_MAX)"
	$(call TOP_BUILD_TB,$(TOP_SMALL_BUILD),-GLIST_MAX=$(TOP_SMALL_LIST_MAX))

$(TOP_PARAM_BIN): $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) dv/top/test.mk
	@echo "== build top-level testbench with $(TOP_PARAM_FLAGS)"
	$(call TOP_BUILD_TB,$(TOP_PARAM_BUILD),$(TOP_PARAM_FLAGS))

$(TOP_LIST1_BIN): $(RTL_FILES) $(MACRO_MODEL_FILES) $(TOP_TB_FILES) dv/top/test.mk
	@echo "== build top-level testbench with LIST_MAX 1"
	$(call TOP_BUILD_TB,$(TOP_LIST1_BUILD),-GLIST_MAX=1 $(VSIM_QUICK_BUILD))

# Write the model's vectors for a case into folder $(1) with extra flags $(2)
define TOP_WRITE_VECTORS
	rm -rf $(1)
	@$(PYTHON) dv/top/write_vectors.py --case $* $(2) --out $(1) || \
	  { rm -rf $(1); echo "0 passed, 1 failed"; exit 1; }
endef

$(TOP_BUILD)/%/program.txt: dv/tests/cases/%.py $(TOP_MODEL_FILES) $(VENV)/.done
	@echo "== vectors for $*"
	$(call TOP_WRITE_VECTORS,$(TOP_BUILD)/$*,$(TOP_VECTOR_FLAGS))

$(TOP_BUILD)/core1/%/program.txt: dv/tests/cases/%.py $(TOP_MODEL_FILES) $(VENV)/.done
	@echo "== vectors for $*, one core"
	$(call TOP_WRITE_VECTORS,$(TOP_BUILD)/core1/$*,--cores 1 $(TOP_VECTOR_FLAGS))

$(TOP_PARAM_BUILD)/vectors/%/program.txt: dv/tests/cases/%.py $(TOP_MODEL_FILES) $(VENV)/.done \
  dv/top/test.mk
	@echo "== vectors for $*, queue depth $(TOP_PARAM_QUEUE_DEPTH), $(TOP_PARAM_DEC_CORES) core"
	$(call TOP_WRITE_VECTORS,$(TOP_PARAM_BUILD)/vectors/$*,--queue-depth $(TOP_PARAM_QUEUE_DEPTH) \
	  --dec-cores $(TOP_PARAM_DEC_CORES))

$(TOP_LIST1_BUILD)/vectors/%/program.txt: dv/tests/cases/%.py $(TOP_MODEL_FILES) $(VENV)/.done
	@echo "== vectors for $*, LIST_MAX 1"
	$(call TOP_WRITE_VECTORS,$(TOP_LIST1_BUILD)/vectors/$*,--list-max 1)

# Keep the simulator's closing banner in the log only, so the summary line comes last. A run
# that ends without its summary line (an assertion stop or a crash) counts as one failure, and
# a run that passed no check fails. A known failing case prints its summary with a prefix
# instead, so that it is not counted.
TOP_KNOWN = $(filter $(3)$*,$(TOP_KNOWN_FAILING))
TOP_HIDE_SUMMARY := -e '/^[0-9]* passed, [0-9]* failed$$/d'
# Run binary $(1) on the vectors of the case in folder $(4), with its log in folder $(2) and
# prefix $(3) on its name
define TOP_RUN_CASE
	@echo "== top-level test $(3)$*"
	@mkdir -p $(2)/$*
	@$(1) +vectors=$(4)/$* $(VSIM_RUN_FLAGS) $(TOP_RUN_FLAGS) 2>&1 | tee $(2)/$*/sim.log | \
	  sed -e '/^- /d' $(if $(TOP_KNOWN),$(TOP_HIDE_SUMMARY)); \
	  status=$${PIPESTATUS[0]}; \
	  summary=$$(grep -E $(TOP_SUMMARY) $(2)/$*/sim.log | tail -1); \
	  [ -n "$$summary" ] || { echo "test-top-$(3)$* stopped without a summary (exit $$status)"; \
	    summary="0 passed, 1 failed"; }; \
	  if echo "$$summary" | grep -Eq $(TEST_PASSED) && [ $$status -eq 0 ]; then \
	    result=pass; else result=fail; fi; \
	  if [ -n "$(TOP_KNOWN)" ]; then echo "known failing case $(3)$*: $$summary"; exit 0; fi; \
	  grep -Eq $(TOP_SUMMARY) $(2)/$*/sim.log || echo "$$summary"; \
	  [ "$$result" = pass ]
endef

$(TOP_TESTS): test-top-%: $(TOP_BIN) $(TOP_BUILD)/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_BIN),$(TOP_BUILD),,$(TOP_BUILD))

$(TOP_SMALL_TESTS): test-top-%: $(TOP_SMALL_BIN) $(TOP_BUILD)/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_SMALL_BIN),$(TOP_BUILD),,$(TOP_BUILD))

$(TOP_PARAM_TESTS): test-top-params-%: $(TOP_PARAM_BIN) $(TOP_PARAM_BUILD)/vectors/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_PARAM_BIN),$(TOP_PARAM_BUILD),params-,$(TOP_PARAM_BUILD)/vectors)

$(TOP_LIST1_TESTS): test-top-list1-%: $(TOP_LIST1_BIN) $(TOP_LIST1_BUILD)/vectors/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_LIST1_BIN),$(TOP_LIST1_BUILD),list1-,$(TOP_LIST1_BUILD)/vectors)

# A case at one core runs on the build of its two-core run
.PHONY: $(TOP_CORE1_TESTS)

$(filter $(addprefix test-top-core1-,$(TOP_SMALL_CASES)),$(TOP_CORE1_TESTS)): test-top-core1-%: \
  $(TOP_SMALL_BIN) $(TOP_BUILD)/core1/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_SMALL_BIN),$(TOP_BUILD)/core1,core1-,$(TOP_BUILD)/core1)

$(filter-out $(addprefix test-top-core1-,$(TOP_SMALL_CASES)),$(TOP_CORE1_TESTS)): test-top-core1-%: \
  $(TOP_BIN) $(TOP_BUILD)/core1/%/program.txt
	$(call TOP_RUN_CASE,$(TOP_BIN),$(TOP_BUILD)/core1,core1-,$(TOP_BUILD)/core1)

TOP_TESTS += $(TOP_SMALL_TESTS) $(TOP_PARAM_TESTS) $(TOP_LIST1_TESTS) $(TOP_CORE1_TESTS)
