export DESIGN_NAME     = wp_agc
export DESIGN_NICKNAME = wp_agc

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
