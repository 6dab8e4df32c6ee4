# Unit constraints at 600 MHz
create_clock -name clk -period 1667 [get_ports clk]

# Port budget of 30 percent of the period
set io_delay 500
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.0 [all_outputs]

# Do not time the reset input before placement. Its fanout reaches every
# control flop unbuffered until the reset tree is built at placement, so any
# figure now would describe the missing tree rather than the logic.
set_input_delay $io_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
