# Decoder dispatch and merge unit test

DEC_DISPATCH_BUILD := $(BUILD)/dec_dispatch
DEC_DISPATCH_TB := dv/unit/dec_dispatch/tb_dec_dispatch.sv
DEC_DISPATCH_RTL := rtl/plw_pkg.sv rtl/plw_dec_dispatch.sv
# Builds as cores_mergedepth: one core, the product build, and a deeper merge buffer
DEC_DISPATCH_BUILDS := 1_2 2_2 2_3

.PHONY: test-dec_dispatch

$(DEC_DISPATCH_BUILD)/obj_%/Vtb_dec_dispatch: $(DEC_DISPATCH_RTL) $(DEC_DISPATCH_TB) dv/unit/dec_dispatch/test.mk
	@echo "== build dispatch testbench, $(word 1,$(subst _, ,$*)) cores, merge depth $(word 2,$(subst _, ,$*))"
	mkdir -p $(DEC_DISPATCH_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(VSIM_QUICK_BUILD) --timescale 1ns/1ps --top-module tb_dec_dispatch \
	  -GDEC_CORES=$(word 1,$(subst _, ,$*)) -GMERGE_DEPTH=$(word 2,$(subst _, ,$*)) \
	  -Mdir $(DEC_DISPATCH_BUILD)/obj_$* -o Vtb_dec_dispatch $(DEC_DISPATCH_RTL) $(DEC_DISPATCH_TB) \
	  > $(DEC_DISPATCH_BUILD)/build_$*.log 2>&1 || { tail -40 $(DEC_DISPATCH_BUILD)/build_$*.log; exit 1; }

test-dec_dispatch: $(DEC_DISPATCH_BUILDS:%=$(DEC_DISPATCH_BUILD)/obj_%/Vtb_dec_dispatch)
	@for build in $(DEC_DISPATCH_BUILDS); do \
	  echo "== dispatch test, build $$build"; \
	  set -o pipefail; $(DEC_DISPATCH_BUILD)/obj_$$build/Vtb_dec_dispatch +seed=$(SEED) $(VSIM_RUN_FLAGS) \
	    2>&1 | tee $(DEC_DISPATCH_BUILD)/sim_$$build.log || exit 1; \
	  grep -Eq $(TEST_PASSED) $(DEC_DISPATCH_BUILD)/sim_$$build.log || \
	    { echo "test-dec_dispatch failed at build $$build"; exit 1; }; \
	done

UNIT_TESTS += test-dec_dispatch
