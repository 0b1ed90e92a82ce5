# LLR fetch unit test

LLR_FETCH_BUILD := $(BUILD)/llr_fetch
LLR_FETCH_DIR := dv/unit/llr_fetch
LLR_FETCH_RTL := rtl/plw_pkg.sv rtl/plw_llr_fetch_map.sv rtl/plw_llr_fetch_walk.sv \
  rtl/plw_llr_fetch_pack.sv rtl/plw_llr_fetch.sv
LLR_FETCH_LATENCIES := 2 3
LLR_FETCH_RANDOM ?= 400

.PHONY: test-llr_fetch

$(LLR_FETCH_BUILD)/lat%/Vtb_llr_fetch: $(LLR_FETCH_RTL) $(LLR_FETCH_DIR)/tb_llr_fetch.sv $(LLR_FETCH_DIR)/test.mk
	@echo "== build LLR fetch testbench, read latency $*"
	mkdir -p $(LLR_FETCH_BUILD)/lat$*
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_llr_fetch -GLLR_READ_LATENCY=$* \
	  -Mdir $(LLR_FETCH_BUILD)/lat$* -o Vtb_llr_fetch $(LLR_FETCH_RTL) $(LLR_FETCH_DIR)/tb_llr_fetch.sv \
	  > $(LLR_FETCH_BUILD)/lat$*/build.log 2>&1 || { tail -40 $(LLR_FETCH_BUILD)/lat$*/build.log; exit 1; }

$(LLR_FETCH_BUILD)/vectors_full.txt: $(LLR_FETCH_DIR)/gen_vectors.py dv/model/plw_model/fetch.py $(VENV)/.done
	@echo "== LLR fetch vectors, full list"
	mkdir -p $(LLR_FETCH_BUILD)
	$(PYTHON) $(LLR_FETCH_DIR)/gen_vectors.py --seed 1 --random $(LLR_FETCH_RANDOM) --out $@

$(LLR_FETCH_BUILD)/vectors_sample.txt: $(LLR_FETCH_DIR)/gen_vectors.py dv/model/plw_model/fetch.py $(VENV)/.done
	@echo "== LLR fetch vectors, random sample"
	mkdir -p $(LLR_FETCH_BUILD)
	$(PYTHON) $(LLR_FETCH_DIR)/gen_vectors.py --seed 2 --random $(LLR_FETCH_RANDOM) --sections sample --out $@

test-llr_fetch: $(foreach latency,$(LLR_FETCH_LATENCIES),$(LLR_FETCH_BUILD)/lat$(latency)/Vtb_llr_fetch) \
  $(LLR_FETCH_BUILD)/vectors_full.txt $(LLR_FETCH_BUILD)/vectors_sample.txt
	@for latency in $(LLR_FETCH_LATENCIES); do \
	  vectors=$(LLR_FETCH_BUILD)/vectors_sample.txt; \
	  [ $$latency -eq 2 ] && vectors=$(LLR_FETCH_BUILD)/vectors_full.txt; \
	  echo "== LLR fetch test, read latency $$latency, $$(basename $$vectors)"; \
	  set -o pipefail; $(LLR_FETCH_BUILD)/lat$$latency/Vtb_llr_fetch +vectors=$$vectors $(VSIM_RUN_FLAGS) \
	    2>&1 | tee $(LLR_FETCH_BUILD)/lat$$latency/sim.log || exit 1; \
	  grep -Eq '^[0-9]+ passed, 0 failed$$' $(LLR_FETCH_BUILD)/lat$$latency/sim.log || \
	    { echo "test-llr_fetch failed at read latency $$latency"; exit 1; }; \
	done

UNIT_TESTS += test-llr_fetch
