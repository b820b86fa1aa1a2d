# top-level testbench: two instances linked through the PHY model
TOP_BUILD := $(BUILD)/top
TOP_LIST := dv/tests/top_tests.txt
TOP_KNOWN := dv/tests/known_issues.txt
TOP_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --unroll-count 4 -CFLAGS -O1 -j $(JOBS)
# build options of both instances, for example TOP_GEN="-GTUNNEL_EN=0"
TOP_GEN ?=
TESTS ?=

.PHONY: top

top:
	@mkdir -p $(TOP_BUILD)
	@echo "verilator tb_top $(TOP_GEN)"
	@$(VERILATOR) $(TOP_FLAGS) $(TOP_GEN) -F $(RTL_F) -F dv/tb/files.f --top-module tb_top \
	  --Mdir $(TOP_BUILD)/obj -o tb_top > $(TOP_BUILD)/build.log 2>&1 \
	  || (grep -m 20 '%Error' $(TOP_BUILD)/build.log; tail -5 $(TOP_BUILD)/build.log; exit 1)
	scripts/run_top.sh $(TOP_BUILD)/obj/tb_top $(TOP_LIST) $(TOP_KNOWN) $(TOP_BUILD) "$(TESTS)"

# the build with all three options removed, through the main-path tests
MINIMAL_TESTS := one_channel all_channels random_keep random_last_keep null_packets stalled_egress \
  rate_quad rate_five sparse_samples efficiency reset_a reset_b reset_first_cycle apb_registers \
  bit_errors crc_three_piece retrain debt_replay close_two_blocked shared_word hdr_offset_53 egress_stall_all \
  one_channel_rate

.PHONY: top-minimal
top-minimal:
	@$(MAKE) --no-print-directory top BUILD=$(BUILD)/minimal \
	  TOP_GEN="-GTUNNEL_EN=0 -GTIME_EN=0 -GLP_EN=0" TESTS="$(MINIMAL_TESTS)"
