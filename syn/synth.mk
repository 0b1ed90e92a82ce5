# Unit synthesis and slow-corner timing on ASAP7

SYNTH_DIR := $(BUILD)/synth
SYNTH_JOBS ?= 4
SYNTH_ABC_SCRIPT ?= $(FLOW_HOME)/scripts/abc_speed.script
SYNTH_PERIOD := $(shell sed -n 's/^set clk_period \([0-9]*\).*/\1/p' syn/constraint.sdc)
SYNTH_UNITS := plw_regs plw_cand_gen plw_skip_ctrl plw_llr_fetch plw_descramble \
  plw_rate_recover plw_list_dec plw_pm_sort plw_crc_check plw_dci_extract plw_report_wr
SYNTH_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SEQ_RVT_SS_nldm_220123 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
SYNTH_LIBS := $(addprefix $(abspath $(SYNTH_DIR))/lib/,$(addsuffix .lib,$(SYNTH_LIB_NAMES)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_ENV = SYNTH_OUT=$(abspath $(SYNTH_DIR))/$* SYNTH_UNIT=$* SYNTH_PERIOD=$(SYNTH_PERIOD) \
  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_SEQ_LIB=$(filter %SEQ_RVT_SS_nldm_220123.lib,$(SYNTH_LIBS)) \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_FILE_LIST=rtl/plw.f SYNTH_SDC=syn/constraint.sdc \
  SYNTH_ABC_SCRIPT="$(SYNTH_ABC_SCRIPT)" SYNTH_DRIVER_CELL=BUFx2_ASAP7_75t_R SYNTH_LOAD=3.898

.PHONY: synth synth-units synth-libs

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test "$(SYNTH_PERIOD)" = 2713 || { echo "synth: clock period '$(SYNTH_PERIOD)' read from syn/constraint.sdc, expected 2713 ps"; exit 1; }
	@rm -f $(addprefix $(SYNTH_DIR)/,$(addsuffix /done,$(SYNTH_UNITS)))
	-$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) synth-units
	python3 syn/synth_summary.py --dir $(SYNTH_DIR) --period $(SYNTH_PERIOD) $(SYNTH_UNITS)

synth-units: $(addprefix $(SYNTH_DIR)/,$(addsuffix /done,$(SYNTH_UNITS)))

synth-libs: $(SYNTH_LIBS)

$(abspath $(SYNTH_DIR))/lib/%.lib:
	@mkdir -p $(@D)
	@src=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$*.lib; \
	  if [ -f $$src.gz ]; then gunzip -c $$src.gz > $@; else cp $$src $@; fi

$(SYNTH_DIR)/%/done: $(SYNTH_LIBS) syn/synth_unit.tcl syn/sta_unit.tcl syn/ram_liberty.py syn/constraint.sdc rtl/plw.f
	@echo "== synth $*"
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	$(SYNTH_ENV) timeout 1800 yosys -q -l $(SYNTH_DIR)/$*/yosys.log -c syn/synth_unit.tcl > $(SYNTH_DIR)/$*/yosys.out 2>&1 || { tail -20 $(SYNTH_DIR)/$*/yosys.out; exit 1; }
	python3 syn/ram_liberty.py $(SYNTH_DIR)/$*/ram_ports.v $(SYNTH_DIR)/$*/ram_macros.lib
	$(SYNTH_ENV) timeout 900 sta -no_init -no_splash -exit syn/sta_unit.tcl > $(SYNTH_DIR)/$*/sta.log 2>&1 || { tail -20 $(SYNTH_DIR)/$*/sta.log; exit 1; }
	@grep "worst slack" $(SYNTH_DIR)/$*/sta.log
	@touch $@
