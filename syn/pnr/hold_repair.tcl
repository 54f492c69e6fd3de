# Hold repair after global route

# Repair hold again without a buffer cap, because the flow's own repair in this step keeps the
# default cap, which units whose inputs feed registers almost directly reach. The 20 ps margin
# covers the hold slack that detailed routing took from register pairs of the array (9 to 14 ps).
estimate_parasitics -global_routing
repair_timing -hold -hold_margin 20 -max_buffer_percent 100

# Route again around the new buffers
global_route -start_incremental
detailed_placement
global_route -end_incremental
