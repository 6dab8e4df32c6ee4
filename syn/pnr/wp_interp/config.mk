export DESIGN_NAME     = wp_interp
export DESIGN_NICKNAME = wp_interp

# The coefficient tables become ROMs of 128 x 78 bits that map to logic, so
# the flow's memory limit is raised above them
export SYNTH_MEMORY_MAX_BITS = 10240

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
