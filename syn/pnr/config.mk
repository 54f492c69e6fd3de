# Layout of one design unit behind its flat-port wrapper (ASAP7)

export PLATFORM = asap7
export DESIGN_NAME ?= sqb_wbuf_flat
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

UNIT_NAME = $(patsubst sqb_%_flat,%,$(DESIGN_NAME))

# Sources of the unit, its wrapper and the shared package. An HDR or encoder unit takes its
# block's list without the block's top, and synthesis keeps what the wrapper instantiates.
# The list is read once here, because the flow exports VERILOG_FILES to every recipe and a
# deferred shell call ran the file list script again for each one.
REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))../..)
BLOCK_LIST_hdr = rtl/sqb_hdr_default.f
BLOCK_LIST_enc = rtl/sqb_enc_default.f
UNIT_BLOCK = $(firstword $(subst _, ,$(UNIT_NAME)))
ifneq ($(BLOCK_LIST_$(UNIT_BLOCK)),)
UNIT_SOURCES := $(filter-out %/sqb_$(UNIT_BLOCK)_top.sv,$(shell cd $(REPO_ROOT) && \
  python3 dv/flist.py $(BLOCK_LIST_$(UNIT_BLOCK)) 2>/dev/null))
else
UNIT_SOURCES := $(abspath $(addprefix $(REPO_ROOT)/,$(shell cd $(REPO_ROOT) && \
  cat rtl/common.f rtl/$(UNIT_NAME)/*.f 2>/dev/null)))
endif
export VERILOG_FILES = $(UNIT_SOURCES) $(abspath $(DESIGN_DIR)/../$(DESIGN_NAME).sv)
export SDC_FILE = $(abspath $(DESIGN_DIR)/../sqb_top.sdc)

# Macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
ifneq ($(filter hdr enc,$(UNIT_BLOCK)),)
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan, with per-unit sizes in units/<unit>.mk
-include $(dir $(DESIGN_CONFIG))units/$(UNIT_NAME).mk
export DIE_AREA ?= 0 0 420 420
export CORE_AREA ?= 5 5 415 415
export PLACE_DENSITY ?= 0.55

# Time the ports on the built clock tree, and repair there instead of in the clock tree step
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(DESIGN_DIR)/port_timing.tcl

# Repair hold once more after global route, past the buffer cap of the flow's own pass
export POST_GLOBAL_ROUTE_TCL = $(DESIGN_DIR)/hold_repair.tcl

# Report each corner and the wiring at the end
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl

export NUM_CORES := $(shell nproc)
