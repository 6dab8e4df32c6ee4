# Unit timing at the slow corner
set top $::env(WP_TOP)
set out $::env(WP_OUT)

# Read standard cells first so that the constraints are in picoseconds
foreach lib [concat [split $::env(WP_CELL_LIBS)] $::env(WP_SEQ_LIB)] {
  read_liberty $lib
}
foreach lib [split $::env(WP_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc [file join [file dirname [info script]] wp_unit.sdc]

# Check the constraints
puts "sta: checking constraints"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks

# Report the worst paths in full
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# Split the worst slack by path class, because port paths carry the assumed port budget
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach {class from to} [list \
  reg2reg [all_registers] [all_registers] \
  in2reg $data_inputs [all_registers] \
  reg2out [all_registers] [all_outputs] \
  in2out $data_inputs [all_outputs]] {
  set path_end [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $path_end] == 0} {
    puts "CLASS $class none"
    continue
  }
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts [format "CLASS %s %s %s %s" $class [get_property $path_end slack] $start $end]
  if {$class eq "reg2reg"} {
    report_checks -path_delay max -from $from -to $to -fields {fanout} -digits 1
  }
}

# List up to 200 worst endpoints, one line each
puts "sta: path list"
set paths [find_timing_paths -path_delay max -group_path_count 200 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $paths {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_pins -quiet $pin] ne "" && [get_property $pin direction] eq "output"} {
      set inst [get_cells -quiet -of_objects $pin]
      if {[llength $inst] == 1} {
        lappend cells [get_property $inst ref_name]
      }
    }
  }
  puts [format "PATH %s %s %s %d %s" $slack $start $end [llength $cells] [join $cells ,]]
}
puts "sta: done"
