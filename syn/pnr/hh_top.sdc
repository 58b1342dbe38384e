# Engine clock, 333 MHz, in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# IO CLOCK
# The port budgets are referenced to the clock as it reaches the registers, so
# the virtual clock carries the tree's expected insertion delay as source
# latency. The real clock gets the same figure as ideal latency until the tree
# is built. 450 ps lies above the tree's latest arrival at BC (0.34 ns) and
# near its earliest at WC (0.42 ns), so that the inputs need little hold
# padding at either corner. The outputs take about 0.2 ns of it at BC.
set clk_insertion 450
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_io]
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
