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
source $script_dir/read_design.tcl

# Read macro timing models as black boxes
foreach lib $macro_libs {
  read_liberty -lib $lib
}

# Elaborate the unit with macros mapped
set extra_args {}
if {[info exists ::env(WP_KEEP_HIERARCHY)] && $::env(WP_KEEP_HIERARCHY) ne ""} {
  lappend extra_args --best-effort-hierarchy
}
wp_read_design $root $top $extra_args $black_boxes

# Keep the register copies that drive groups of macro pins. The frontend puts
# the keep attribute on the register's wire only, and opt_merge would fold the
# copies back into one flop, so the attribute is moved onto the flops.
yosys proc
setattr -set keep 1 w:* a:keep %i {%ci1:+[Q]} c:* %i
tee -q -o $out/modules.txt ls

# Turn black-boxed engines into unit ports
if {[llength $black_boxes] > 0} {
  foreach module $black_boxes {
    expose -evert t:$module
  }
}

# Generic synthesis, flattened unless a per-module breakdown is asked for
set flatten_args {-flatten}
if {[info exists ::env(WP_KEEP_HIERARCHY)] && $::env(WP_KEEP_HIERARCHY) ne ""} {
  set flatten_args {}
}
synth -top $top {*}$flatten_args -run :fine

# List every array over 4,096 bits that did not reach a macro wrapper. The
# place-and-route flow refuses such an array, so the run fails after timing it
# as flops.
set max_memory_bits 4096
set large_memories [open $out/large_memories.txt w]
set memories [tee -q -s result.string select -list t:\$mem_v2]
foreach path [split [string trim $memories] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  set bits [expr {$width * $size}]
  # A table without a write port is a constant table and maps to logic
  if {[rtlil::get_param -uint $module $instance WR_PORTS] == 0} {
    puts "synth: table $path is $size x $width ($bits bits), mapped to logic"
    continue
  }
  puts "synth: memory $path is $size x $width ($bits bits)"
  if {$bits > $max_memory_bits} {
    puts $large_memories "$path $size x $width ($bits bits)"
  }
}
close $large_memories

# Stop at word-level cells per module for the breakdown
if {$flatten_args eq {}} {
  tee -q -o $out/coarse_stat.txt stat -width
  return
}

synth -top $top {*}$flatten_args -run fine:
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
