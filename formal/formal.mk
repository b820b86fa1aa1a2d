# one formal/<name>.sby per proof, run from formal/ because sby resolves
# the [files] paths against its working directory, and a proof with tasks
# gets one folder per task under --prefix
FORMAL_PROOFS := rd_alloc gbn sched_credit
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))
FORMAL_OUT = $(abspath $(BUILD))/formal

.PHONY: $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	cd formal && sby -f --prefix $(FORMAL_OUT)/$* $*.sby
