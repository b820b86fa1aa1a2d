# one formal/<name>.sby per proof, run from formal/ because sby resolves
# the [files] paths against its working directory, and a proof with tasks
# gets one folder per task under --prefix
FORMAL_PROOFS := rd_alloc gbn sched_credit
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))
FORMAL_OUT = $(abspath $(BUILD))/formal

.PHONY: $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS) formal-sim

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	cd formal && sby -f --prefix $(FORMAL_OUT)/$* $*.sby

# the proof properties as concurrent SVA, driven by random legal stimulus in
# Verilator; a firing assumption fails the run as an assertion does
FORMAL_SIMS := sched_credit rd_alloc gbn
FORMAL_SIM_TARGETS := $(addprefix formal-sim-,$(FORMAL_SIMS))
FORMAL_SIM_OUT = $(abspath $(BUILD))/formal/sim
FORMAL_SIM_SEEDS := 1 2 3 4
SIM_FILES_sched_credit := rtl/bl_pkg.sv rtl/bl_clock_gate.sv rtl/bl_sched_pool.sv \
  rtl/bl_sched_stage.sv formal/bl_sched_credit_props.sv formal/tb_sched_credit.sv
SIM_FILES_rd_alloc := rtl/bl_pkg.sv rtl/bl_segbuf_rd_alloc.sv formal/bl_rd_alloc_props.sv \
  formal/tb_rd_alloc.sv
SIM_FILES_gbn := rtl/bl_pkg.sv rtl/bl_ram_1rw.sv rtl/bl_flit_tx_replay.sv formal/bl_gbn_props.sv \
  formal/tb_gbn.sv

.PHONY: formal-sim $(FORMAL_SIM_TARGETS)

formal-sim: $(FORMAL_SIM_TARGETS)

$(FORMAL_SIM_TARGETS): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_OUT)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  $(SIM_FILES_$*) --top-module tb_$* --Mdir $(FORMAL_SIM_OUT)/$* -o tb_$* \
	  > $(FORMAL_SIM_OUT)/$*_build.log 2>&1 || (tail -20 $(FORMAL_SIM_OUT)/$*_build.log; exit 1)
	@set -e; for s in $(FORMAL_SIM_SEEDS); do \
	  log=$(FORMAL_SIM_OUT)/$*_$$s.log; \
	  $(FORMAL_SIM_OUT)/$*/tb_$* +seed=$$s > $$log 2>&1 || true; \
	  if grep -q "^TEST PASSED" $$log; then echo "PASS $* seed $$s"; \
	  else echo "FAIL $* seed $$s (log $$log)"; tail -5 $$log; exit 1; fi; \
	done
