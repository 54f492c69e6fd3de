# HDR statistics floorplan

export DIE_AREA = 0 0 90 90
export CORE_AREA = 5 5 85 85
export PLACE_DENSITY = 0.55
