# Hold repair after detailed routing, for units whose floorplan file sets ROUTED_HOLD_MARGIN

# The repair after global route times the clock tree on estimated wires, and detailed routing
# can leave the tree shallower than that at the fast corner. This pass times the routed design
# on extracted wires, the same extraction as sign-off, pads the ends that miss the margin at
# either corner and routes the changed nets again. Its last route writes the report of router
# design rule violations that sign-off counts.
define_process_corner -ext_model_index 0 X
repair_routed_timing -skip_design -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_args [list -max_buffer_percent 100] \
  -route_args $::all_args
