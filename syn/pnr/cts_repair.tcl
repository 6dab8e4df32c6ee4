# Timing repair after the clock tree, with a larger buffer budget

# Find the earliest flop clock at the fast corner
set launch_pin ""
set launch_arrival 1e30
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"] {
  set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if {[get_property $cell is_memory]} {
    continue
  }
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival < $launch_arrival} {
    set launch_arrival $arrival
    set launch_pin [get_full_name $pin]
  }
}
if {$launch_pin eq ""} {
  error "cts_repair: no flop clock pin found"
}

# Count the minimum input delays from that clock pin
# The value is the minimum input delay of wp_unit.sdc (40 ps clock-to-output
# less 35 ps of skew between units). Its launching flop is on the same
# balanced tree as this unit's flops, and the reference pin follows the tree at
# each corner.
set input_min 5
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -min $input_min -clock clk -reference_pin [get_pins $launch_pin] -add_delay $inputs
puts "cts_repair: minimum input delays counted from $launch_pin, [format %.1f $launch_arrival] ps at the fast corner"

# Flops and macro pins that load a port straight may still need hold buffers,
# and the write-path units hold enough of them to exhaust the flow's default
# budget of 20% of the cells
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -setup_margin 0 -hold_margin $hold_margin -repair_tns 100 -max_buffer_percent 60 -verbose

# Legalize the added buffers
detailed_placement
check_placement -verbose
