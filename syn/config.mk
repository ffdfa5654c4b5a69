# OpenROAD flow settings for Realgar-SCL on ASAP7
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PWD)/syn/config.mk DESIGN_NAME=rsl_dec_core

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= rsl_dec_core
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources from the build's file list, which holds paths from the repository root
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's|//.*||' -e 's|\#.*||' $(PROJECT_ROOT)/rtl/$(DESIGN_NAME).f))
export SDC_FILE = $(PROJECT_ROOT)/syn/constraints.sdc

# Macros behind the RAM wrappers
MACROS = fakeram7_256x32 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired with some margin, because routing after the last repair
# took up to 14 ps of hold slack at the fast corner
export HOLD_SLACK_MARGIN ?= 20

# Rate recovery lost 20.6 ps of hold in routing after a repair to 20 ps, so
# it repairs to 30. The gather's repair to 20 ps put hold buffers on paths of
# its read pipeline that were short of setup (-184 ps at the slow corner), so
# it repairs to 10.
ifeq ($(DESIGN_NAME),rsl_rate_recover)
export HOLD_SLACK_MARGIN = 30
endif
ifeq ($(DESIGN_NAME),rsl_llr_gather)
export HOLD_SLACK_MARGIN = 10
endif

# Setup and hold are repaired after the clock tree by our own hook, once the
# port clock has the tree's latency
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PROJECT_ROOT)/syn/post_cts.tcl

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The rate recovery hands its three mother-code buffers out on ports, and the
# reduced engine takes them in (12,307 pins), more than every second track of
# their edges can take, so their pins go on every track
ifneq ($(filter rsl_rate_recover rsl_sc_engine,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The UCI encoder's register files are placed by hand, see the script
ifneq ($(filter rsl_uci_enc,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/uci_enc_macros.tcl
endif

# A 32-PE group (6,672 pins on a die of 145 um), a frame controller
# (3,562 pins on 72 um) and the constructor with its node types (5,805 pins
# on 138 um) have more pins than every second track takes, so theirs also
# go on every track
ifneq ($(filter rsl_sc_pe_group rsl_sc_frame rsl_code_construct,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

export NUM_CORES ?= $(shell nproc)

# Routed nets, slack per corner and the port clock latency, in
# reports/.../6_final_checks.rpt
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/final_checks.tcl
