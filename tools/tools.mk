# Tool commands for the Makefile

MACRO_MODELS := $(wildcard rtl/common/macro_models/*.sv)

# Structural checks on the elaborated default build (latches, loops, drivers)
ELAB_CMD = gatesyn lint --top sqb_top --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) -f build/elab/design.f

# Synthesis and timing of the default build at the slow corner
SYNTH_CMD = gatesyn tools/synth.tcl
