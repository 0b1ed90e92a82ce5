# Top and unit synthesis, slow-corner timing on ASAP7

include syn/macros.mk

SYNTH_DIR := $(BUILD)/synth
SYNTH_JOBS ?= 4
SYNTH_ABC_SCRIPT ?= $(FLOW_HOME)/scripts/abc_speed.script
# Clock period of the constraints in ps, which must not exceed the specification's 368.64 MHz
SYNTH_PERIOD := $(shell sed -n 's/^set clk_period \([0-9.]*\).*/\1/p' syn/constraint.sdc)
SYNTH_PERIOD_OK := $(shell awk -v period='$(SYNTH_PERIOD)' \
  'BEGIN { print (period ~ /^[0-9]+(\.[0-9]+)?$$/ && period * 368.64 <= 1e6) ? "yes" : "no" }')
SYNTH_UNITS := plw_regs plw_cand_gen plw_skip_ctrl plw_llr_fetch plw_descramble \
  plw_rate_recover plw_dec_core plw_dec_dispatch plw_pm_sort plw_crc_check plw_dci_extract \
  plw_report_wr
SYNTH_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SEQ_RVT_SS_nldm_220123 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
SYNTH_LIBS := $(addprefix $(abspath $(SYNTH_DIR))/lib/,$(addsuffix .lib,$(SYNTH_LIB_NAMES)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_ENV = SYNTH_OUT=$(abspath $(SYNTH_DIR))/$* SYNTH_UNIT=$* SYNTH_PERIOD=$(SYNTH_PERIOD) \
  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_SEQ_LIB=$(filter %SEQ_RVT_SS_nldm_220123.lib,$(SYNTH_LIBS)) \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_FILE_LIST=$(SYNTH_DIR)/unit_files.f SYNTH_SDC=syn/constraint.sdc \
  SYNTH_ABC_SCRIPT="$(SYNTH_ABC_SCRIPT)" SYNTH_DRIVER_CELL=BUFx2_ASAP7_75t_R SYNTH_LOAD=3.898

.PHONY: synth synth-top synth-units synth-libs clock-period-check

clock-period-check:
	@test "$(SYNTH_PERIOD_OK)" = yes || { echo "clock period '$(SYNTH_PERIOD)' ps read from syn/constraint.sdc is above the 2712.67 ps of 368.64 MHz"; exit 1; }

# The whole design through the stock flow's synthesis, then timed with OpenSTA. A list size
# below the full 8 paths (GL_LIST_MAX) is synthesized into its own folder, so both netlists
# can be kept.
GL_LIST_MAX ?= 8
SYNTH_TOP_DIR := $(SYNTH_DIR)/top$(if $(filter-out 8,$(GL_LIST_MAX)),_list$(GL_LIST_MAX))
SYNTH_TOP_PARAMS = $(if $(filter-out 8,$(GL_LIST_MAX)),VERILOG_TOP_PARAMS="LIST_MAX $(GL_LIST_MAX)")
SYNTH_TOP_TIMEOUT ?= 7200
SYNTH_TOP_RESULTS = $(SYNTH_TOP_DIR)/results/asap7/plw/base
SYNTH_TOP_REPORTS = $(SYNTH_TOP_DIR)/reports/asap7/plw/base
SYNTH_MACRO_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,$(addsuffix .lib,$(PLW_MACROS)))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory clock-period-check
	@rm -f $(SYNTH_TOP_DIR)/done $(addprefix $(SYNTH_DIR)/,$(addsuffix /done,$(SYNTH_UNITS)))
	-$(MAKE) --no-print-directory synth-top
	-$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) synth-units
	python3 syn/synth_summary.py --dir $(SYNTH_DIR) --period $(SYNTH_PERIOD) --top $(SYNTH_TOP_DIR) $(SYNTH_UNITS)

synth-top: $(SYNTH_TOP_DIR)/done

$(SYNTH_TOP_DIR)/done: $(SYNTH_LIBS) $(RTL_FILES) rtl/plw.f syn/config.mk syn/macros.mk syn/constraint.sdc syn/sta_top.tcl \
  | clock-period-check
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test "$(filter $(GL_LIST_MAX),2 4 8)" = "$(GL_LIST_MAX)" || { echo "synth: GL_LIST_MAX must be 2, 4 or 8"; exit 1; }
	@echo "== synth plw_top at list size $(GL_LIST_MAX), stock flow synthesis, stopped after $(SYNTH_TOP_TIMEOUT) s"
	@rm -rf $(SYNTH_TOP_DIR) && mkdir -p $(SYNTH_TOP_DIR)
	@start=$$(date +%s); \
	  timeout $(SYNTH_TOP_TIMEOUT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYNTH_TOP_DIR)) \
	    $(SYNTH_TOP_PARAMS) synth \
	    > $(SYNTH_TOP_DIR)/flow.log 2>&1; \
	  status=$$?; echo "$$(( $$(date +%s) - start ))" > $(SYNTH_TOP_DIR)/synth_seconds.txt; \
	  if [ $$status -ne 0 ]; then \
	    echo "synth: plw_top stopped with status $$status after $$(cat $(SYNTH_TOP_DIR)/synth_seconds.txt) s, last pass:"; \
	    grep -E '^[0-9.]+ Executing' $(SYNTH_TOP_DIR)/logs/asap7/plw/base/*.log 2>/dev/null | tail -3; \
	    tail -5 $(SYNTH_TOP_DIR)/flow.log; exit 1; \
	  fi
	cp $(SYNTH_TOP_REPORTS)/synth_stat.txt $(SYNTH_TOP_DIR)/stat.txt
	cp $(SYNTH_TOP_REPORTS)/synth_check.txt $(SYNTH_TOP_DIR)/check.txt
	@echo "== time plw_top at the slow corner"
	SYNTH_OUT=$(abspath $(SYNTH_TOP_DIR)) SYNTH_TOP=plw_top SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYNTH_NETLIST=$(SYNTH_TOP_RESULTS)/1_2_yosys.v \
	  SYNTH_SDC=syn/constraint.sdc timeout 1800 sta -no_init -no_splash -exit syn/sta_top.tcl \
	  > $(SYNTH_TOP_DIR)/sta.log 2>&1 || { tail -20 $(SYNTH_TOP_DIR)/sta.log; exit 1; }
	@grep "worst setup slack" $(SYNTH_TOP_DIR)/sta.log
	@touch $@

# The unit script reads the macro models only to resolve the wrappers, which it replaces
# with black boxes before mapping.
$(SYNTH_DIR)/unit_files.f: rtl/plw.f rtl/plw_macros.f
	@mkdir -p $(@D)
	cat rtl/plw.f rtl/plw_macros.f > $@

synth-units: $(addprefix $(SYNTH_DIR)/,$(addsuffix /done,$(SYNTH_UNITS)))

synth-libs: $(SYNTH_LIBS)

$(abspath $(SYNTH_DIR))/lib/%.lib:
	@mkdir -p $(@D)
	@src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$*.lib; \
	  if [ -f $$src.gz ]; then gunzip -c $$src.gz > $@; else cp $$src $@; fi

$(SYNTH_DIR)/%/done: $(SYNTH_LIBS) $(RTL_FILES) $(MACRO_MODEL_FILES) rtl/plw.f rtl/plw_macros.f \
  syn/synth_unit.tcl syn/sta_unit.tcl syn/ram_liberty.py syn/constraint.sdc $(SYNTH_DIR)/unit_files.f \
  | clock-period-check
	@echo "== synth $*"
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	$(SYNTH_ENV) timeout 1800 yosys -q -l $(SYNTH_DIR)/$*/yosys.log -c syn/synth_unit.tcl > $(SYNTH_DIR)/$*/yosys.out 2>&1 || { tail -20 $(SYNTH_DIR)/$*/yosys.out; exit 1; }
	python3 syn/ram_liberty.py $(SYNTH_DIR)/$*/ram_ports.v $(SYNTH_DIR)/$*/ram_macros.lib
	$(SYNTH_ENV) timeout 900 sta -no_init -no_splash -exit syn/sta_unit.tcl > $(SYNTH_DIR)/$*/sta.log 2>&1 || { tail -20 $(SYNTH_DIR)/$*/sta.log; exit 1; }
	@grep "worst slack" $(SYNTH_DIR)/$*/sta.log
	@touch $@
