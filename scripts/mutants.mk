# planted faults from dv/tests/cases/mutants.tsv, each on a copy of rtl/
MUTANT_JOBS ?= $(shell nproc)
MUTANT_UNITS ?=
MUTANT_ROWS ?=
MUTANT_TESTS ?=
MUTANT_DIR ?= $(BUILD)/mutants/model
# mutant builds are compiled at -O0, which halves the build and slows the run about fivefold
MUTANT_CFLAGS ?= -O0
# an elaboration check that fires is a build error, never a kill
MUTANT_WERROR := -Werror-USERERROR -Werror-USERFATAL

.PHONY: mutants mutants-hunt mutants-replace mutants-eqy mutant-top

mutants:
	python3 scripts/mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  --units "$(MUTANT_UNITS)" --rows "$(MUTANT_ROWS)"

# every top-level test against the rows of MUTANT_ROWS
mutants-hunt:
	python3 scripts/mutants.py hunt --build $(BUILD) --jobs $(MUTANT_JOBS) --rows "$(MUTANT_ROWS)" \
	  --tests "$(MUTANT_TESTS)"

mutants-replace:
	python3 scripts/mutants.py replace --build $(BUILD) --jobs $(MUTANT_JOBS)

# one testbench on a mutated copy, called by the script with RTL_F in the copy
mutant-top:
	@mkdir -p $(MUTANT_DIR)
	$(VERILATOR) $(TOP_FLAGS) $(MUTANT_WERROR) -CFLAGS $(MUTANT_CFLAGS) -F $(RTL_F) -F dv/tb/files.f --top-module tb_top \
	  --Mdir $(MUTANT_DIR)/obj -o tb_top

mutant-unit-%:
	@mkdir -p $(MUTANT_DIR)
	$(VERILATOR) --binary $(VFLAGS) $(MUTANT_WERROR) -CFLAGS $(MUTANT_CFLAGS) -Wno-lint -Wno-style -j $(JOBS) \
	  -F $(RTL_F) -F dv/unit/$*/files.f --top-module tb_$* --Mdir $(MUTANT_DIR)/obj -o tb_$*

# the unit of each row of MUTANT_ROWS against its mutated copy
mutants-eqy:
	python3 scripts/mutants.py eqy --build $(BUILD) --rows "$(MUTANT_ROWS)"
