export DESIGN_NAME     = wp_metrics
export DESIGN_NICKNAME = wp_metrics

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
