export DESIGN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM    = asap7
export DESIGN_NAME ?= nyk_fec
export SDC_FILE    = $(DESIGN_DIR)/nyk_fec.sdc

# REGISTER-FILE MACROS
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The register files have one Liberty corner, which is used at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# The frame buffer's 48 register files and 2,717 port bits crowd the wires
# at 45%. The whole top holds them and the decoder's 46 register files, and
# takes the same utilization.
ifneq ($(filter $(DESIGN_NAME),nyk_buf nyk_fec),)
export CORE_UTILIZATION = 30
endif

# TIMING REPAIR
# Hold is repaired with 10 ps in hand, because the routed wires take a few
# picoseconds off the estimate that the repair works from.
export HOLD_SLACK_MARGIN = 10

# In the whole top, laid out only as a check of the assembly, detailed routing
# took up to 14 ps off hold paths that the repair had left 10 ps in hand.
ifeq ($(DESIGN_NAME),nyk_fec)
export HOLD_SLACK_MARGIN = 20
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/layout_report.tcl
