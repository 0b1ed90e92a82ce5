# CRC check unit test

CRC_CHECK_BUILD := $(BUILD)/crc_check
CRC_CHECK_DIR := dv/unit/crc_check
CRC_CHECK_RTL := rtl/plw_pkg.sv rtl/plw_dec_pkg.sv rtl/plw_crc_rom.sv rtl/plw_crc_check.sv
CRC_CHECK_BIN := $(CRC_CHECK_BUILD)/obj/Vtb_crc_check
CRC_CHECK_SEEDS := 1 2

.PHONY: test-crc_check

$(CRC_CHECK_BIN): $(CRC_CHECK_RTL) $(CRC_CHECK_DIR)/tb_crc_check.sv $(CRC_CHECK_DIR)/test.mk
	@echo "== build CRC check testbench"
	mkdir -p $(CRC_CHECK_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_crc_check -Mdir $(CRC_CHECK_BUILD)/obj \
	  -o Vtb_crc_check $(CRC_CHECK_RTL) $(CRC_CHECK_DIR)/tb_crc_check.sv \
	  > $(CRC_CHECK_BUILD)/build.log 2>&1 || { tail -40 $(CRC_CHECK_BUILD)/build.log; exit 1; }

test-crc_check: venv $(CRC_CHECK_BIN)
	@for seed in $(CRC_CHECK_SEEDS); do \
	  echo "== CRC check vectors, seed $$seed"; \
	  mkdir -p $(CRC_CHECK_BUILD)/seed$$seed; \
	  $(PYTHON) $(CRC_CHECK_DIR)/gen_vectors.py --seed $$seed \
	    --out $(CRC_CHECK_BUILD)/seed$$seed/vectors.txt || exit 1; \
	  echo "== CRC check trials, seed $$seed"; \
	  $(CRC_CHECK_BIN) +vectors=$(CRC_CHECK_BUILD)/seed$$seed/vectors.txt +verilator+rand+reset+2 \
	    +verilator+seed+$$seed $(COVER_RUN_FLAGS) > $(CRC_CHECK_BUILD)/seed$$seed/sim.log 2>&1; \
	  status=$$?; cat $(CRC_CHECK_BUILD)/seed$$seed/sim.log; \
	  [ $$status -eq 0 ] || { echo "test-crc_check seed $$seed failed"; exit 1; }; \
	  grep -Eq $(TEST_PASSED) $(CRC_CHECK_BUILD)/seed$$seed/sim.log || \
	    { echo "test-crc_check seed $$seed failed"; exit 1; }; \
	done

UNIT_TESTS += test-crc_check
