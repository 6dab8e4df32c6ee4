export DESIGN_NAME      = wp_cond
export DESIGN_NICKNAME  = wp_cond
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
