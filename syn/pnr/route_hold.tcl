# HOLD REPAIR ON ROUTED WIRES
# The routed wires are faster than the estimate of the global route, so hold
# is repaired once more on extracted parasitics, at both corners. The margin
# covers the wires of the new buffers, which are routed after the repair.
set route_hold_margin 5

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
read_spef $::env(RESULTS_DIR)/5_2_route_hold.spef

# The routed clock wires can move the earliest and the latest register, so the
# port delays are counted from them once more.
source [file join [file dirname [info script]] port_clock.tcl]
reference_ports_to_tree $::env(CORNERS)
report_worst_slack -min
report_tns -min

# INCREMENTAL ROUTE
global_route -start_incremental
repair_timing -hold -hold_margin $route_hold_margin -verbose
detailed_placement
global_route -end_incremental
detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1
file delete $::env(RESULTS_DIR)/5_2_route_hold.spef
