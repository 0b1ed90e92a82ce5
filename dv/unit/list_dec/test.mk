# List decoder, sorter and CRC check unit test

LIST_DEC_BUILD := $(BUILD)/list_dec
LIST_DEC_TB := dv/unit/list_dec/tb_list_dec.sv
LIST_DEC_RTL := rtl/plw_pkg.sv rtl/plw_dec_pkg.sv rtl/plw_crc_rom.sv rtl/plw_pm_sort.sv \
  rtl/plw_crc_check.sv rtl/plw_list_dec_sched.sv rtl/plw_list_dec_bank.sv \
  rtl/plw_list_dec_fg.sv rtl/plw_list_dec_leaf.sv rtl/plw_list_dec_psum.sv rtl/plw_list_dec_paths.sv rtl/plw_list_dec.sv \
  rtl/plw_dec_core.sv
LIST_DEC_LISTS ?= 1,2,4,8
LIST_DEC_RANDOM ?= 24
LIST_DEC_CODE_DEPTHS ?= 4
# A build with one list path, on vectors of list size 1 only
LIST_DEC_ONE_BIN := $(LIST_DEC_BUILD)/obj_list1/Vtb_list_dec
LIST_DEC_ONE_RANDOM ?= 6

.PHONY: test-list_dec test-list_dec-codes

# Product queue depth, and a two-entry CRC queue that makes the decoder wait on it. The
# product depth also runs the sweep of every legal code, so only the other build is quick.
$(LIST_DEC_BUILD)/obj_q%/Vtb_list_dec: $(LIST_DEC_RTL) $(LIST_DEC_TB) dv/unit/list_dec/test.mk
	@echo "== build list decoder testbench, CRC queue depth $*"
	mkdir -p $(LIST_DEC_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(if $(filter 2,$*),$(VSIM_QUICK_BUILD)) --timescale 1ns/1ps --top-module tb_list_dec -GCRC_QUEUE_DEPTH=$* \
	  -Mdir $(LIST_DEC_BUILD)/obj_q$* -o Vtb_list_dec $(LIST_DEC_RTL) $(LIST_DEC_TB) \
	  > $(LIST_DEC_BUILD)/build_q$*.log 2>&1 || { tail -40 $(LIST_DEC_BUILD)/build_q$*.log; exit 1; }

$(LIST_DEC_ONE_BIN): $(LIST_DEC_RTL) $(LIST_DEC_TB) dv/unit/list_dec/test.mk
	@echo "== build list decoder testbench, LIST_MAX 1"
	mkdir -p $(LIST_DEC_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(VSIM_QUICK_BUILD) --timescale 1ns/1ps --top-module tb_list_dec -GLIST_MAX=1 \
	  -Mdir $(LIST_DEC_BUILD)/obj_list1 -o Vtb_list_dec $(LIST_DEC_RTL) $(LIST_DEC_TB) \
	  > $(LIST_DEC_BUILD)/build_list1.log 2>&1 || { tail -40 $(LIST_DEC_BUILD)/build_list1.log; exit 1; }

$(LIST_DEC_BUILD)/vectors.txt: dv/unit/list_dec/gen_vectors.py $(wildcard dv/model/plw_model/*.py) $(VENV)/.done
	@echo "== list decoder vectors"
	mkdir -p $(LIST_DEC_BUILD)
	$(PYTHON) dv/unit/list_dec/gen_vectors.py --out $@ --seed $(SEED) --lists $(LIST_DEC_LISTS) \
	  --random $(LIST_DEC_RANDOM)

$(LIST_DEC_BUILD)/vectors_list1.txt: dv/unit/list_dec/gen_vectors.py $(wildcard dv/model/plw_model/*.py) $(VENV)/.done
	@echo "== list decoder vectors, list size 1"
	mkdir -p $(LIST_DEC_BUILD)
	$(PYTHON) dv/unit/list_dec/gen_vectors.py --out $@ --seed $(SEED) --lists 1 \
	  --random $(LIST_DEC_ONE_RANDOM)

# Run the testbench of folder obj_$(1) on vectors file $(2), with $(3) naming the build in its
# messages
define LIST_DEC_RUN
	@echo "== list decoder test, $(3)"
	@set -o pipefail; $(LIST_DEC_BUILD)/obj_$(1)/Vtb_list_dec +vectors=$(LIST_DEC_BUILD)/$(2) \
	  $(VSIM_RUN_FLAGS) 2>&1 | tee $(LIST_DEC_BUILD)/sim_$(1).log
	@grep -Eq $(TEST_PASSED) $(LIST_DEC_BUILD)/sim_$(1).log || \
	  { echo "test-list_dec failed at $(3)"; exit 1; }
endef

test-list_dec: $(LIST_DEC_BUILD)/obj_q4/Vtb_list_dec $(LIST_DEC_BUILD)/obj_q2/Vtb_list_dec \
  $(LIST_DEC_ONE_BIN) $(LIST_DEC_BUILD)/vectors.txt $(LIST_DEC_BUILD)/vectors_list1.txt
	$(call LIST_DEC_RUN,q4,vectors.txt,CRC queue depth 4)
	$(call LIST_DEC_RUN,q2,vectors.txt,CRC queue depth 2)
	$(call LIST_DEC_RUN,list1,vectors_list1.txt,LIST_MAX 1)

# Every legal code at every list size, at the product CRC queue depth unless asked otherwise
$(LIST_DEC_BUILD)/codes.txt: dv/unit/list_dec/gen_codes.py dv/unit/list_dec/gen_vectors.py \
  $(wildcard dv/model/plw_model/*.py) $(VENV)/.done
	@echo "== list decoder vectors, every legal code"
	mkdir -p $(LIST_DEC_BUILD)
	$(PYTHON) dv/unit/list_dec/gen_codes.py --out $@ --costs $(LIST_DEC_BUILD)/code_costs.txt \
	  --seed $(SEED) --lists $(LIST_DEC_LISTS)

test-list_dec-codes: $(LIST_DEC_CODE_DEPTHS:%=$(LIST_DEC_BUILD)/obj_q%/Vtb_list_dec) \
  $(LIST_DEC_BUILD)/codes.txt
	@for depth in $(LIST_DEC_CODE_DEPTHS); do \
	  echo "== list decoder, every legal code, CRC queue depth $$depth"; \
	  set -o pipefail; $(LIST_DEC_BUILD)/obj_q$$depth/Vtb_list_dec \
	    +vectors=$(LIST_DEC_BUILD)/codes.txt $(VSIM_RUN_FLAGS) \
	    > $(LIST_DEC_BUILD)/sim_codes_q$$depth.log 2>&1 || \
	    { tail -20 $(LIST_DEC_BUILD)/sim_codes_q$$depth.log; exit 1; }; \
	  grep -E '^(FAIL|  walker differs|codes|CRC queue|[0-9]+ passed)' \
	    $(LIST_DEC_BUILD)/sim_codes_q$$depth.log; \
	  grep -Eq $(TEST_PASSED) $(LIST_DEC_BUILD)/sim_codes_q$$depth.log || \
	    { echo "test-list_dec-codes failed at CRC queue depth $$depth"; exit 1; }; \
	done

UNIT_TESTS += test-list_dec test-list_dec-codes
