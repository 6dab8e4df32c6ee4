# Clock insertion delay of a unit

# Return the earliest and latest rising clock arrival at a pin in one corner
proc clock_arrival {pin corner} {
  sta::redirect_string_begin
  set failed [catch {report_arrival $pin -scene $corner -digits 2} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error "clock_insertion: $message"
  }
  if {![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    error "clock_insertion: no rising clock arrival at [get_full_name $pin] in $corner"
  }
  return [list $early $late]
}

# Write the earliest and latest clock arrival at flop and macro clock pins
# Each corner gets one line, tagged with the stage, of the pin counts and the
# arrivals in ps from the clk port. A unit without macros gives no macro
# arrivals.
proc write_clock_insertion {channel tag} {
  if {![get_property [get_clocks clk] is_propagated]} {
    error "clock_insertion: clock clk is ideal"
  }

  # Sort the clock pins of flops and macros
  set flop_pins {}
  set macro_pins {}
  foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"] {
    set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
    if {[get_property $cell is_memory]} {
      lappend macro_pins $pin
    } else {
      lappend flop_pins $pin
    }
  }
  if {[llength $flop_pins] == 0} {
    error "clock_insertion: no flop clock pin found"
  }

  # Take the extremes over each group at each corner
  foreach corner {WC BC} {
    set line "$tag: $corner clock flop_pins [llength $flop_pins]"
    foreach {kind pins} [list flop $flop_pins macro $macro_pins] {
      if {$kind eq "macro"} {
        append line " macro_pins [llength $pins]"
      }
      if {[llength $pins] == 0} {
        continue
      }
      set earliest 1e30
      set latest -1e30
      foreach pin $pins {
        lassign [clock_arrival $pin $corner] early late
        set earliest [expr {min($earliest, $early)}]
        set latest [expr {max($latest, $late)}]
      }
      append line " ${kind}_min [format %.2f $earliest] ${kind}_max [format %.2f $latest]"
    }
    puts $channel $line
  }
}
