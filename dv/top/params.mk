# Parameter values refused at elaboration

# Values of the parameters of plw_top with a legal range or a value fixed by the package that
# elaboration must refuse, and a legal value on each side of each range that it must accept.
# Every value runs through slang, and a few through Verilator lint as well.
PARAMS_REFUSED := DEC_CORES=0 DEC_CORES=3 DEC_CORES=4 \
  LIST_MAX=0 LIST_MAX=3 LIST_MAX=5 LIST_MAX=6 LIST_MAX=7 LIST_MAX=9 LIST_MAX=16 \
  OCC_QUEUE_DEPTH=0 OCC_QUEUE_DEPTH=1 OCC_QUEUE_DEPTH=16 \
  MAX_CANDIDATES=63 MAX_CANDIDATES=65 MAX_CANDIDATES=96 \
  LLR_ADDR_WIDTH=11 AXI_ADDR_WIDTH=40 AXI_ID_WIDTH=2
PARAMS_ACCEPTED := DEC_CORES=1 DEC_CORES=2 LIST_MAX=1 LIST_MAX=2 LIST_MAX=4 LIST_MAX=8 \
  OCC_QUEUE_DEPTH=2 OCC_QUEUE_DEPTH=15 MAX_CANDIDATES=64
PARAMS_VERILATOR_REFUSED := DEC_CORES=0 DEC_CORES=3 OCC_QUEUE_DEPTH=1 OCC_QUEUE_DEPTH=16
PARAMS_VERILATOR_ACCEPTED := DEC_CORES=1 OCC_QUEUE_DEPTH=15

# A known failing value runs every time and is reported without failing the target. Each is
# listed with its reason under known issues in the README.
PARAMS_KNOWN_FAILING :=

PARAMS_CHECK = python3 dv/top/params_refused.py --known $(PARAMS_KNOWN_FAILING)

.PHONY: test-params-refused

test-params-refused:
	@echo "== parameter values refused by slang"
	@$(PARAMS_CHECK) --tool slang --refused $(PARAMS_REFUSED) --accepted $(PARAMS_ACCEPTED) \
	  -- $(RTL_FILES) $(MACRO_MODEL_FILES)
	@echo "== parameter values refused by verilator lint"
	@$(PARAMS_CHECK) --tool verilator --refused $(PARAMS_VERILATOR_REFUSED) \
	  --accepted $(PARAMS_VERILATOR_ACCEPTED) -- $(RTL_FILES) $(MACRO_MODEL_FILES)

UNIT_TESTS += test-params-refused
