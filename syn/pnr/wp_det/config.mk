export DESIGN_NAME     = wp_det
export DESIGN_NICKNAME = wp_det

# Array logic only, with the engines as unit ports
export SYNTH_BLACKBOXES       = wp_sova
export SYNTH_CANONICALIZE_TCL := $(dir $(lastword $(MAKEFILE_LIST)))engines.tcl

# Leave edge room for the 3,931 port pins of the engines and the unit
export CORE_UTILIZATION = 30

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
