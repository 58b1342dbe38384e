# Engine clock, 333 MHz, in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# PORT BUDGETS
# The interconnect takes 60 % of the cycle at the maximum and holds data
# 50 ps past the edge at the minimum.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -clock clk -max [expr {0.6 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max [expr {0.6 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]
set_load 2 [all_outputs]

# The reset input goes straight into its synchronizer, so only the release
# behind that synchronizer is timed.
set_false_path -from [get_ports rst_n]
