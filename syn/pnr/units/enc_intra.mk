# Encoder intra prediction floorplan

# Leave room for the two 256x256 line store macros and their halos
export DIE_AREA = 0 0 170 170
export CORE_AREA = 5 5 165 165
export PLACE_DENSITY = 0.55
