# 600 MHz in picoseconds
create_clock -name clk -period 1667 [get_ports clk]

# The keep mask comes from the emission logic in the same cycle
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 400 -clock clk [get_ports -quiet s_keep*]
set_output_delay 0 -clock clk [all_outputs]
set_load 2 [all_outputs]
