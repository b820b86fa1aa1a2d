BL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = bl_d2d
export DESIGN_NICKNAME = bl_d2d

export VERILOG_FILES = $(addprefix $(BL_ROOT)/rtl/,$(filter %.sv %.v,$(shell cat $(BL_ROOT)/rtl/bl_d2d.f)))
export VERILOG_DEFINES = -DSYNTHESIS -DBL_ASAP7_MACROS -DBL_ASAP7_CELLS
export SDC_FILE = $(BL_ROOT)/syn/constraints.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# keep the eight units as netlist modules for per-unit cell counts
# yosys-slang names each elaborated module after its instance path
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES = \
  bl_ingress$$bl_d2d.u_ingress \
  bl_segbuf$$bl_d2d.u_segbuf \
  bl_sched$$bl_d2d.u_sched \
  bl_flit_tx$$bl_d2d.u_flit_tx \
  bl_flit_rx$$bl_d2d.u_flit_rx \
  bl_rxbuf$$bl_d2d.u_rxbuf \
  bl_link$$bl_d2d.u_link \
  bl_tunnel$$bl_d2d.u_tunnel

# sram macros
export ADDITIONAL_LEFS = \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the platform puts every ICG cell on the don't-use list, and bl_clock_gate
# instantiates ICGx1 directly, so only the larger sizes stay excluded
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* \
  ICGx2* ICGx3* ICGx4* ICGx5* ICGx6* ICGx8*

# adders are mapped by abc with the rest of the logic, not onto the library's
# full-adder cells
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
