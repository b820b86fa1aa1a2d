# planted faults from dv/tests/cases/mutants.tsv, each on a copy of rtl/
# rows of the units with their own unit testbench run in CI; the full set,
# which needs a top-level build per row, runs with mutants-all
MUTANT_UNITS ?= bl_segbuf,bl_rxbuf,bl_ingress
MUTANT_ALL := bl_ingress,bl_segbuf,bl_sched,bl_flit_tx,bl_flit_rx,bl_rxbuf,bl_link,bl_tunnel
MUTANT_JOBS ?= 2

.PHONY: mutants mutants-all
mutants:
	python3 scripts/mutants.py run --build $(abspath $(BUILD)) --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

mutants-all:
	python3 scripts/mutants.py run --build $(abspath $(BUILD)) --units $(MUTANT_ALL) --jobs $(MUTANT_JOBS)
