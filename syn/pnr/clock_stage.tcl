# Clock insertion delay of a flow stage

# Load the stage the way the flow's own steps do
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] clock_insertion.tcl]
set stage 4_cts
if {[info exists ::env(CLOCK_STAGE)]} {
  set stage $::env(CLOCK_STAGE)
}
load_design $stage.odb $stage.sdc

# Time the tree with placement parasitics, as the flow does after the clock tree
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

set report_file $::env(REPORTS_DIR)/${stage}_clock.rpt
set report [open $report_file w]
write_clock_insertion $report $stage
close $report
puts "clock_stage: written to $report_file"
