export DESIGN_NAME     = wp_timing_loop
export DESIGN_NICKNAME = wp_timing_loop

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
