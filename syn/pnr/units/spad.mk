# Scratchpad floorplan

# Leave room for the 32 RAM macros and their halos
export DIE_AREA = 0 0 520 520
export CORE_AREA = 5 5 515 515
export PLACE_DENSITY = 0.55

# Time the ports at 320 ps of clock latency, close to the registers' insertion delay at the
# fast corner after routing (267 to 383 ps), where hold is tightest. At 100 ps the hold padding
# of every input took setup from the input paths and crowded the rows around the gather, and at
# 400 ps the outputs were padded against a tree that routing left shallower than that.
export PORT_CLOCK_LATENCY = 320

# Repair hold once more after detailed routing, on extracted wires, to 10 ps at both corners.
# The repair after global route aims at 20 ps, yet routing took up to 42 ps from output paths at
# the fast corner, where the registers' tree came out shallower than estimated.
export ROUTED_HOLD_MARGIN = 10
