# ACS slice timing at the slow corner
foreach lib [glob *.lib] {
  read_liberty $lib
}
read_verilog acs_slice_net.v
link_design $::env(TOP)
read_sdc [file join [file dirname [info script]] acs.sdc]
report_checks -path_delay max -digits 1 -group_path_count 3
report_wns -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
