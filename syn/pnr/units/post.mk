# Post-processing floorplan

export DIE_AREA = 0 0 150 200
export CORE_AREA = 5 5 145 195
export PLACE_DENSITY = 0.55
