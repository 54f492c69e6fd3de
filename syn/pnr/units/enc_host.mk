# Encoder host port and frame control floorplan

export DIE_AREA = 0 0 100 100
export CORE_AREA = 5 5 95 95
export PLACE_DENSITY = 0.55
