export DESIGN_NAME     = wp_eq_fdts
export DESIGN_NICKNAME = wp_eq_fdts

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
