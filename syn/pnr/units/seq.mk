# Sequencer floorplan

export DIE_AREA = 0 0 70 70
export CORE_AREA = 5 5 65 65
export PLACE_DENSITY = 0.55
