SYNTH_WORK := $(abspath $(BUILD))/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK)

# the report steps are called without their dependencies, so an RTL edit
# during the run cannot start a second synthesis
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) do-synth-report
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=1_4_summary
