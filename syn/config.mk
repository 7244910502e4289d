export PLATFORM = asap7

# Paths in the file list are relative to the repository root, which is found
# from this file so that the flow can run from any build folder.
ABR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# UNITS
# The chip is synthesized whole (make synth). Layout takes it unit by unit
# (make pnr), and UNIT names the unit. make synth-unit sets UNIT to any module.
UNIT ?=
PNR_UNITS := tag_collar dbuf_collar trk_collar sched regs fuse lane romcam

unit_top.tag_collar    := abr_collar
unit_params.tag_collar := Shape ShapeTag
unit_top.dbuf_collar    := abr_collar
unit_params.dbuf_collar := Shape ShapeDbuf
unit_top.trk_collar    := abr_collar
unit_params.trk_collar := Shape ShapeTrk
unit_top.sched := abr_pnr_sched
unit_top.regs  := abr_pnr_regs
unit_top.fuse  := abr_pnr_fuse
unit_top.lane  := abr_lane
unit_top.romcam := abr_pnr_romcam

# The collars without the copy path, for make synth-unit only
unit_top.tag_collar_nocopy     := abr_collar
unit_params.tag_collar_nocopy  := Shape ShapeTag HasCopy 0
unit_top.dbuf_collar_nocopy    := abr_collar
unit_params.dbuf_collar_nocopy := Shape ShapeDbuf HasCopy 0
unit_top.trk_collar_nocopy     := abr_collar
unit_params.trk_collar_nocopy  := Shape ShapeTrk HasCopy 0

# A collar's fakeram7_2048x39 tiles are 166.6 um tall, so the collars get a
# fixed core that holds them side by side. The other units size their core
# from the cell area.
unit_core.tag_collar  := 110 190
unit_core.dbuf_collar := 145 190
unit_core.trk_collar  := 110 190

# The ROM unit holds two fakeram7_256x256 of 33.25 x 84 um. Each brings 523
# pins to its left edge, so it faces a channel of 20 um instead of 12.
unit_core.romcam    := 130 110
unit_channel.romcam := 20

# The fuse unit brings the responses of all 56 repair registers out, so its
# 1,444 pins need a larger core than its cells do.
unit_util.fuse := 20

PNR_UNIT := $(unit_top.$(UNIT))
export DESIGN_NAME = $(or $(PNR_UNIT),$(UNIT),abr_top)
ifneq ($(UNIT),)
  export DESIGN_NICKNAME = $(UNIT)
endif
# The chip takes its build options from TOP_PARAMS as name and value pairs,
# for example TOP_PARAMS="HasEccLog 0" for the build without the ECC log.
TOP_PARAMS ?=

# The chip is built with the signatures of the testbench's ROM images, as an
# integrator sets RomSignature from the mask images. Left at zero, every ROM
# test of the netlist would fail.
ROM_SIGNATURE := $(shell sed -n 's/^ *64.h\([0-9A-Fa-f]*\),* *\/\/ ROM \([0-9]\).*/\2 \1/p' \
  $(ABR_ROOT)/dv/tb/abr_rom_signature.svh | sort -rn | awk '{printf "%s", $$2}')
ifneq ($(words $(ROM_SIGNATURE)),1)
  $(error no ROM signature in dv/tb/abr_rom_signature.svh)
endif
CHIP_PARAMS := RomSignature 128'h$(ROM_SIGNATURE) $(TOP_PARAMS)
export VERILOG_TOP_PARAMS = $(unit_params.$(UNIT)) $(if $(UNIT),,$(CHIP_PARAMS))

# SOURCES
# The fakeram7 models and the CAM stub are read as black boxes, since the
# flow takes the macros from their Liberty files.
RTL_FILES := $(addprefix $(ABR_ROOT)/,$(filter %.sv %.v,$(shell cat $(ABR_ROOT)/rtl/abr.f)))

export VERILOG_FILES        = $(RTL_FILES) $(ABR_ROOT)/syn/fakeram7_models.v \
  $(wildcard $(ABR_ROOT)/syn/abr_cam_macro.v $(ABR_ROOT)/syn/$(DESIGN_NAME).sv)
export VERILOG_INCLUDE_DIRS = $(ABR_ROOT)/rtl
export VERILOG_DEFINES      = -D ABR_SYNTH
export SDC_FILE             = $(ABR_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export SYNTH_HIERARCHICAL     = 1
export ABC_CLOCK_PERIOD_IN_PS = 2500

# No full-adder cell mapping
export ADDER_MAP_FILE :=

# MACROS
# Exactly the fakeram7 shapes that abr_ram and the ROM wrapper instantiate,
# read from their instance lines so that a change of tiling needs no edit
# here.
macro_shapes = $(sort $(shell sed -n 's/^ *\(fakeram7_[0-9]*x[0-9]*\) .*/\1/p' $(1)))
SRAM_MACROS := $(call macro_shapes,$(ABR_ROOT)/rtl/abr_ram.sv)
ifeq ($(SRAM_MACROS),)
  $(error no fakeram7 instance found in rtl/abr_ram.sv)
endif
ifneq ($(filter %/abr_rom_ram.sv,$(RTL_FILES)),)
  ROM_MACROS := $(call macro_shapes,$(ABR_ROOT)/rtl/abr_rom_ram.sv)
  ifeq ($(ROM_MACROS),)
    $(error no fakeram7 instance found in rtl/abr_rom_ram.sv)
  endif
endif
ABR_MACROS := $(sort $(SRAM_MACROS) $(ROM_MACROS))

export ADDITIONAL_LEFS = $(foreach macro,$(ABR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*|abr_cam_macro

# CAM BLACK BOX
# ASAP7 has no CAM macro, so the CAM wrapper instantiates the black box
# abr_cam_macro. Its Liberty timing model and LEF abstract are written into
# the build folder by syn/gen_cam_macro.py each time the flow reads this
# file. A file that does not change keeps its time stamp.
ifneq ($(filter %/abr_cam_ram.sv,$(RTL_FILES)),)
  CAM_MACRO_DIR := $(abspath $(or $(WORK_HOME),.))/abr_cam_macro
  CAM_MACRO_GEN := $(shell python3 $(ABR_ROOT)/syn/gen_cam_macro.py \
    --stub $(ABR_ROOT)/syn/abr_cam_macro.v --package $(ABR_ROOT)/rtl/abr_romcam_pkg.sv \
    --out $(CAM_MACRO_DIR) 2>&1 || echo failed)
  ifneq ($(CAM_MACRO_GEN),)
    $(error syn/gen_cam_macro.py: $(CAM_MACRO_GEN))
  endif
  export ADDITIONAL_LEFS += $(CAM_MACRO_DIR)/abr_cam_macro.lef
  export ADDITIONAL_LIBS += $(CAM_MACRO_DIR)/abr_cam_macro.lib
endif

# CORNERS
# The macros have one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
ifneq ($(unit_core.$(UNIT)),)
  export DIE_AREA  = 0 0 $(unit_core.$(UNIT))
  export CORE_AREA = 2 2 $(shell echo $(unit_core.$(UNIT)) | awk '{print $$1 - 2, $$2 - 2}')
else
  export CORE_UTILIZATION = $(or $(unit_util.$(UNIT)),40)
endif
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(ABR_ROOT)/syn/macro_place.tcl
ifneq ($(unit_channel.$(UNIT)),)
  export ABR_MACRO_CHANNEL = $(unit_channel.$(UNIT))
endif

# TIMING REPAIR
# Hold is repaired with a small margin, in ps, so that the detailed route's
# parasitics do not turn a just-met hold path at the fast corner negative.
export HOLD_SLACK_MARGIN ?= 20
