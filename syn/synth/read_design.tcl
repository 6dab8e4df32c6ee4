# Design reading of the synthesis scripts

# Elaborate the top of rtl/wp_top.f with macros mapped, the given extra slang
# arguments and black-boxed modules, and check its hierarchy
proc wp_read_design {root top extra_args black_boxes} {
  set slang_args [list -D WP_ASAP7_MACROS -I $root/rtl --top $top --ignore-assertions {*}$extra_args]
  foreach module $black_boxes {
    lappend slang_args --blackboxed-module $module
  }

  # Read the file list, dropping comments and blank lines
  set sources {}
  set file_list [open $root/rtl/wp_top.f]
  foreach line [split [read $file_list] "\n"] {
    set line [string trim [regsub {#.*} $line ""]]
    if {$line ne ""} {
      lappend sources $root/$line
    }
  }
  close $file_list

  read_slang {*}$slang_args {*}$sources
  hierarchy -check -top $top
}
