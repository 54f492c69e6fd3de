# HDR denoise floorplan

export DIE_AREA = 0 0 110 110
export CORE_AREA = 5 5 105 105
export PLACE_DENSITY = 0.55
