# Engine pins as unit ports
yosys -import

# Move every engine pin to a port of its own, so that paths into and out of an
# engine get the port budget
expose -evert t:wp_sova

# Drop the engine clock pins, because a clock port that leaves the unit would
# be timed as data
delete -port w:g_engine*.u_sova.clk

# Drop the buses that only pass through the unit between the engines and the
# sector buffer. They hold no logic of the array, and their 11,264 pins would
# not fit on the unit's edge.
delete -port w:g_engine*.u_sova.dp_flush w:g_engine*.u_sova.rst_n
delete -port w:g_engine*.u_sova.m_rd_* w:g_engine*.u_sova.s_rd_ready w:g_engine*.u_sova.s_rsp_*
delete -port w:g_engine*.u_sova.m_wr_* w:g_engine*.u_sova.s_wr_ready
delete -port w:drd_* w:dwr_*
opt_clean

# Give the engine ports plain names (engine3_s_bind for g_engine[3].u_sova.s_bind)
yosys cd wp_det
foreach path [split [string trim [tee -q -s result.string select -list x:g_engine*.u_sova.*]] "\n"] {
  set name [lindex [split $path "/"] end]
  if {[regexp {^g_engine\[(\d+)\]\.u_sova\.(\w+)$} $name -> engine pin]} {
    yosys rename "\\$name" "engine${engine}_$pin"
  }
}
yosys cd
