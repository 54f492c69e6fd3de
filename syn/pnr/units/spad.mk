# Scratchpad floorplan

# Leave room for the 32 RAM macros and their halos
export DIE_AREA = 0 0 520 520
export CORE_AREA = 5 5 515 515
export PLACE_DENSITY = 0.55

