# Candidate generator unit tests

CAND_GEN_BUILD := $(BUILD)/cand_gen
CAND_GEN_SEEDS := 1 2 3
CAND_GEN_ROMS := plw_cand_gen_rom_power.sv plw_cand_gen_rom_span.sv plw_cand_gen_rom_count.sv
CAND_GEN_RTL := rtl/plw_pkg.sv rtl/plw_ram_pkg.sv rtl/plw_ram_1r1w_macro.sv rtl/plw_ram_1r1w.sv \
  $(MACRO_MODEL_FILES) $(addprefix rtl/,$(CAND_GEN_ROMS)) \
  rtl/plw_cand_gen_mod.sv rtl/plw_cand_gen_cce.sv rtl/plw_cand_gen_hash.sv \
  rtl/plw_cand_gen_enum.sv rtl/plw_cand_gen_list.sv rtl/plw_cand_gen.sv
CAND_GEN_DIR := dv/unit/cand_gen
CAND_GEN_LIST_BIN := $(CAND_GEN_BUILD)/list/Vtb_cand_gen
CAND_GEN_ARITH_BIN := $(CAND_GEN_BUILD)/arith/Vtb_cand_gen_arith

.PHONY: test-cand_gen

$(CAND_GEN_LIST_BIN): $(CAND_GEN_RTL) $(CAND_GEN_DIR)/tb_cand_gen.sv $(CAND_GEN_DIR)/test.mk
	@echo "== build candidate generator testbench"
	mkdir -p $(CAND_GEN_BUILD)/list
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_cand_gen -Mdir $(CAND_GEN_BUILD)/list \
	  -o Vtb_cand_gen $(CAND_GEN_RTL) $(CAND_GEN_DIR)/tb_cand_gen.sv \
	  > $(CAND_GEN_BUILD)/list/build.log 2>&1 || { tail -40 $(CAND_GEN_BUILD)/list/build.log; exit 1; }

$(CAND_GEN_ARITH_BIN): $(CAND_GEN_RTL) $(CAND_GEN_DIR)/tb_cand_gen_arith.sv $(CAND_GEN_DIR)/test.mk
	@echo "== build candidate generator arithmetic testbench"
	mkdir -p $(CAND_GEN_BUILD)/arith
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_cand_gen_arith -Mdir $(CAND_GEN_BUILD)/arith \
	  -o Vtb_cand_gen_arith $(CAND_GEN_RTL) $(CAND_GEN_DIR)/tb_cand_gen_arith.sv \
	  > $(CAND_GEN_BUILD)/arith/build.log 2>&1 || { tail -40 $(CAND_GEN_BUILD)/arith/build.log; exit 1; }

test-cand_gen: venv $(CAND_GEN_LIST_BIN) $(CAND_GEN_ARITH_BIN)
	@echo "== candidate generator tables match their generator"
	rm -rf $(CAND_GEN_BUILD)/rom
	mkdir -p $(CAND_GEN_BUILD)/rom
	$(PYTHON) rtl/gen/plw_cand_gen_rom.py --out $(CAND_GEN_BUILD)/rom
	for rom in $(CAND_GEN_ROMS); do \
	  diff -q rtl/$$rom $(CAND_GEN_BUILD)/rom/$$rom || exit 1; \
	done
	@for seed in $(CAND_GEN_SEEDS); do \
	  echo "== candidate generator vectors, seed $$seed"; \
	  mkdir -p $(CAND_GEN_BUILD)/seed$$seed; \
	  $(PYTHON) $(CAND_GEN_DIR)/gen_vectors.py --seed $$seed --out $(CAND_GEN_BUILD)/seed$$seed/vectors.txt \
	    --hash-out $(CAND_GEN_BUILD)/seed$$seed/hash.txt || exit 1; \
	done
	@echo "== candidate generator arithmetic, exhaustive"
	@set -o pipefail; $(CAND_GEN_ARITH_BIN) +hash=$(CAND_GEN_BUILD)/seed1/hash.txt $(VSIM_RUN_FLAGS) \
	  2>&1 | tee $(CAND_GEN_BUILD)/arith/sim.log
	@grep -Eq $(TEST_PASSED) $(CAND_GEN_BUILD)/arith/sim.log || \
	  { echo "test-cand_gen arithmetic failed"; exit 1; }
	@for seed in $(CAND_GEN_SEEDS); do \
	  echo "== candidate generator lists, seed $$seed"; \
	  $(CAND_GEN_LIST_BIN) +vectors=$(CAND_GEN_BUILD)/seed$$seed/vectors.txt +verilator+rand+reset+2 $(COVER_RUN_FLAGS) \
	    +verilator+seed+$$seed > $(CAND_GEN_BUILD)/seed$$seed/sim.log 2>&1; \
	  status=$$?; cat $(CAND_GEN_BUILD)/seed$$seed/sim.log; \
	  [ $$status -eq 0 ] || { echo "test-cand_gen seed $$seed failed"; exit 1; }; \
	  grep -Eq $(TEST_PASSED) $(CAND_GEN_BUILD)/seed$$seed/sim.log || \
	    { echo "test-cand_gen seed $$seed failed"; exit 1; }; \
	done

UNIT_TESTS += test-cand_gen
