# Encoder intra prediction floorplan

# Leave room for the two 256x256 line store macros and their halos
export DIE_AREA = 0 0 140 140
export CORE_AREA = 5 5 135 135
export PLACE_DENSITY = 0.55
