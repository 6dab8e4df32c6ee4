# Sign-off figures per corner, run by the flow after its final report
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Setup and hold at both corners
foreach {corner check} {WC max WC min BC max BC min} {
  set worst [sta::worst_slack -corner $corner -$check]
  set total [sta::total_negative_slack -corner $corner -$check]
  puts $signoff "signoff: $corner $check worst_slack [format %.2f $worst] tns [format %.2f $total]"
}

# Clock insertion delay at both corners
source [file join [file dirname [file normalize [info script]]] clock_insertion.tcl]
write_clock_insertion $signoff signoff

# Logic cells and area, without fill, tap and decap cells
set cells 0
set cell_area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $signoff "signoff: cells $cells cell_area [format %.1f $cell_area] core_area [format %.1f $core_area]"

# Power at the slow corner
report_power -corner WC -format json > $::env(REPORTS_DIR)/6_power_wc.json

# Nets without a route
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signoff: unrouted_nets $unrouted"
close $signoff
puts "signoff: written to $signoff_file"
