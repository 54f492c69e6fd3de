# Scratchpad floorplan

# Leave room for the 32 RAM macros and their halos
export DIE_AREA = 0 0 520 520
export CORE_AREA = 5 5 515 515
export PLACE_DENSITY = 0.55

# Time the ports at 400 ps of clock latency, between the registers' insertion delay at the fast
# corner (190 to 380 ps) and at the slow corner (290 to 640 ps). At 100 ps the hold padding of
# every input took setup from the input paths and crowded the rows around the gather.
export PORT_CLOCK_LATENCY = 400
