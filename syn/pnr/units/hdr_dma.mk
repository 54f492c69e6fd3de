# HDR DMA floorplan

# Leave room for the 11 register file macros and their halos
export DIE_AREA = 0 0 140 140
export CORE_AREA = 5 5 135 135
export PLACE_DENSITY = 0.55
