export DESIGN_NAME     = wp_sbuf_arb_slice
export DESIGN_NICKNAME = wp_sbuf_arb_slice

# The sector buffer's bank arbiter between flops, from its timing harness
WP_EXTRA_FILES = syn/pnr/wp_sbuf_arb_slice/wp_sbuf_arb_slice.v

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
