# Unit synthesis: the engine clock, with a fifth of the cycle at each port.
create_clock -name clk -period 3000 [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]
set_input_delay -clock clk 600 [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay -clock clk 600 [all_outputs]
