# Blansko-D2D build and test targets

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F := rtl/bl_d2d.f
VLT := rtl/lint.vlt

# shipped builds: full, each option removed alone, all three removed
BUILDS := full no_tunnel no_time no_lp minimal
GEN_full :=
GEN_no_tunnel := -GTUNNEL_EN=0
GEN_no_time := -GTIME_EN=0
GEN_no_lp := -GLP_EN=0
GEN_minimal := -GTUNNEL_EN=0 -GTIME_EN=0 -GLP_EN=0

VFLAGS := --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -O2 -CFLAGS "-O1" --error-limit 20

UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint elab test unit top model formal synth mutants cells clean

all: lint test elab

# everything CI runs, in order
ci: lint elab formal coverage mutants

# one Verilator and one slang run per build with that build's options, each
# failing on any warning (slang takes the options as -G NAME=VALUE)
define lint_build
	@echo "lint verilator $(strip $(1) $(GEN_$(1)))"
	$(VERILATOR) --lint-only -Wall $(VLT) -F $(RTL_F) --top-module bl_d2d $(GEN_$(1))
	@echo "lint slang $(strip $(1) $(GEN_$(1)))"
	slang -q -Werror --top bl_d2d -F $(RTL_F) $(subst -G,-G ,$(GEN_$(1)))

endef

# no combinational path from an input port to an output port in any build (AMBA AXI, Clock), each
# build traced even when an earlier one fails
lint:
	$(foreach b,$(BUILDS),$(call lint_build,$(b)))
	@status=0; $(foreach b,$(BUILDS),scripts/comb_paths.sh $(b) $(BUILD)/comb $(subst -G,-G ,$(GEN_$(b))) || status=1;) \
	  exit $$status

elab:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(BUILD)/elab

# cell count of one unit, for example make cells UNIT=bl_ingress (MAP=asap7 maps
# it on the ASAP7 libraries)
UNIT ?= bl_d2d
cells:
	scripts/unit_cells.sh $(UNIT) $(BUILD)/cells

# unit testbenches: dv/unit/<name>/tb_<name>.sv with dv/unit/<name>/files.f
unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) --binary $(VFLAGS) -Wno-lint -Wno-style -j $(JOBS) \
	  -F $(RTL_F) -F dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit/$*/obj -o tb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)
	scripts/run_unit.sh $(BUILD)/unit/$*/obj/tb_$* dv/unit/$*/seeds $(BUILD)/unit/$*

test: unit top top-minimal

# top-level tests, formal proofs, models, synthesis and mutants
include dv/tb/top.mk
include formal/formal.mk
include model/model.mk
include syn/synth.mk
include syn/pnr.mk
include scripts/mutants.mk
include scripts/coverage.mk

clean:
	rm -rf $(BUILD)
