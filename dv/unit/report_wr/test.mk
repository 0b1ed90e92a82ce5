# Report writer unit test

REPORT_WR_BUILD := $(BUILD)/report_wr
REPORT_WR_DIR := dv/unit/report_wr
REPORT_WR_RTL := rtl/plw_pkg.sv rtl/plw_report_wr.sv
REPORT_WR_TB := $(REPORT_WR_DIR)/tb_report_wr_bench.sv $(REPORT_WR_DIR)/tb_report_wr.sv
REPORT_WR_BIN := $(REPORT_WR_BUILD)/obj/Vtb_report_wr

.PHONY: test-report_wr

# One binary holds a bench at each outstanding limit
$(REPORT_WR_BIN): $(REPORT_WR_RTL) $(REPORT_WR_TB) $(REPORT_WR_DIR)/test.mk
	@echo "== build report writer testbench"
	mkdir -p $(REPORT_WR_BUILD)/obj
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_report_wr -Mdir $(REPORT_WR_BUILD)/obj \
	  -o Vtb_report_wr $(REPORT_WR_RTL) $(REPORT_WR_TB) \
	  > $(REPORT_WR_BUILD)/build.log 2>&1 || { tail -40 $(REPORT_WR_BUILD)/build.log; exit 1; }

# The limit of 4 is the default of the top, and it also runs a stretch past the pointer wrap
test-report_wr: $(REPORT_WR_BIN)
	@for run in 2: 4:+wrap 8:; do \
	  outstanding=$${run%%:*}; extra=$${run#*:}; \
	  echo "== report writer test, $$outstanding bursts outstanding, decoder clock enables checked"; \
	  set -o pipefail; $(REPORT_WR_BIN) +outstanding=$$outstanding +seed=$(SEED) $$extra \
	    $(VSIM_RUN_FLAGS) 2>&1 | tee $(REPORT_WR_BUILD)/sim_outstanding$$outstanding.log || exit 1; \
	  grep -Eq $(TEST_PASSED) $(REPORT_WR_BUILD)/sim_outstanding$$outstanding.log || \
	    { echo "test-report_wr failed at $$outstanding bursts outstanding"; exit 1; }; \
	done

UNIT_TESTS += test-report_wr
