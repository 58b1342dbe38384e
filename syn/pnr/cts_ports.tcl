# PORT DELAYS ON THE TREE
# From here on every port delay counts from the earliest or the latest
# clock sink of each corner (port_clock.tcl). The repair after clock tree
# synthesis therefore runs here, on these delays, and the flow's own repair of
# this step is off (SKIP_CTS_REPAIR_TIMING).
source [file join [file dirname [info script]] port_clock.tcl]
reference_ports_to_tree $::env(CORNERS)

# REPAIR
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
