# Unit constraints at 600 MHz
create_clock -name clk -period 1667 [get_ports clk]

# Port budgets
# Neighbouring units register their ports, so a port keeps 30 percent of the
# period for the other side's logic and wire. The minimum input delay is the
# fast-corner clock-to-output of the launching flop.
set input_max 500
set input_min 40
set output_max 500
set output_min 0
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 3.0 [all_outputs]
