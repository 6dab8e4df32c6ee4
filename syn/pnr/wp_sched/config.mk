export DESIGN_NAME     = wp_sched
export DESIGN_NICKNAME = wp_sched

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
