# Gate-level simulation of the synthesized netlist

# GL_LIST_MAX (syn/synth.mk) selects the netlist of make synth-top and the LIST_MAX of the
# testbench and of the model's vectors, each in a folder of its own below the full size
GL_BUILD := $(BUILD)/gl$(if $(filter-out 8,$(GL_LIST_MAX)),_list$(GL_LIST_MAX))
GL_NETLIST ?= $(SYNTH_TOP_RESULTS)/1_2_yosys.v
GL_CASE ?= e2e_list1
GL_VECTORS := $(GL_BUILD)/vectors/$(GL_CASE)
GL_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GL_SEQ_LIB_MODELS = $(filter %_SEQ_RVT_TT_220101.v,$(GL_CELL_MODELS))
# The Verilator run takes the library's combinational models and the cycle models of the
# sequential cells, whose notifier triggers made the run too slow (dv/gl/plw_gl_seq_cells.v)
GL_SEQ_CYCLE_MODELS := dv/gl/plw_gl_seq_cells.v
GL_TOP_CELL_MODELS = $(filter-out $(GL_SEQ_LIB_MODELS),$(GL_CELL_MODELS)) $(GL_SEQ_CYCLE_MODELS)
GL_PKG_FILES := rtl/plw_pkg.sv
GL_JOBS ?= 2
# Decoder cores of the netlist, which make synth-top leaves at the default of plw_top, each with
# one clock gate cell
GL_DEC_CORES ?= 2

# The flags of the RTL build without coverage, which means nothing on a netlist. Every
# generated file is compiled on its own, because Verilator otherwise joins them into one
# group per job, and a group of the two-path netlist (about 140 MB of C++) took over 7 GB
# to compile.
GL_VSIM_FLAGS = --binary --timing --assert -j $(GL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 --no-assert-case +define+PLW_GATE_LEVEL \
  --output-groups 0
GL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compile the generated model with -O1, because -Os takes four times as long on a netlist
# for a model that runs no faster
GL_CXX_FLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0
GL_TIME := /usr/bin/time -f "%e s, %M kB peak"
GL_TB_FILES := dv/top/plw_tb_if.sv dv/top/plw_tb_pkg.sv dv/top/plw_tb_top.sv
GL_BIN := $(GL_BUILD)/obj/Vplw_tb_top
GL_RUN := $(GL_BUILD)/$(GL_CASE)
GL_RESET_FILES := dv/gl/plw_gl_reset_tb.sv

.PHONY: gl gl-cells gl-reset gl-top gl-netlist

gl: gl-cells gl-reset gl-top
	@echo "== gate-level tests done"

# Stop with a clear message rather than start a synthesis of most of an hour
gl-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GL_CELL_MODELS)" || { echo "gl: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "gl: no netlist $(GL_NETLIST), run make synth-top first"; \
	  exit 1; }

$(GL_NETLIST):
	@echo "gl: no netlist $@, run make synth-top first"; exit 1

# List the ready and valid nets that the netlist still names
$(GL_BUILD)/plw_gl_probes.svh: $(GL_NETLIST) dv/gl/gl_probes.py | gl-netlist
	@mkdir -p $(@D)
	python3 dv/gl/gl_probes.py --netlist $(GL_NETLIST) --clock-gates $(GL_DEC_CORES) --out $@

# Icarus from X, with the macro models' concurrent assertions left out
$(GL_BUILD)/reset.vvp: $(GL_BUILD)/plw_gl_probes.svh $(GL_RESET_FILES) $(MACRO_MODEL_FILES) | gl-netlist
	@echo "== build gate-level reset check"
	@$(GL_TIME) -o $(GL_BUILD)/reset_build_time.txt iverilog -g2012 -gsupported-assertions \
	  -I $(GL_BUILD) -s plw_gl_reset_tb -o $@ $(GL_PKG_FILES) $(GL_RESET_FILES) \
	  $(MACRO_MODEL_FILES) $(GL_CELL_MODELS) $(GL_NETLIST) > $(GL_BUILD)/reset_build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GL_BUILD)/reset_build.log | tail -20; echo "0 passed, 1 failed"; exit 1; }
	@echo "build: $$(cat $(GL_BUILD)/reset_build_time.txt)"

gl-reset: $(GL_BUILD)/reset.vvp
	@echo "== gate-level reset check from X"
	@$(GL_TIME) -o $(GL_BUILD)/reset_run_time.txt vvp -n $(GL_BUILD)/reset.vvp 2>&1 | \
	  tee $(GL_BUILD)/reset.log | grep -v "^VCD"; \
	  status=$${PIPESTATUS[0]}; \
	  echo "run: $$(cat $(GL_BUILD)/reset_run_time.txt)"; \
	  grep -Eq $(TEST_PASSED) $(GL_BUILD)/reset.log && [ $$status -eq 0 ] || \
	    { echo "gl-reset failed, checked nothing or stopped without a summary (exit $$status)"; exit 1; }

# The cycle models of the sequential cells against the library's models, in Icarus, with the
# cycle models renamed so that both sit in one build
$(GL_BUILD)/cells.vvp: dv/gl/plw_gl_cells_tb.sv $(GL_SEQ_CYCLE_MODELS)
	@test -n "$(GL_SEQ_LIB_MODELS)" || { echo "gl: no ASAP7 sequential cell models under FLOW_HOME"; \
	  echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p $(GL_BUILD)
	sed -e 's/\(module [A-Za-z0-9]*_ASAP7_75t_R\)/\1_cycle/' $(GL_SEQ_CYCLE_MODELS) \
	  > $(GL_BUILD)/plw_gl_seq_cells_renamed.v
	iverilog -g2012 -s plw_gl_cells_tb -o $@ dv/gl/plw_gl_cells_tb.sv \
	  $(GL_BUILD)/plw_gl_seq_cells_renamed.v $(GL_SEQ_LIB_MODELS) 2>&1 | grep -v "sorry: ifnone"; \
	  test -f $@

gl-cells: $(GL_BUILD)/cells.vvp
	@echo "== cycle models of the sequential cells against the library"
	@vvp -n $(GL_BUILD)/cells.vvp > $(GL_BUILD)/cells.log 2>&1; status=$$?; cat $(GL_BUILD)/cells.log; \
	  grep -Eq $(TEST_PASSED) $(GL_BUILD)/cells.log && [ $$status -eq 0 ] || \
	    { echo "gl-cells failed or checked nothing (exit $$status)"; exit 1; }

# The top-level testbench on the netlist, with its probes of the RTL hierarchy switched off
$(GL_BIN): $(GL_TB_FILES) $(MACRO_MODEL_FILES) $(GL_SEQ_CYCLE_MODELS) dv/gl/test.mk $(GL_NETLIST) | gl-netlist
	@echo "== build top-level testbench on the netlist, LIST_MAX $(GL_LIST_MAX)"
	@mkdir -p $(GL_BUILD)
	@$(GL_TIME) -o $(GL_BUILD)/top_build_time.txt $(VERILATOR) $(GL_VSIM_FLAGS) --timescale 1ps/1ps \
	  -MAKEFLAGS "$(GL_CXX_FLAGS)" --top-module plw_tb_top -GLIST_MAX=$(GL_LIST_MAX) \
	  -Mdir $(GL_BUILD)/obj -o Vplw_tb_top \
	  $(GL_PKG_FILES) \
	  $(MACRO_MODEL_FILES) $(GL_TOP_CELL_MODELS) $(GL_NETLIST) $(GL_TB_FILES) \
	  > $(GL_BUILD)/top_build.log 2>&1 || \
	  { tail -40 $(GL_BUILD)/top_build.log; echo "0 passed, 1 failed"; exit 1; }
	@echo "build: $$(cat $(GL_BUILD)/top_build_time.txt)"

# The model's vectors for a build of GL_LIST_MAX paths
$(GL_VECTORS)/program.txt: dv/tests/cases/$(GL_CASE).py $(TOP_MODEL_FILES) $(VENV)/.done
	@echo "== vectors for $(GL_CASE), LIST_MAX $(GL_LIST_MAX)"
	rm -rf $(GL_VECTORS)
	@$(PYTHON) dv/top/write_vectors.py --case $(GL_CASE) --list-max $(GL_LIST_MAX) \
	  --out $(GL_VECTORS) || { rm -rf $(GL_VECTORS); echo "0 passed, 1 failed"; exit 1; }

gl-top: gl-cells $(GL_BIN) $(GL_VECTORS)/program.txt
	@echo "== top-level test $(GL_CASE) on the netlist, LIST_MAX $(GL_LIST_MAX)"
	@mkdir -p $(GL_RUN)
	@$(GL_TIME) -o $(GL_RUN)/run_time.txt $(GL_BIN) +vectors=$(GL_VECTORS) \
	  $(GL_RUN_FLAGS) 2>&1 | tee $(GL_RUN)/sim.log | sed -e '/^- /d'; \
	  status=$${PIPESTATUS[0]}; \
	  echo "run: $$(cat $(GL_RUN)/run_time.txt)"; \
	  if ! grep -Eq $(TOP_SUMMARY) $(GL_RUN)/sim.log; then \
	    echo "gl-top $(GL_CASE) stopped without a summary (exit $$status)"; \
	    echo "0 passed, 1 failed"; exit 1; \
	  fi; \
	  grep -Eq $(TEST_PASSED) $(GL_RUN)/sim.log && [ $$status -eq 0 ] || \
	    { echo "gl-top $(GL_CASE) failed or checked nothing (exit $$status)"; exit 1; }
