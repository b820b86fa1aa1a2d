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
FORMAL_SIM_OUT = $(abspath $(BUILD))/formal/sim
FORMAL_SIM_SEEDS := 1 2 3 4
SCHED_CREDIT_SIM_FILES := rtl/bl_pkg.sv rtl/bl_clock_gate.sv rtl/bl_sched_pool.sv \
  rtl/bl_sched_stage.sv formal/bl_sched_credit_props.sv formal/tb_sched_credit.sv

.PHONY: formal-sim

formal-sim:
	@mkdir -p $(FORMAL_SIM_OUT)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  $(SCHED_CREDIT_SIM_FILES) --top-module tb_sched_credit --Mdir $(FORMAL_SIM_OUT)/sched_credit \
	  -o tb_sched_credit > $(FORMAL_SIM_OUT)/sched_credit_build.log 2>&1 \
	  || (tail -20 $(FORMAL_SIM_OUT)/sched_credit_build.log; exit 1)
	@set -e; for s in $(FORMAL_SIM_SEEDS); do \
	  log=$(FORMAL_SIM_OUT)/sched_credit_$$s.log; \
	  $(FORMAL_SIM_OUT)/sched_credit/tb_sched_credit +seed=$$s > $$log 2>&1 || true; \
	  if grep -q "^TEST PASSED" $$log; then echo "PASS sched_credit seed $$s"; \
	  else echo "FAIL sched_credit seed $$s (log $$log)"; tail -5 $$log; exit 1; fi; \
	done

