# Encoder mode decision floorplan

export DIE_AREA = 0 0 210 210
export CORE_AREA = 5 5 205 205
export PLACE_DENSITY = 0.55
