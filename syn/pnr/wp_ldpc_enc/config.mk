export DESIGN_NAME     = wp_ldpc_enc
export DESIGN_NICKNAME = wp_ldpc_enc

# Hold margin of the repair after the clock tree
# Flops drive the read address and write enable of the edge-table macros
# straight, and the macro clock can arrive 9 ps after the flop clock against
# the macros' 50 ps hold time. Without a margin the routed layout missed hold
# on those pins by up to 3.5 ps at the fast corner, so the repair aims 10 ps
# above zero.
export HOLD_SLACK_MARGIN = 10

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
