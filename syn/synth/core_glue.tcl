# Top-level glue synthesis with the units as black boxes
yosys -import

set root $::env(WP_ROOT)
set out $::env(WP_OUT)
set cell_libs [split [string trim $::env(WP_CELL_LIBS)]]
set units [split [string trim $::env(WP_UNITS)]]
source [file dirname [info script]]/read_design.tcl

# Read macro timing models as black boxes
foreach lib [split [string trim $::env(WP_MACRO_LIBS)]] {
  read_liberty -lib $lib
}

# Elaborate the top level without the units
wp_read_design $root wp_top {} $units

# Map the glue logic, keeping the unit instances
synth -top wp_top -run :fine
synth -top wp_top -run fine:
opt -purge
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
dfflibmap -liberty $::env(WP_SEQ_LIB)
opt
abc -D 1667 {*}$lib_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Write the glue and its cell count
tee -o $out/glue_stat.txt stat -top wp_top
write_verilog -noattr -noexpr $out/wp_top.v
