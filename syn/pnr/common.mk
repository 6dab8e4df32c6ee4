# Shared flow settings for every laid-out unit
WP_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WP_ROOT    := $(abspath $(WP_PNR_DIR)/../..)

export PLATFORM = asap7

# Sources and frontend
WP_EXTRA_FILES ?=
export VERILOG_FILES        = $(addprefix $(WP_ROOT)/,$(shell sed -e 's/\#.*//' $(WP_ROOT)/rtl/wp_top.f) $(WP_EXTRA_FILES))
export VERILOG_INCLUDE_DIRS = $(WP_ROOT)/rtl
export VERILOG_DEFINES      = -D WP_ASAP7_MACROS
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export SDC_FILE             ?= $(WP_PNR_DIR)/wp_unit.sdc

# Corners
export CORNER        = WC
export CORNERS       = WC BC

# RAM and register-file macros
WP_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(WP_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(WP_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan defaults, overridden per unit before this file is included
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
# Timing repair after the clock tree, in a script with a larger buffer budget
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(WP_PNR_DIR)/cts_repair.tcl

export POST_FINAL_REPORT_TCL = $(WP_PNR_DIR)/signoff.tcl
