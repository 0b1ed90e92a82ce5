# Formal proofs and the random simulation of their harnesses

FORMAL_BUILD := $(BUILD)/formal
FORMAL_DIR := dv/formal
FORMAL_JOBS ?= 4
FORMAL_SIM_SEEDS := 1 2 3
FORMAL_SIM_CYCLES ?= 20000

FORMAL_SIM_RTL := rtl/plw_pkg.sv rtl/plw_dec_pkg.sv rtl/plw_ram_pkg.sv rtl/plw_ram_1r1w_macro.sv \
  rtl/plw_ram_1r1w.sv $(MACRO_MODEL_FILES) rtl/plw_regs_queue.sv \
  rtl/plw_pm_sort.sv rtl/plw_skip_ctrl_bank.sv rtl/plw_skip_ctrl_history.sv \
  rtl/plw_skip_ctrl_inflight.sv rtl/plw_skip_ctrl_report.sv rtl/plw_skip_ctrl.sv \
  rtl/plw_list_dec_sched.sv rtl/plw_list_dec_bank.sv rtl/plw_list_dec_fg.sv \
  rtl/plw_list_dec_leaf.sv rtl/plw_list_dec_psum.sv rtl/plw_list_dec_paths.sv rtl/plw_list_dec.sv
FORMAL_SIM_TB := $(FORMAL_DIR)/plw_regs_queue_formal.sv $(FORMAL_DIR)/plw_pm_sort_formal.sv \
  $(FORMAL_DIR)/plw_skip_ctrl_formal.sv $(FORMAL_DIR)/plw_list_dec_formal.sv \
  $(FORMAL_DIR)/plw_list_dec_sched_formal.sv $(FORMAL_DIR)/plw_list_dec_step_formal.sv \
  $(FORMAL_DIR)/plw_formal_tb.sv
FORMAL_SIM_BIN := $(FORMAL_BUILD)/sim/Vplw_formal_tb

.PHONY: formal test-formal-sim

# Every proof; fails on a failed, undecided or timed-out proof and on a missing tool
formal:
	@echo "== formal proofs"
	@mkdir -p $(FORMAL_BUILD)
	@set -o pipefail; python3 $(FORMAL_DIR)/run_formal.py --out $(FORMAL_BUILD) --jobs $(FORMAL_JOBS) \
	  2>&1 | tee $(FORMAL_BUILD)/formal.log

$(FORMAL_SIM_BIN): $(FORMAL_SIM_RTL) $(FORMAL_SIM_TB) $(FORMAL_DIR)/test.mk
	@echo "== build formal harness simulation"
	mkdir -p $(FORMAL_BUILD)/sim
	$(VERILATOR) $(VSIM_FLAGS) $(VSIM_QUICK_BUILD) --top-module plw_formal_tb -Mdir $(FORMAL_BUILD)/sim \
	  -o Vplw_formal_tb $(FORMAL_SIM_RTL) $(FORMAL_SIM_TB) \
	  > $(FORMAL_BUILD)/sim/build.log 2>&1 || { tail -40 $(FORMAL_BUILD)/sim/build.log; exit 1; }

test-formal-sim: $(FORMAL_SIM_BIN)
	@for seed in $(FORMAL_SIM_SEEDS); do \
	  echo "== formal harnesses in simulation, seed $$seed"; \
	  $(FORMAL_SIM_BIN) +cycles=$(FORMAL_SIM_CYCLES) +verilator+rand+reset+2 +verilator+seed+$$seed $(COVER_RUN_FLAGS) \
	    > $(FORMAL_BUILD)/sim/seed$$seed.log 2>&1; \
	  status=$$?; cat $(FORMAL_BUILD)/sim/seed$$seed.log; \
	  [ $$status -eq 0 ] || { echo "test-formal-sim seed $$seed failed"; exit 1; }; \
	  grep -Eq $(TEST_PASSED) $(FORMAL_BUILD)/sim/seed$$seed.log || \
	    { echo "test-formal-sim seed $$seed failed"; exit 1; }; \
	done

UNIT_TESTS += test-formal-sim
