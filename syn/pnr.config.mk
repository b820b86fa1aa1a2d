# layout of one unit as its own top, for make pnr UNIT=<unit>. The synthesis
# settings of syn/config.mk (front end, SRAM macros, corners, cell lists) are
# taken as they are; only the top and the hierarchy change, and every unit uses
# this one file and the project SDC.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

ifeq ($(BL_UNIT),)
$(error pnr.config.mk: BL_UNIT is not set)
endif

export DESIGN_NAME = $(BL_UNIT)
export DESIGN_NICKNAME = $(BL_UNIT)

# one unit is flattened whole
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES =
