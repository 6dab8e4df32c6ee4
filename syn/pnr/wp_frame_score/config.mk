export DESIGN_NAME     = wp_frame_score
export DESIGN_NICKNAME = wp_frame_score

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
