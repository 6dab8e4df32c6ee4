export DESIGN_NAME     = wp_cond
export DESIGN_NICKNAME = wp_cond

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
