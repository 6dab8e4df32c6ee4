# Output arrival of one unit against the port budget of its neighbours
set top $::env(WP_TOP)
set out $::env(WP_OUT)

# Read the unit netlist with the unit constraints
foreach lib [concat [split [string trim $::env(WP_CELL_LIBS)]] $::env(WP_SEQ_LIB) [split [string trim $::env(WP_MACRO_LIBS)]]] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc [file join [file dirname [info script]] wp_unit.sdc]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Name the bus of a port bit
proc bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] "" name
  return $name
}

# Take the arrival that the receiving unit assumes, 500 ps unless the
# constraints split the period for that output
proc budget {name} {
  if {[dict exists $::wp_output_arrival $name]} {
    return [dict get $::wp_output_arrival $name]
  }
  return 500.0
}

# Record the latest bit of every output bus, with the arrival at the output
# and the delay from the start of the path
proc worst_by_bus {path_ends} {
  set worst [dict create]
  foreach path_end $path_ends {
    set points [get_property $path_end points]
    set arrival [get_property [lindex $points end] arrival]
    set delay [expr {$arrival - [get_property [lindex $points 0] arrival]}]
    set name [bus [get_property $path_end endpoint]]
    if {![dict exists $worst $name] || $arrival > [lindex [dict get $worst $name] 0]} {
      dict set worst $name [list $arrival [get_full_name [get_property $path_end startpoint]] $delay]
    }
  }
  return $worst
}

# List the latest arrival from a flop or macro at every output bus
set path_ends [find_timing_paths -path_delay max -from [all_registers] -to [all_outputs] \
  -group_path_count 1000000 -endpoint_path_count 1]
dict for {name value} [worst_by_bus $path_ends] {
  lassign $value arrival start delay
  puts [format "REG2OUT %s %.1f %s %.1f" $name $arrival $start [budget $name]]
}

# List every input bus that reaches an output bus without a flop, with the
# arrival at the output from the input delay of the constraints and the delay
# through the unit
set groups [dict create]
foreach pin $data_inputs {
  dict lappend groups [bus $pin] $pin
}
dict for {input pins} $groups {
  set path_ends [find_timing_paths -path_delay max -from $pins -to [all_outputs] \
    -group_path_count 1000000 -endpoint_path_count 1]
  dict for {name value} [worst_by_bus $path_ends] {
    lassign $value arrival start delay
    puts [format "IN2OUT %s %.1f %s %.1f %.1f" $name $arrival $input $delay [budget $name]]
  }
}
puts "boundary: done"
