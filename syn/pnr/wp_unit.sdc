# Unit constraints at 600 MHz
create_clock -name clk -period 1667 [get_ports clk]

# Ideal launch of the maximum input delays
# OpenSTA keeps one reference pin for both delays of a port on one clock, so
# the maximum input delays are given on this virtual clock to keep the ideal
# launching edge of the synthesis budget.
create_clock -name clk_io -period 1667

# Port budgets
# Neighbouring units register their ports, so a port keeps 30 percent of the
# period for the other side's logic and wire.
set input_max 500
set output_max 500
set output_min 0

# Minimum input delay
# The launching flop sits in a neighbouring unit on the same balanced clock
# tree, so its clock arrives no earlier than this unit's earliest flop clock
# less the skew between units, taken as 35 ps at the fast corner. The delay is
# the flop's fast-corner clock-to-output of 40 ps less that skew. While the
# clocks are ideal it counts from the clock edge, and after the clock tree
# syn/pnr/cts_repair.tcl counts it from the earliest flop clock pin.
set input_clock_to_output_min 40
set input_skew 35
set input_min [expr {$input_clock_to_output_min - $input_skew}]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $input_min -clock clk -add_delay $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 3.0 [all_outputs]
