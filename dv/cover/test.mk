# Line, branch and functional coverage

COVER ?= 1
COVER_BUILD := $(BUILD)/cover
COVER_DATA := $(COVER_BUILD)/data
COVER_DIR := dv/cover
COVER_MIN ?= 90
COVER_UNIT_TESTS := test-cand_gen test-list_dec test-list_dec-codes test-rate_recover test-formal-sim test-llr_fetch \
  test-crc_check
COVER_TESTS = $(COVER_UNIT_TESTS) $(filter-out test-top-random,$(TOP_TESTS)) \
  $(addprefix test-top-random-,$(RANDOM_SEEDS))

# Instrument the builds that the tests already use, so coverage only merges and reports.
# Every run names its own data file, because one target can run its binary several times.
ifeq ($(COVER),1)
VSIM_FLAGS += --coverage-line --coverage-user
COVER_RUN_FLAGS = +verilator+coverage+file+$$(mkdir -p $(COVER_DATA) && mktemp $(COVER_DATA)/$@.XXXXXX)
VSIM_RUN_FLAGS += $(COVER_RUN_FLAGS)
endif

# Rebuild every testbench when instrumentation is switched on or off
COVER_STAMP := $(COVER_BUILD)/flags.$(COVER)

$(COVER_STAMP):
	mkdir -p $(COVER_BUILD)
	rm -f $(COVER_BUILD)/flags.*
	touch $@

$(TOP_BIN) $(TOP_SMALL_BIN) $(TOP_PARAM_BIN) $(TOP_LIST1_BIN) $(CAND_GEN_LIST_BIN) $(CAND_GEN_ARITH_BIN) \
  $(FORMAL_SIM_BIN) $(LLR_FETCH_BIN) $(LIST_DEC_BUILD)/obj_q4/Vtb_list_dec $(LIST_DEC_BUILD)/obj_q2/Vtb_list_dec \
  $(LIST_DEC_ONE_BIN) $(CRC_CHECK_BIN) $(REPORT_WR_BIN): $(COVER_STAMP)

# Cover points of the top-level testbench
TOP_TB_FILES += dv/top/plw_tb_cover.sv
$(TOP_BIN) $(TOP_SMALL_BIN) $(TOP_PARAM_BIN) $(TOP_LIST1_BIN): dv/top/plw_tb_cover.sv

.PHONY: coverage

coverage:
	@[ "$(COVER)" = 1 ] || { echo "coverage needs the COVER=1 builds"; exit 1; }
	@mkdir -p $(COVER_BUILD)
	@set -o pipefail; python3 $(COVER_DIR)/report.py --data-dir $(COVER_DATA) --out $(COVER_BUILD) \
	  --tests $(COVER_TESTS) --sources $(RTL_FILES) \
	  --exclusions $(COVER_DIR)/exclusions.txt --known-gaps $(COVER_DIR)/known_gaps.txt \
	  --minimum $(COVER_MIN) 2>&1 | tee $(COVER_BUILD)/report.txt
