# Rate recovery unit test

RATE_RECOVER_BUILD = $(BUILD)/rate_recover
RATE_RECOVER_TABLES := plw_polar_tables_pkg.sv \
  plw_rate_recover_rom_reliability.sv \
  plw_rate_recover_rom_rank.sv \
  plw_rate_recover_rom_pi.sv \
  plw_rate_recover_rom_subblock.sv
RATE_RECOVER_RTL := rtl/plw_pkg.sv \
  rtl/plw_polar_tables_pkg.sv \
  rtl/plw_ram_pkg.sv \
  rtl/plw_ram_1r1w_macro.sv \
  rtl/plw_ram_1r1w.sv \
  $(MACRO_MODEL_FILES) \
  rtl/plw_rate_recover_pkg.sv \
  rtl/plw_rate_recover_rom_reliability.sv \
  rtl/plw_rate_recover_rom_rank.sv \
  rtl/plw_rate_recover_rom_pi.sv \
  rtl/plw_rate_recover_rom_subblock.sv \
  rtl/plw_rate_recover_params.sv \
  rtl/plw_rate_recover_accum.sv \
  rtl/plw_rate_recover_copy.sv \
  rtl/plw_rate_recover_frozen.sv \
  rtl/plw_rate_recover_pi.sv \
  rtl/plw_rate_recover.sv

.PHONY: test-rate_recover
test-rate_recover: venv
	@echo "== rate recovery: polar tables against their generator"
	rm -rf $(RATE_RECOVER_BUILD)/tables
	mkdir -p $(RATE_RECOVER_BUILD)/tables
	$(PYTHON) rtl/gen/gen_polar_tables.py --out $(RATE_RECOVER_BUILD)/tables
	for table in $(RATE_RECOVER_TABLES); do \
	  diff -q rtl/$$table $(RATE_RECOVER_BUILD)/tables/$$table || exit 1; \
	done
	@echo "== rate recovery: vectors"
	$(PYTHON) dv/unit/rate_recover/gen_vectors.py --seed $(SEED) \
	  --code-params $(RATE_RECOVER_BUILD)/code_params.txt $(RATE_RECOVER_BUILD)/vectors.txt
	@echo "== rate recovery: build"
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_rate_recover -Mdir $(RATE_RECOVER_BUILD)/obj \
	  -o tb_rate_recover $(RATE_RECOVER_RTL) dv/unit/rate_recover/tb_rate_recover.sv \
	  > $(RATE_RECOVER_BUILD)/build.log 2>&1 || (tail -40 $(RATE_RECOVER_BUILD)/build.log; exit 1)
	@echo "== rate recovery: simulation"
	$(RATE_RECOVER_BUILD)/obj/tb_rate_recover $(VSIM_RUN_FLAGS) \
	  +vectors=$(RATE_RECOVER_BUILD)/vectors.txt +code_params=$(RATE_RECOVER_BUILD)/code_params.txt \
	  2>&1 | tee $(RATE_RECOVER_BUILD)/sim.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || exit 1; \
	  grep -Eq $(TEST_PASSED) $(RATE_RECOVER_BUILD)/sim.log || \
	    { echo "test-rate_recover ended without a passing summary"; exit 1; }

UNIT_TESTS += test-rate_recover
