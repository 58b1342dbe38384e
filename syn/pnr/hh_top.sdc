# Engine clock, 333 MHz, in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# IO CLOCK
# clk_io models neighbours on this clock distribution. Until the tree is built
# they are clocked at its expected insertion delay. After clock tree synthesis
# the flow counts the port delays from the earliest and the latest register of
# each corner instead (port_clock.tcl).
set clk_insertion 450
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_io]

# The real clock carries the same delay as ideal latency until its tree is built.
set_clock_latency $clk_insertion [get_clocks clk]

# Hold keeps 50 ps for the variation that the corners do not cover, because
# the skew of the built tree is propagated at each corner.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 50 [get_clocks {clk clk_io}]

# PORT BUDGETS
# The interconnect takes 60 % of the cycle at the maximum and holds data
# 50 ps past the edge at the minimum.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -clock clk_io -max [expr {0.6 * $clk_period}] $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max [expr {0.6 * $clk_period}] [all_outputs]
set_output_delay -clock clk_io -min -50 [all_outputs]
set_load 2 [all_outputs]

# The reset input goes straight into its synchronizer, so only the release
# behind that synchronizer is timed.
set_false_path -from [get_ports rst_n]
