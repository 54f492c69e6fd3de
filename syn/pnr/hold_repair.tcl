# Hold repair after global route

# Repair hold without a buffer cap, because the pass before clock tree synthesis stops at its
# budget on units whose inputs feed registers almost directly. The 20 ps margin covers the
# hold slack that detailed routing took from register pairs of the array (9 to 14 ps).
estimate_parasitics -global_routing
repair_timing -hold -hold_margin 20 -max_buffer_percent 100

# Route again around the new buffers
global_route -start_incremental
detailed_placement
global_route -end_incremental
