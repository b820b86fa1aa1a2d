# line and branch coverage of rtl/ over the top-level list, the main-path tests
# of the build without options and the unit testbenches, each run once on a
# build with coverage points
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_MINIMAL_GEN := -GTUNNEL_EN=0 -GTIME_EN=0 -GLP_EN=0
# tunnel_one_sided also drives the subordinate port of a die built without the tunnel
COV_MINIMAL_TESTS := $(MINIMAL_TESTS) tunnel_one_sided

.PHONY: coverage coverage-build

coverage: coverage-build
	MINIMAL_TESTS="$(COV_MINIMAL_TESTS)" scripts/coverage.sh $(COV_BUILD) $(TOP_LIST) $(TOP_KNOWN) $(UNIT_TESTS)

coverage-build:
	@set -e; for build in top minimal; do \
	  mkdir -p $(COV_BUILD)/$$build; \
	  gen=; [ $$build = minimal ] && gen="$(COV_MINIMAL_GEN)"; \
	  echo "verilator tb_top with coverage $$gen"; \
	  $(VERILATOR) $(TOP_FLAGS) $(COV_FLAGS) $$gen -F $(RTL_F) -F dv/tb/files.f --top-module tb_top \
	    --Mdir $(COV_BUILD)/$$build/obj -o tb_top > $(COV_BUILD)/$$build/build.log 2>&1 \
	    || (grep -m 20 '%Error' $(COV_BUILD)/$$build/build.log; tail -5 $(COV_BUILD)/$$build/build.log; exit 1); \
	done
	@set -e; for unit in $(UNIT_TESTS); do \
	  dir=$(COV_BUILD)/unit/$$unit; mkdir -p $$dir; \
	  echo "verilator tb_$$unit with coverage"; \
	  $(VERILATOR) --binary $(VFLAGS) -Wno-lint -Wno-style -j $(JOBS) $(COV_FLAGS) \
	    -F $(RTL_F) -F dv/unit/$$unit/files.f --top-module tb_$$unit \
	    --Mdir $$dir/obj -o tb_$$unit > $$dir/build.log 2>&1 \
	    || (tail -40 $$dir/build.log; exit 1); \
	done
