# Snoqualmie-BNN

PYTHON ?= python3
BLOCK ?= all
BUILDS := default lanes8 lanes32 vec128 spadq
HDR_BUILDS := hdr_default hdr_narrow
ENC_BUILDS := enc_default enc_narrow
LINT_DIR := build/lint
BLOCKS := $(if $(filter all,$(BLOCK)),bnn hdr enc,$(BLOCK))
export BLOCK

include tools/tools.mk

.PHONY: all lint lint-bnn lint-hdr lint-enc test test-all test-verilator elab elab-bnn elab-hdr elab-enc \
  synth synth-bnn synth-hdr synth-enc pnr equiv gate gate-bnn gate-hdr gate-enc mutants mutants-bnn mutants-hdr mutants-enc formal \
  coverage clean

all: lint test elab

# Lint every build of the selected blocks (BLOCK=bnn, hdr, enc or all) with Verilator and slang
lint: $(addprefix lint-,$(BLOCKS))

lint-bnn:
	@$(MAKE) --no-print-directory lint-builds LINT_TOP=sqb_top LINT_BUILDS="$(BUILDS)"

lint-hdr:
	@$(MAKE) --no-print-directory lint-builds LINT_TOP=sqb_hdr_top LINT_BUILDS="$(HDR_BUILDS)"

lint-enc:
	@$(MAKE) --no-print-directory lint-builds LINT_TOP=sqb_enc_top LINT_BUILDS="$(ENC_BUILDS)"

lint-builds:
	@mkdir -p $(LINT_DIR)
	@set -e; for build in $(LINT_BUILDS); do \
	  echo "lint: $$build (Verilator -Wall)"; \
	  verilator --lint-only -Wall --top-module $(LINT_TOP) rtl/lint/waivers.vlt \
	    -f rtl/sqb_$$build.f -f rtl/macro_models.f; \
	  echo "lint: $$build (slang)"; \
	  slang --quiet --top $(LINT_TOP) -f rtl/sqb_$$build.f -f rtl/macro_models.f; \
	done
	@echo "lint: $(LINT_BUILDS) clean"

# Run the per-landing regression on the default simulator
test:
	$(PYTHON) dv/regress.py --tier ci

# Run the long tier too
test-all:
	$(PYTHON) dv/regress.py --tier all

# Run the cocotb suite on Verilator
test-verilator:
	$(PYTHON) dv/regress.py --tier ci --sim verilator

# Check the default build of each selected block for latches, loops and undriven or multiply
# driven nets
elab: $(addprefix elab-,$(BLOCKS))

elab-bnn:
	@$(MAKE) --no-print-directory elab-block ELAB_TOP=sqb_top ELAB_DIR=build/elab ELAB_LIST=rtl/sqb_default.f

elab-hdr:
	@$(MAKE) --no-print-directory elab-block ELAB_TOP=sqb_hdr_top ELAB_DIR=build/elab_hdr \
	  ELAB_LIST=rtl/sqb_hdr_default.f

elab-enc:
	@$(MAKE) --no-print-directory elab-block ELAB_TOP=sqb_enc_top ELAB_DIR=build/elab_enc \
	  ELAB_LIST=rtl/sqb_enc_default.f

elab-block:
	@mkdir -p $(ELAB_DIR)
	$(PYTHON) dv/flist.py $(ELAB_LIST) > $(ELAB_DIR)/design.f
	$(ELAB_CMD)

# Synthesize the default build of each selected block and time it at the slow corner
synth: $(addprefix synth-,$(BLOCKS))

synth-bnn:
	@$(MAKE) --no-print-directory synth-block SYNTH_TOP=sqb_top SYNTH_DIR=build/synth \
	  SYNTH_LIST=rtl/sqb_default.f SYNTH_UNITS="u_host u_seq u_dma u_wbuf u_spad u_array u_post"

synth-hdr:
	@$(MAKE) --no-print-directory synth-block SYNTH_TOP=sqb_hdr_top SYNTH_DIR=build/synth_hdr \
	  SYNTH_LIST=rtl/sqb_hdr_default.f \
	  SYNTH_UNITS="u_regs u_curves u_ctrl u_dma_rd u_dma_wr u_merge u_tone u_window u_denoise u_stats"

synth-enc:
	@$(MAKE) --no-print-directory synth-block SYNTH_TOP=sqb_enc_top SYNTH_DIR=build/synth_enc \
	  SYNTH_LIST=rtl/sqb_enc_default.f \
	  SYNTH_UNITS="u_regs u_ctrl u_dma_rd u_dma_wr u_refwin u_srcbuf u_side u_mc u_intra u_decide u_tq u_cavlc u_stream"

synth-block:
	@mkdir -p $(SYNTH_DIR)
	$(PYTHON) dv/flist.py $(SYNTH_LIST) > $(SYNTH_DIR)/design.f
	$(SYNTH_CMD)
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_DIR=$(SYNTH_DIR) \
	  sta -no_splash -exit syn/timing.tcl

# Place and route one design unit (PNR_UNIT, wbuf by default) at both corners
pnr:
	$(PNR_CMD)

# Prove the routed netlist of PNR_UNIT equal to its RTL
equiv:
	$(EQUIV_CMD)

# Run top-level tests of each selected block on its synthesized netlist from an unknown state
gate: $(addprefix gate-,$(BLOCKS))

gate-bnn:
	$(GATE_CMD)

gate-hdr:
	$(GATE_HDR_CMD)

gate-enc:
	$(GATE_ENC_CMD)

MUTANT_TABLE_bnn := dv/mutants/mutants.tsv
MUTANT_TABLE_hdr := dv/tests/hdr/mutants.tsv
MUTANT_TABLE_enc := dv/tests/enc/mutants.tsv

# Apply each planted fault of the selected blocks' mutant tables to a copy and run its unit test, with
# the rows of every table in one pool
mutants:
	$(PYTHON) dv/mutants/run.py $(foreach block,$(BLOCKS),--table $(MUTANT_TABLE_$(block)))

mutants-bnn mutants-hdr mutants-enc:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE_$(@:mutants-%=%))

# Run every proof of the selected blocks and fail on any failed, undecided or missing one
formal:
	$(PYTHON) dv/formal/run.py --block $(BLOCK)

# Measure line and branch coverage of each selected block's RTL over its suite on Verilator, and
# check each block's figures and plan on their own
coverage:
	$(PYTHON) dv/coverage.py --block $(BLOCKS)

clean:
	rm -rf build
