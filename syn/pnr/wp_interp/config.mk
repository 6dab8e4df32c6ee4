export DESIGN_NAME     = wp_interp
export DESIGN_NICKNAME = wp_interp

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
