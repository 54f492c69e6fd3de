# Encoder entropy coder and stream writer floorplan

# Leave room for the 9 register file macros and their halos
export DIE_AREA = 0 0 130 130
export CORE_AREA = 5 5 125 125
export PLACE_DENSITY = 0.55
