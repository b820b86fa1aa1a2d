# every unit is laid out as its own top with the settings of syn/config.mk
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

ifeq ($(BL_UNIT),)
$(error pnr.config.mk: BL_UNIT is not set)
endif

export DESIGN_NAME = $(BL_UNIT)
export DESIGN_NICKNAME = $(BL_UNIT)

# one unit is flattened whole
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES =
