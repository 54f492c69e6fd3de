# Array floorplan

export DIE_AREA = 0 0 200 200
export CORE_AREA = 5 5 195 195
export PLACE_DENSITY = 0.55
