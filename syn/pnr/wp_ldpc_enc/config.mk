export DESIGN_NAME     = wp_ldpc_enc
export DESIGN_NICKNAME = wp_ldpc_enc

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
