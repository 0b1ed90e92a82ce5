# LLR fetch unit test

LLR_FETCH_BUILD := $(BUILD)/llr_fetch
LLR_FETCH_DIR := dv/unit/llr_fetch
LLR_FETCH_RTL := rtl/plw_pkg.sv rtl/plw_llr_fetch_map.sv rtl/plw_llr_fetch_walk.sv \
  rtl/plw_llr_fetch_pack.sv rtl/plw_llr_fetch.sv
LLR_FETCH_TB := $(LLR_FETCH_DIR)/tb_llr_fetch_bench.sv $(LLR_FETCH_DIR)/tb_llr_fetch.sv
LLR_FETCH_BIN := $(LLR_FETCH_BUILD)/obj/Vtb_llr_fetch
LLR_FETCH_RANDOM ?= 400

.PHONY: test-llr_fetch

# One binary holds a bench at read latency 2 and one at 3
$(LLR_FETCH_BIN): $(LLR_FETCH_RTL) $(LLR_FETCH_TB) $(LLR_FETCH_DIR)/test.mk
	@echo "== build LLR fetch testbench"
	mkdir -p $(LLR_FETCH_BUILD)/obj
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_llr_fetch -Mdir $(LLR_FETCH_BUILD)/obj -o Vtb_llr_fetch \
	  $(LLR_FETCH_RTL) $(LLR_FETCH_TB) \
	  > $(LLR_FETCH_BUILD)/build.log 2>&1 || { tail -40 $(LLR_FETCH_BUILD)/build.log; exit 1; }

$(LLR_FETCH_BUILD)/vectors_full.txt: $(LLR_FETCH_DIR)/gen_vectors.py dv/model/plw_model/fetch.py $(VENV)/.done
	@echo "== LLR fetch vectors, full list"
	mkdir -p $(LLR_FETCH_BUILD)
	$(PYTHON) $(LLR_FETCH_DIR)/gen_vectors.py --seed 1 --random $(LLR_FETCH_RANDOM) --out $@

$(LLR_FETCH_BUILD)/vectors_sample.txt: $(LLR_FETCH_DIR)/gen_vectors.py dv/model/plw_model/fetch.py $(VENV)/.done
	@echo "== LLR fetch vectors, random sample"
	mkdir -p $(LLR_FETCH_BUILD)
	$(PYTHON) $(LLR_FETCH_DIR)/gen_vectors.py --seed 2 --random $(LLR_FETCH_RANDOM) --sections sample --out $@

test-llr_fetch: $(LLR_FETCH_BIN) $(LLR_FETCH_BUILD)/vectors_full.txt $(LLR_FETCH_BUILD)/vectors_sample.txt
	@for run in 2:full 3:sample; do \
	  latency=$${run%%:*}; vectors=$(LLR_FETCH_BUILD)/vectors_$${run##*:}.txt; \
	  echo "== LLR fetch test, read latency $$latency, $$(basename $$vectors)"; \
	  set -o pipefail; $(LLR_FETCH_BIN) +vectors=$$vectors +latency=$$latency $(VSIM_RUN_FLAGS) \
	    2>&1 | tee $(LLR_FETCH_BUILD)/sim_latency$$latency.log || exit 1; \
	  grep -Eq $(TEST_PASSED) $(LLR_FETCH_BUILD)/sim_latency$$latency.log || \
	    { echo "test-llr_fetch failed at read latency $$latency"; exit 1; }; \
	done

UNIT_TESTS += test-llr_fetch
