# Menorca-UWB

TOP := mnr_top
RTL_LIST := rtl/mnr_top.f
BUILD ?= build
PYTHON ?= python3

# slang waivers: a unique case keeps its default so that synthesis never sees
# an uncovered value, and width casts on constants that already fit are kept to
# state the width at the use
SLANG_FLAGS := -Wextra -Wno-case-redundant-default -Wno-useless-cast -Werror

.PHONY: all ci lint elab test coverage mutants mutants-draw figures formal synth pnr gls clean

all: lint elab test

# What CI runs, with the tests built for coverage
ci: COVERAGE = 1
ci: lint formal elab test coverage mutants

lint:
	@echo "[lint] verilator -Wall on $(TOP)"
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_LIST) --top-module $(TOP)
	@echo "[lint] slang on $(TOP)"
	slang $(SLANG_FLAGS) -f $(RTL_LIST) --top $(TOP)
	@echo "[lint] clean"

elab:
	@mkdir -p $(BUILD)/elab
	@echo "[elab] yosys reads the whole design"
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "[elab] no latch, loop, undriven or multiply driven net"

# COVERAGE=1 builds the tests with line, branch and cover point coverage, and
# make coverage then checks the data of that run
COVERAGE ?= 0

test:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh

coverage:
	scripts/coverage.sh

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants

mutants-draw:
	$(PYTHON) scripts/mutants.py draw $(UNIT) --test $(TEST)

# The requirements' figures, outside CI. FIGURES=acquisition TRIALS=20 runs a
# quick subset, and JOBS sets the number of simulations at once
TRIALS ?= 500
JOBS ?= 4
NOISE_SYMBOLS ?= 10000
figures:
	$(PYTHON) dv/figures/run_figures.py --build $(BUILD)/figures --trials $(TRIALS) \
	  --noise-symbols $(NOISE_SYMBOLS) --jobs $(JOBS) $(foreach figure,$(FIGURES),--figure $(figure))

formal:
	formal/run.sh $(BUILD)/formal

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# Gate-level checks on the netlist of make synth, outside CI
gls:
	scripts/gls.sh

clean:
	rm -rf $(BUILD)
