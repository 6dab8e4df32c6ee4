export DESIGN_NAME     = wp_wenc
export DESIGN_NICKNAME = wp_wenc

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
