# Encoder reference window and motion compensation floorplan

# Leave room for the 12 window bank macros (256x256) and their halos
export DIE_AREA = 0 0 280 280
export CORE_AREA = 5 5 275 275
export PLACE_DENSITY = 0.55
