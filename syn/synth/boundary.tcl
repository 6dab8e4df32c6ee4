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
set input_delay 500.0
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Name the bus of a port bit
proc bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] "" name
  return $name
}

# Record the latest bit of every output bus
proc worst_by_bus {path_ends offset} {
  set worst [dict create]
  foreach path_end $path_ends {
    set arrival [expr {[get_property [lindex [get_property $path_end points] end] arrival] - $offset}]
    set name [bus [get_property $path_end endpoint]]
    if {![dict exists $worst $name] || $arrival > [lindex [dict get $worst $name] 0]} {
      dict set worst $name [list $arrival [get_full_name [get_property $path_end startpoint]]]
    }
  }
  return $worst
}

# List the latest arrival from a flop or macro at every output bus
set path_ends [find_timing_paths -path_delay max -from [all_registers] -to [all_outputs] \
  -group_path_count 1000000 -endpoint_path_count 1]
dict for {name value} [worst_by_bus $path_ends 0.0] {
  puts [format "REG2OUT %s %.1f %s" $name {*}$value]
}

# List every input bus that reaches an output bus without a flop, with the
# delay from the input
set groups [dict create]
foreach pin $data_inputs {
  dict lappend groups [bus $pin] $pin
}
dict for {input pins} $groups {
  set path_ends [find_timing_paths -path_delay max -from $pins -to [all_outputs] \
    -group_path_count 1000000 -endpoint_path_count 1]
  dict for {name value} [worst_by_bus $path_ends $input_delay] {
    puts [format "IN2OUT %s %.1f %s" $name [lindex $value 0] $input]
  }
}
puts "boundary: done"
