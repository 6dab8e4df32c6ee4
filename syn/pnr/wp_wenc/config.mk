export DESIGN_NAME     = wp_wenc
export DESIGN_NICKNAME = wp_wenc

# Clock tree with at most two macros on a leaf buffer
# The flow's default puts up to four buffer macros on one leaf across 67 um,
# and their clock pins then arrive up to 50 ps after the flops that drive
# their write data, against the macros' 50 ps hold time. Two macros per leaf
# bring the latest macro clock to within 10 ps of the latest flop clock at the
# fast corner.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2

# Hold margin of the repair after the clock tree
# Legalizing the hold buffers moves them and took up to 4 ps of the repaired
# hold slack at the fast corner on the buffer macros' write-data pins, so the
# repair aims 10 ps above zero.
export HOLD_SLACK_MARGIN = 10

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
