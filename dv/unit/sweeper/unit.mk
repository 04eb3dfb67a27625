# ============================================================================
# unit.mk : sweeper unit test
# ============================================================================

UNIT_TESTS += test-sweeper

SWEEPER_BUILD     := $(BUILD)/sweeper
SWEEPER_FILES     := dv/unit/sweeper/files.f
SWEEPER_VERILATOR := $(SWEEPER_BUILD)/verilator

# $(call sweeper_check,LOG): the run printed its PASS line
sweeper_check = grep -q "^PASS: test-sweeper$$" $(1)

test-sweeper:
	@mkdir -p $(SWEEPER_BUILD)
	set -o pipefail; for seed in 1 2; do \
	  $(call sim_run,$(SWEEPER_FILES),tb_sweeper,$$seed,) > $(SWEEPER_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "sweeper full size, seed $$seed"; tail -n 2 $(SWEEPER_BUILD)/sim_$$seed.log; \
	  $(call sweeper_check,$(SWEEPER_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run,$(SWEEPER_FILES),tb_sweeper,3,-D VFW_LAYOUT) \
	  > $(SWEEPER_BUILD)/sim_layout_3.log 2>&1
	@echo "sweeper layout size, seed 3"
	$(call sweeper_check,$(SWEEPER_BUILD)/sim_layout_3.log)
	set -o pipefail; $(call sim_run_random,$(SWEEPER_FILES),tb_sweeper,7,vfw_sweeper,) \
	  > $(SWEEPER_BUILD)/sim_random_7.log 2>&1
	@echo "sweeper from a random start state, seed 7"
	$(call sweeper_check,$(SWEEPER_BUILD)/sim_random_7.log)
	@rm -rf $(SWEEPER_VERILATOR)
	@mkdir -p $(SWEEPER_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique -j 2 --Mdir $(SWEEPER_VERILATOR) -f $(SWEEPER_FILES) \
	  --top-module tb_sweeper -o tb_sweeper +define+VFW_LAYOUT > $(SWEEPER_VERILATOR)/build.log 2>&1
	set -o pipefail; for seed in 1; do \
	  $(SWEEPER_VERILATOR)/tb_sweeper +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(SWEEPER_VERILATOR)/run_$$seed.log 2>&1 || exit 1; \
	  echo "sweeper under Verilator, seed $$seed"; \
	  $(call sweeper_check,$(SWEEPER_VERILATOR)/run_$$seed.log) || exit 1; \
	done

# The sweeper's flush assertion must fire on a copy of the testbench with the
# deliberate bug of flush_fault.patch. The run stops at its first error, which
# must be that assertion.
SWEEPER_FAULT := $(SWEEPER_BUILD)/flush_fault

.PHONY: test-sweeper-flush-fault
test-sweeper-flush-fault: SIM_STOP_ON_ERROR = 1
test-sweeper-flush-fault:
	@rm -rf $(SWEEPER_FAULT)
	@mkdir -p $(SWEEPER_FAULT)/dv/unit/sweeper
	cp -r rtl $(SWEEPER_FAULT)/
	cp $(SWEEPER_FILES) $(SWEEPER_FAULT)/dv/unit/sweeper/
	patch -s -o $(SWEEPER_FAULT)/dv/unit/sweeper/tb_sweeper.sv dv/unit/sweeper/tb_sweeper.sv \
	  < dv/unit/sweeper/flush_fault.patch
	-cd $(SWEEPER_FAULT) && $(call sim_run,$(SWEEPER_FILES),tb_sweeper,3,-D VFW_LAYOUT) \
	  > run.log 2>&1
	grep -A1 "^ERROR" $(SWEEPER_FAULT)/run.log | head -n 2
	grep -A1 "^ERROR" $(SWEEPER_FAULT)/run.log | head -n 2 | grep -q "a_flush_event_alone"
