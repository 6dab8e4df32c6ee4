# Unit synthesis for ASAP7
yosys -import

set root $::env(WP_ROOT)
set top $::env(WP_TOP)
set out $::env(WP_OUT)
set script_dir [file dirname [info script]]
set cell_libs [split $::env(WP_CELL_LIBS)]
set seq_lib $::env(WP_SEQ_LIB)
set macro_libs [split $::env(WP_MACRO_LIBS)]
set black_boxes [split [string trim $::env(WP_BLACK_BOXES)]]

# Read macro timing models as black boxes
foreach lib $macro_libs {
  read_liberty -lib $lib
}

# Elaborate the unit with macros mapped
set slang_args [list -D WP_ASAP7_MACROS -I $root/rtl --top $top --ignore-assertions]
foreach module $black_boxes {
  lappend slang_args --blackboxed-module $module
}
set sources {}
foreach line [split [read [open $root/rtl/wp_top.f]] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} {
    lappend sources $root/$line
  }
}
read_slang {*}$slang_args {*}$sources
hierarchy -check -top $top

# Turn black-boxed engines into unit ports
if {[llength $black_boxes] > 0} {
  foreach module $black_boxes {
    expose -evert t:$module
  }
}

# Generic synthesis
synth -top $top -flatten
opt -purge

# Map flops and logic
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
dfflibmap -liberty $seq_lib
opt
setundef -zero
abc -script $script_dir/abc.script -constr $script_dir/abc.constr -D 1667 \
  {*}$lib_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
autoname

# Report and write the netlist
set stat_args [concat $lib_args -liberty $seq_lib]
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
tee -o $out/stat.txt stat {*}$stat_args
write_verilog -noattr -noexpr $out/$top.v
