export DESIGN_NAME     = wp_ctrl
export DESIGN_NICKNAME = wp_ctrl

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
