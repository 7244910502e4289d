# One unit synthesized on its own with the settings of the full design
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE        = $(ABR_ROOT)/syn/unit.sdc
