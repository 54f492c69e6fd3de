# Tool commands for the Makefile

MACRO_MODELS := $(wildcard rtl/common/macro_models/*.sv)

# Structural checks on the elaborated default build of one block (latches, loops, drivers)
ELAB_CMD = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) -f $(ELAB_DIR)/design.f

# Synthesis of the default build of one block at the slow corner
SYNTH_CMD = SYNTH_TOP=$(SYNTH_TOP) SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_DIR=$(SYNTH_DIR) gatesyn tools/synth.tcl && \
  echo "synth: netlist sha256 $$(sha256sum < $(SYNTH_DIR)/$(SYNTH_TOP).v | cut -d' ' -f1)"

# Layout of one design unit: synthesis into the flow's netlist, then the stock flow on the router
PNR_UNIT ?= wbuf
PNR_DIR ?= build/pnr
override PNR_DIR := $(abspath $(PNR_DIR))
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_DIR) \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=sqb_$(PNR_UNIT)_flat
PNR_RESULTS = $(PNR_DIR)/results/asap7/sqb_$(PNR_UNIT)_flat/base
PNR_NETLIST = $(PNR_DIR)/sqb_$(PNR_UNIT)_flat.v
PNR_CMD = mkdir -p $(PNR_RESULTS) $(PNR_DIR)/reports/asap7/sqb_$(PNR_UNIT)_flat/base \
    $(PNR_DIR)/logs/asap7/sqb_$(PNR_UNIT)_flat/base && \
  $(PNR_FLOW) --eval='gatesyn-netlist: ; gatesyn --orfs -o $(PNR_NETLIST)' \
    PNR_TOOL=laypnr gatesyn-netlist && \
  cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && \
  cp $(PNR_RESULTS)/1_synth.sdc $(PNR_RESULTS)/1_2_yosys.sdc && \
  $(PNR_FLOW) OPENROAD_EXE=/usr/local/bin/laypnr SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# Equivalence of the routed unit to its RTL, with the macros compared at their pins
EQUIV_CMD = tools/eqcheck_unit.sh $(PNR_UNIT) $(PNR_RESULTS)

# The synthesized default build from X: two register and job-ring tests, then one network
GATE_NETLIST = build/synth/sqb_top.v
GATE_CMD = GATE_NETLIST=$(GATE_NETLIST) tools/gate_hook.sh

# The synthesized default build of the HDR block from X: one frame test at the top level
GATE_HDR_NETLIST = build/synth_hdr/sqb_hdr_top.v
GATE_HDR_CMD = GATE_NETLIST=$(GATE_HDR_NETLIST) GATE_TOP=sqb_hdr_top GATE_TEST_DIR=dv/tests/hdr \
  GATE_CASES=test_frames.test_smallest_frame GATE_BUILD_DIR=$(CURDIR)/build/gate_hdr tools/gate_hook.sh

# The synthesized default build of the encoder block from X: an I frame then a P frame at the top level.
# Allow 90 minutes, because the run took 16 to 45 on a loaded machine.
GATE_ENC_NETLIST = build/synth_enc/sqb_enc_top.v
GATE_ENC_CMD = GATE_NETLIST=$(GATE_ENC_NETLIST) GATE_TOP=sqb_enc_top GATE_TEST_DIR=dv/tests/enc \
  GATE_CASES=test_frames.test_i_then_p_48x16 GATE_TIMEOUT=5400 GATE_BUILD_DIR=$(CURDIR)/build/gate_enc \
  tools/gate_hook.sh
