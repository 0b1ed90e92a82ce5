# Plaster-WUS build and test

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= 4

RTL_FILES := $(shell sed -e 's/\#.*//' rtl/plw.f)
MACRO_MODEL_FILES := $(shell sed -e 's/\#.*//' rtl/plw_macros.f)
VENV := $(BUILD)/venv
PYTHON := $(abspath $(VENV))/bin/python

VERILATOR ?= verilator

# Compile the generated C++ through ccache where it is installed, with the cache in the build
# folder, so that the Verilator runtime is compiled once for all testbenches
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

VLINT_FLAGS := --lint-only -Wall --top-module plw_top rtl/lint_waivers.vlt
VSIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 --no-assert-case $(VSIM_EXTRA)
VSIM_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The closing line of a passing run: at least one check passed and none failed
TEST_PASSED := '^[1-9][0-9]* passed, 0 failed$$'

# Compile the C++ of a testbench that builds for minutes and runs for seconds without
# optimization, because -Os takes two to four times as long on it
VSIM_QUICK_BUILD := -MAKEFLAGS OPT_FAST=-O0

UNIT_TESTS :=
ELAB_LATCHES := t:$$dlatch t:$$adlatch %u t:$$dlatchsr %u t:$$sr %u
# Decoder cores of the default build, each behind a clock gate with one latch
ELAB_DEC_CORES := 2

.PHONY: all lint test elab venv clean test-units mutants
all: lint test elab

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	@echo "== python environment"
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --no-cache-dir --quiet -r dv/requirements.txt
	touch $@

# Lint the full size, every smaller list size and one decoder core
LINT_PARAMS := LIST_MAX=4 LIST_MAX=2 LIST_MAX=1 DEC_CORES=1

lint:
	@echo "== verilator lint"
	$(VERILATOR) $(VLINT_FLAGS) $(RTL_FILES) $(MACRO_MODEL_FILES)
	@set -e; for param in $(LINT_PARAMS); do \
	  echo "== verilator lint, $$param"; \
	  $(VERILATOR) $(VLINT_FLAGS) -G$$param $(RTL_FILES) $(MACRO_MODEL_FILES); \
	done
	@echo "== slang"
	slang --top plw_top $(RTL_FILES) $(MACRO_MODEL_FILES)
	@set -e; for param in $(LINT_PARAMS); do \
	  echo "== slang, $$param"; \
	  slang --top plw_top -G $$param $(RTL_FILES) $(MACRO_MODEL_FILES); \
	done

ELAB_READ = read_slang --ignore-assertions --no-proc --unroll-limit=65536 $(RTL_FILES) $(MACRO_MODEL_FILES) --top plw_top
# Lower processes with every proc pass except proc_prune, which takes minutes on the constant
# tables and only drops assignments that a later one overrides, so no check depends on it.
ELAB_PROC = proc_clean; proc_rmdead; proc_init; proc_arst; proc_rom; proc_mux; proc_dlatch; proc_dff; \
  proc_memwr; proc_clean
ELAB_LATCH_LIST = tee -o $(BUILD)/elab/latches.txt select -list $(ELAB_LATCHES) %co:+[Q] w:* %i
ELAB_LATCH_COUNT = tee -o $(BUILD)/elab/latch_count.txt select -count $(ELAB_LATCHES)

elab:
	@echo "== yosys elaboration checks"
	mkdir -p $(BUILD)/elab
	yosys -q -d -l $(BUILD)/elab/yosys.log -p '$(ELAB_READ); hierarchy -check -top plw_top; $(ELAB_PROC); opt_clean; $(ELAB_LATCH_LIST); $(ELAB_LATCH_COUNT); write_json $(BUILD)/elab/netlist.json; check -assert -noinit'
	syn/check_latches.sh $(BUILD)/elab/latches.txt $(BUILD)/elab/latch_count.txt $(ELAB_DEC_CORES)
	python3 syn/check_reset.py $(BUILD)/elab/netlist.json

-include dv/unit/*/test.mk
-include dv/top/test.mk
-include dv/top/random.mk
-include dv/top/params.mk
-include dv/formal/test.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/gl/test.mk
-include dv/cover/test.mk

test-units: $(UNIT_TESTS)

test: top-bin test-units $(TOP_TESTS)
	@echo "== all tests done"

mutants: venv
	@echo "== mutants of units whose own tests pass"
	python3 dv/mutants/run.py --workdir $(BUILD)/mutants --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
