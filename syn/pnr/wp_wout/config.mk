export DESIGN_NAME     = wp_wout
export DESIGN_NICKNAME = wp_wout

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
