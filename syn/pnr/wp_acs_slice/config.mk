export DESIGN_NAME     = wp_acs_slice
export DESIGN_NICKNAME = wp_acs_slice

# One 16-state ACS array of the detector engine, from its timing harness
WP_EXTRA_FILES = syn/acs/wp_acs_slice.v

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
