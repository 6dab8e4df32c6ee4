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

# Name the worst path of the core by its ends
set path_end [find_timing_paths -path_delay max -group_path_count 1]
puts [format "WORST %.1f %s %s" [get_property $path_end slack] \
  [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]

# List the unit instances, with the detector array and its engines in place
# of the wrapper that holds them
set units {}
foreach cell [concat [get_cells *] [get_cells -quiet u_det/*]] {
  if {[get_property $cell is_hierarchical] && [get_full_name $cell] ne "u_det"} {
    lappend units [get_full_name $cell]
  }
}
puts [format "sta-core: %d unit instances" [llength $units]]

# Name the unit that holds a leaf pin, glue for a top-level cell or port for
# a core port
proc unit_of {pin units} {
  set name [get_full_name $pin]
  if {[string first "/" $name] < 0} {
    return port
  }
  set owner ""
  foreach unit $units {
    if {[string first "$unit/" $name] == 0 && [string length $unit] > [string length $owner]} {
      set owner $unit
    }
  }
  if {$owner eq ""} {
    return glue
  }
  return $owner
}

# Take every leaf load outside the driving unit on the net of each unit
# output. Every path through such a load crosses the boundary, so the worst
# slack of those loads is that of the worst crossing path, and no path filter
# over the whole core is needed.
set worst_slack ""
set output_bits 0
set crossing_bits 0
foreach unit $units {
  set pairs [dict create]
  foreach boundary_pin [get_pins $unit/*] {
    if {[get_property $boundary_pin direction] ne "output"} {
      continue
    }
    incr output_bits
    set net [get_nets -quiet -of_objects $boundary_pin]
    if {$net eq "" || $net eq "NULL"} {
      continue
    }
    set pins [$net connected_pin_iterator]
    set crossed 0
    while {[$pins has_next]} {
      set pin [$pins next]
      if {![$pin is_leaf] || ![$pin is_load]} {
        continue
      }
      set receiver [unit_of $pin $units]
      if {$receiver eq $unit} {
        continue
      }
      # Skip the clock network, which the engine clock pins of the detector
      # array join, because a flop clock pin carries the slack of the paths
      # that the flop launches
      if {[get_property $pin clocks] ne ""} {
        continue
      }
      set crossed 1
      set slack [get_property $pin slack_max]
      if {$slack eq "INF"} {
        continue
      }
      if {![dict exists $pairs $receiver] || $slack < [lindex [dict get $pairs $receiver] 0]} {
        dict set pairs $receiver [list $slack [get_full_name $boundary_pin] [get_full_name $pin]]
      }
      if {$worst_slack eq "" || $slack < $worst_slack} {
        set worst_slack $slack
        set worst_load $pin
      }
    }
    $pins finish
    incr crossing_bits $crossed
  }
  dict for {receiver value} $pairs {
    lassign $value slack boundary_pin load
    puts [format "CROSS %s %s %.1f %s %s" $unit $receiver $slack $boundary_pin $load]
  }
}
puts [format "sta-core: %d unit output bits, %d with a load in another unit or the glue" \
  $output_bits $crossing_bits]

# Report the worst crossing path in full, from one filtered search through its
# load only
if {$worst_slack ne ""} {
  puts "sta-core: worst crossing path, through [get_full_name $worst_load]"
  set path_end [find_timing_paths -path_delay max -through $worst_load -group_path_count 1]
  puts [format "CROSSPATH %.1f %s %s %s %s" [get_property $path_end slack] \
    [unit_of [get_property $path_end startpoint] $units] [unit_of [get_property $path_end endpoint] $units] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  sta::report_path_end $path_end
}
puts "sta-core: done"
