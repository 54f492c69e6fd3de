# Snoqualmie-BNN

PYTHON ?= python3
BUILDS := default lanes8 lanes32 vec128 spadq
LINT_DIR := build/lint

include tools/tools.mk

.PHONY: all lint test test-all test-verilator elab synth pnr equiv gate mutants formal coverage clean

all: lint test elab

# Lint every build with Verilator and slang
lint:
	@mkdir -p $(LINT_DIR)
	@set -e; for build in $(BUILDS); do \
	  echo "lint: $$build (Verilator -Wall)"; \
	  verilator --lint-only -Wall --top-module sqb_top rtl/lint/waivers.vlt \
	    -f rtl/sqb_$$build.f -f rtl/macro_models.f; \
	  echo "lint: $$build (slang)"; \
	  slang --quiet --top sqb_top -f rtl/sqb_$$build.f -f rtl/macro_models.f; \
	done
	@echo "lint: all builds clean"

# Run the per-landing regression on the default simulator
test:
	$(PYTHON) dv/regress.py --tier ci

# Run the long tier too
test-all:
	$(PYTHON) dv/regress.py --tier all

# Run the cocotb suite on Verilator
test-verilator:
	$(PYTHON) dv/regress.py --tier ci --sim verilator

# Check the default build for latches, loops and undriven or multiply driven nets
elab:
	@mkdir -p build/elab
	$(PYTHON) dv/flist.py rtl/sqb_default.f > build/elab/design.f
	$(ELAB_CMD)

# Synthesize the default build and time it at the slow corner
synth:
	@mkdir -p build/synth
	$(PYTHON) dv/flist.py rtl/sqb_default.f > build/synth/design.f
	$(SYNTH_CMD)
	sta -no_splash -exit syn/timing.tcl

# Place and route one design unit (PNR_UNIT, wbuf by default) at both corners
pnr:
	$(PNR_CMD)

# Prove the routed netlist of PNR_UNIT equal to its RTL
equiv:
	$(EQUIV_CMD)

# Run the register tests and one network on the synthesized netlist from an unknown state
gate:
	$(GATE_CMD)

# Apply each planted fault of the mutant table to a copy and run its unit test
mutants:
	$(PYTHON) dv/mutants/run.py

# Run every proof and fail on any failed, undecided or missing one
formal:
	$(PYTHON) dv/formal/run.py

# Measure line and branch coverage of the RTL over the suite on Verilator
coverage:
	$(PYTHON) dv/coverage.py

clean:
	rm -rf build
