# Encoder DMA and fetch buffers floorplan

# Leave room for the 14 register file macros and their halos
export DIE_AREA = 0 0 150 150
export CORE_AREA = 5 5 145 145
export PLACE_DENSITY = 0.55
