# line and branch coverage of rtl/ over the top-level list and the unit
# testbenches, each run once on a build with coverage points
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user

.PHONY: coverage coverage-build

coverage: coverage-build
	scripts/coverage.sh $(COV_BUILD) $(TOP_LIST) $(TOP_KNOWN) $(UNIT_TESTS)

coverage-build:
	@mkdir -p $(COV_BUILD)/top
	@echo "verilator tb_top with coverage"
	@$(VERILATOR) $(TOP_FLAGS) $(COV_FLAGS) -F $(RTL_F) -F dv/tb/files.f --top-module tb_top \
	  --Mdir $(COV_BUILD)/top/obj -o tb_top > $(COV_BUILD)/top/build.log 2>&1 \
	  || (grep -m 20 '%Error' $(COV_BUILD)/top/build.log; tail -5 $(COV_BUILD)/top/build.log; exit 1)
	@set -e; for unit in $(UNIT_TESTS); do \
	  dir=$(COV_BUILD)/unit/$$unit; mkdir -p $$dir; \
	  echo "verilator tb_$$unit with coverage"; \
	  $(VERILATOR) --binary $(VFLAGS) -Wno-lint -Wno-style -j $(JOBS) $(COV_FLAGS) \
	    -F $(RTL_F) -F dv/unit/$$unit/files.f --top-module tb_$$unit \
	    --Mdir $$dir/obj -o tb_$$unit > $$dir/build.log 2>&1 \
	    || (tail -40 $$dir/build.log; exit 1); \
	done
