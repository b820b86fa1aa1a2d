# planted faults from dv/tests/cases/mutants.tsv, each on a copy of rtl/
MUTANT_UNITS ?= bl_ingress,bl_segbuf,bl_sched,bl_flit_tx,bl_flit_rx,bl_rxbuf,bl_link,bl_tunnel
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --build $(abspath $(BUILD)) --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)
