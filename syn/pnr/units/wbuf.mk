# Weight buffer floorplan

export DIE_AREA = 0 0 420 420
export CORE_AREA = 5 5 415 415
export PLACE_DENSITY = 0.55
