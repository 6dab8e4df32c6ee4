export DESIGN_NAME     = wp_release
export DESIGN_NICKNAME = wp_release

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
