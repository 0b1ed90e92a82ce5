# Unit layouts with the stock OpenROAD flow on ASAP7

PNR_DIR := $(BUILD)/pnr
PNR_TIMEOUT ?= 21600
# The decoder is laid out as its submodules, each at the full size but for the path module,
# because the whole decoder needs more memory than the build machine has even at two paths.
# The glue of plw_list_dec itself is timed only by make synth.
PNR_DECODER_UNITS := plw_list_dec_sched plw_list_dec_bank plw_list_dec_fg plw_list_dec_leaf \
  plw_list_dec_psum plw_list_dec_paths
PNR_UNITS := plw_pm_sort plw_crc_check plw_dci_extract plw_report_wr plw_descramble plw_llr_fetch \
  plw_cand_gen plw_skip_ctrl plw_rate_recover plw_regs plw_dec_dispatch $(PNR_DECODER_UNITS)
# The whole decoder, and the whole decoder core, at a reduced list size, only when UNIT names it
PNR_EXTRA_UNITS := plw_list_dec plw_dec_core
UNIT ?=

# Lay out the whole decoder and its path module with fewer list paths. At eight paths the
# path module alone synthesizes to 96,927 cells, as large as the whole decoder at two.
PNR_LIST_MAX ?= 2
PNR_PARAMS_plw_list_dec = VERILOG_TOP_PARAMS="LIST_MAX $(PNR_LIST_MAX)"
PNR_PARAMS_plw_list_dec_paths = VERILOG_TOP_PARAMS="LIST_MAX $(PNR_LIST_MAX)"

# Lay out the decoder core (list decoder, path-metric sorter and CRC check) as one block with
# one list path, because at two paths its detailed route needs more memory than the build
# machine has. Its register-to-register paths through the f and g unit, the LLR bank and the
# path module are then timed routed; the sorter's and path module's merging across paths is not.
PNR_CORE_LIST_MAX ?= 1
PNR_PARAMS_plw_dec_core = VERILOG_TOP_PARAMS="LIST_MAX $(PNR_CORE_LIST_MAX)"

# Size the descrambler's die by its pins, because its 790 port bits reach about 2,200 cells
# and global routing overflows at the 40 % utilization of the other units
PNR_PARAMS_plw_descramble = CORE_UTILIZATION=20

# Give the extractor the same room, because at 40 % its incremental global route after
# timing repair overflowed (GRT-0232) with about 19,500 cells on a core sized for 11,700
PNR_PARAMS_plw_dci_extract = CORE_UTILIZATION=20

# Size the dispatch unit's die by its pins too, because its 5,304 port bits need about twice
# the perimeter of a core of 40 % for its 15,900 cells (PPL-0024)
PNR_PARAMS_plw_dec_dispatch = CORE_UTILIZATION=8

# Repair the skip controller's hold once more after global routing, with the ports at the fast
# corner's span. The clock pins of its two register-file macros sit behind about 50 ps of
# routed wire that the repair at clock tree synthesis does not see, and with the repair of the
# other units its first layout missed fast-corner hold by 5.7 ps at a macro's read address.
PNR_PARAMS_plw_skip_ctrl = PLW_GLOBAL_ROUTE_HOLD_REPAIR=1

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=$* $(PNR_PARAMS_$*) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))
PNR_RESULTS = $(PNR_DIR)/$*/results/asap7/plw/base
PNR_SELECTED = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

.PHONY: pnr pnr-units pnr-summary
.SECONDARY: $(addprefix $(PNR_DIR)/,$(addsuffix /flow.done,$(PNR_UNITS) $(PNR_EXTRA_UNITS)))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -z "$(filter-out $(PNR_UNITS) $(PNR_EXTRA_UNITS),$(PNR_SELECTED))" || { echo "pnr: unknown unit $(filter-out $(PNR_UNITS) $(PNR_EXTRA_UNITS),$(PNR_SELECTED))"; exit 1; }
	@$(MAKE) --no-print-directory clock-period-check
	-$(MAKE) --no-print-directory -k pnr-units
	python3 syn/pnr_summary.py --dir $(PNR_DIR) --period $(SYNTH_PERIOD) $(PNR_SELECTED)

pnr-units: $(addprefix $(PNR_DIR)/,$(addsuffix /done,$(PNR_SELECTED)))

pnr-summary:
	python3 syn/pnr_summary.py --dir $(PNR_DIR) --period $(SYNTH_PERIOD) $(PNR_SELECTED)

# Run the flow to the final report, then time the routed design at each corner
$(PNR_DIR)/%/flow.done: $(RTL_FILES) rtl/plw.f syn/config.mk syn/macros.mk syn/constraint.sdc \
  syn/pnr_repair.tcl syn/pnr_latency.tcl | clock-period-check
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@echo "== pnr $*, stock flow, stopped after $(PNR_TIMEOUT) s"
	@mkdir -p $(PNR_DIR)/$*
	@start=$$(date +%s); \
	  timeout $(PNR_TIMEOUT) $(PNR_FLOW) finish > $(PNR_DIR)/$*/flow.log 2>&1; \
	  status=$$?; echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/flow_seconds.txt; \
	  if [ $$status -ne 0 ]; then \
	    echo "pnr: $* stopped with status $$status after $$(cat $(PNR_DIR)/$*/flow_seconds.txt) s"; \
	    tail -5 $(PNR_DIR)/$*/flow.log; exit 1; \
	  fi
	@touch $@

$(PNR_DIR)/%/done: $(PNR_DIR)/%/flow.done syn/pnr_sta.tcl syn/pnr_latency.tcl
	@echo "== pnr $*, timing at each corner"
	timeout 3600 $(PNR_FLOW) RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=7_corners run \
	  > $(PNR_DIR)/$*/corners.log 2>&1 || { tail -20 $(PNR_DIR)/$*/corners.log; exit 1; }
	@touch $@
