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
