export DESIGN_NAME     = wp_ldpc_read
export DESIGN_NICKNAME = wp_ldpc_read

# One eighth of the decoder lanes with their sign and message macros. The
# control copies keep about eight macro pins per net, as in the whole decoder.
# The rotator's steps of 128 and 256 lanes are not exact below 129 lanes.
export VERILOG_TOP_PARAMS = LANES 48 SIGN_COPIES 1 MESSAGE_COPIES 3

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
