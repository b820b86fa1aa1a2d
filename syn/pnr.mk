# layout of one unit (make pnr UNIT=bl_link), or of the eight in turn and the
# gate-level checks, because detailed routing of the whole design does not fit
# in memory
PNR_UNITS := bl_link bl_sched bl_flit_rx bl_tunnel bl_segbuf bl_ingress \
  bl_rxbuf bl_flit_tx
PNR_CORES ?= 3
PNR_WORK = $(abspath $(BUILD))/pnr/$(UNIT)
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr.config.mk WORK_HOME=$(PNR_WORK) \
  BL_UNIT=$(UNIT) NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
ifeq ($(UNIT),bl_d2d)
	@failed=""; for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$u || failed="$$failed $$u"; \
	done; \
	$(MAKE) --no-print-directory gate || failed="$$failed gate"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
else
	@case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; \
	  *) echo "pnr: UNIT must be one of $(PNR_UNITS)"; exit 1 ;; esac
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=7_pnr_summary
endif

# gate-level checks of the make synth netlist, never synthesized here
GATE_NETLIST ?= $(abspath $(BUILD))/synth/results/asap7/bl_d2d/base/1_2_yosys.v
GATE_TESTS ?= one_channel
GATE_RESET_TIMEOUT ?= 3600
GATE_RESET_ARGS ?=
GATE_BUILD := $(BUILD)/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_VLT_CELLS = $(foreach k,AO INVBUF OA SIMPLE,$(wildcard $(GATE_CELLS)/asap7sc7p5t_$(k)_RVT_*.v)) \
  dv/gate/bl_gate_seq_vlt.v
# cells stay modules and the model is compiled without optimization, to keep
# the build of two 86,000-cell netlists short
GATE_VLT_FLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  -Wno-PINNOTFOUND --timescale 1ns/10ps --x-assign unique --x-initial unique \
  -fno-inline -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" -CFLAGS -O0 -j $(JOBS)

.PHONY: gate gate-top gate-reset
gate: gate-top gate-reset

gate-top:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist at $(GATE_NETLIST) (run make synth)"; exit 1; }
	@mkdir -p $(GATE_BUILD)/top
	@echo "verilator tb_top on $(GATE_NETLIST)"
	@$(VERILATOR) $(GATE_VLT_FLAGS) rtl/bl_pkg.sv -F dv/tb/files.f $(GATE_NETLIST) \
	  $(GATE_VLT_CELLS) dv/gate/bl_gate_macros.v --top-module tb_top \
	  --Mdir $(GATE_BUILD)/top/obj -o tb_top > $(GATE_BUILD)/top/build.log 2>&1 \
	  || (grep -m 20 '%Error' $(GATE_BUILD)/top/build.log; tail -5 $(GATE_BUILD)/top/build.log; \
	      echo "FAIL gate-top: build"; exit 1)
	scripts/run_top.sh $(GATE_BUILD)/top/obj/tb_top $(TOP_LIST) /dev/null $(GATE_BUILD)/top "$(GATE_TESTS)"

gate-reset:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist at $(GATE_NETLIST) (run make synth)"; exit 1; }
	@mkdir -p $(GATE_BUILD)/reset
	iverilog -g2012 -o $(GATE_BUILD)/reset/tb_gate_reset.vvp dv/gate/tb_gate_reset.sv \
	  $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  dv/gate/bl_gate_macros.v > $(GATE_BUILD)/reset/build.log 2>&1 \
	  || (grep -v 'sorry: ifnone' $(GATE_BUILD)/reset/build.log | head -20; echo "FAIL gate-reset: build"; exit 1)
	timeout $(GATE_RESET_TIMEOUT) vvp -n $(GATE_BUILD)/reset/tb_gate_reset.vvp $(GATE_RESET_ARGS) \
	  > $(GATE_BUILD)/reset/run.log 2>&1; status=$$?; tail -12 $(GATE_BUILD)/reset/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(GATE_BUILD)/reset/run.log; then \
	    echo "FAIL gate-reset (exit $$status, log $(GATE_BUILD)/reset/run.log)"; exit 1; fi; \
	  echo "PASS gate-reset"
