export DESIGN_NAME     = wp_sbuf_arb
export DESIGN_NICKNAME = wp_sbuf_arb

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
