# Whole-core timing at the slow corner
set out $::env(WP_OUT)

# Read the libraries, the unit netlists and the glue
foreach lib [concat [split [string trim $::env(WP_CELL_LIBS)]] $::env(WP_SEQ_LIB) [split [string trim $::env(WP_MACRO_LIBS)]]] {
  read_liberty $lib
}
foreach netlist [split [string trim $::env(WP_NETLISTS)]] {
  puts "sta-core: reading $netlist"
  read_verilog $netlist
}
puts "sta-core: linking wp_top"
link_design wp_top
read_sdc [file join [file dirname [info script]] wp_unit.sdc]
puts [format "sta-core: %d instances" [llength [get_cells -hierarchical *]]]

# Check the constraints
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks

# Report the worst paths and the totals
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# Split the worst slack by path class at the core ports
set registers [all_registers]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach {class from to} [list \
  reg2reg $registers $registers \
  in2reg $data_inputs $registers \
  reg2out $registers [all_outputs] \
  in2out $data_inputs [all_outputs]] {
  set path_end [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $path_end] == 0} {
    puts "CLASS $class none"
    continue
  }
  puts [format "CLASS %s %.1f %s %s" $class [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
}

# Find the worst register-to-register path through the pins of every unit
# instance, which is the worst path that crosses that unit's boundary
set boundaries {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend boundaries [get_full_name $cell]
  }
}
foreach cell [get_cells u_det/*] {
  if {[get_property $cell is_hierarchical]} {
    lappend boundaries [get_full_name $cell]
  }
}
set worst_slack ""
foreach boundary $boundaries {
  set path_end [find_timing_paths -path_delay max -from $registers -to $registers \
    -through [get_pins $boundary/*] -group_path_count 1]
  if {[llength $path_end] == 0} {
    puts "CROSS $boundary none"
    continue
  }
  set slack [get_property $path_end slack]
  puts [format "CROSS %s %.1f %s %s" $boundary $slack \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  if {$worst_slack eq "" || $slack < $worst_slack} {
    set worst_slack $slack
    set worst_boundary $boundary
  }
}

# Report the worst crossing path in full
if {$worst_slack ne ""} {
  puts "sta-core: worst crossing path, through $worst_boundary"
  report_checks -path_delay max -from $registers -to $registers -through [get_pins $worst_boundary/*] \
    -fields {fanout} -digits 1
}
puts "sta-core: done"
