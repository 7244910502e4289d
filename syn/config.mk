export PLATFORM    = asap7
export DESIGN_NAME = abr_top

# SOURCES
# Paths in the file list are relative to the repository root, which is found
# from this file so that the flow can run from any build folder.
ABR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES   = $(addprefix $(ABR_ROOT)/,$(filter %.sv %.v,$(shell cat $(ABR_ROOT)/rtl/abr.f)))
export VERILOG_DEFINES = -D ABR_SYNTH
export VERILOG_INCLUDE_DIRS = $(ABR_ROOT)/rtl
export SDC_FILE        = $(ABR_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_HIERARCHICAL    = 1
export ABC_CLOCK_PERIOD_IN_PS = 2500

# No full-adder cell mapping
export ADDER_MAP_FILE :=

# MACROS
# Exactly the fakeram7 shapes that abr_ram instantiates, read from its
# instance lines so that a change of tiling needs no edit here.
ABR_MACROS := $(sort $(shell sed -n 's/^ *\(fakeram7_[0-9]*x[0-9]*\) .*/\1/p' $(ABR_ROOT)/rtl/abr_ram.sv))
ifeq ($(ABR_MACROS),)
  $(error no fakeram7 instance found in rtl/abr_ram.sv)
endif

export ADDITIONAL_LEFS = $(foreach macro,$(ABR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
