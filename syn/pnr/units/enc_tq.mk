# Encoder transform unit floorplan

export DIE_AREA = 0 0 180 180
export CORE_AREA = 5 5 175 175
export PLACE_DENSITY = 0.55
