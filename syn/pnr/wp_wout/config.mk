export DESIGN_NAME     = wp_wout
export DESIGN_NICKNAME = wp_wout

# Repair after the clock tree in a script of its own, with room for the hold
# buffers of its port-loaded flops
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL := $(dir $(lastword $(MAKEFILE_LIST)))cts_repair.tcl

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
