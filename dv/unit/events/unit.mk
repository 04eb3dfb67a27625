# ============================================================================
# unit.mk : events unit test
# ============================================================================

UNIT_TESTS += test-events

EVENTS_BUILD        := $(BUILD)/events
EVENTS_FILES        := dv/unit/events/files.f
EVENTS_VERILATOR    := $(EVENTS_BUILD)/verilator
EVENTS_SEEDS        := 1 2 3
EVENTS_LAYOUT_SEEDS := 4

# $(call events_check,LOG): the run printed its PASS line
events_check = grep -q "^PASS: test-events$$" $(1)

test-events:
	@mkdir -p $(EVENTS_BUILD)
	set -o pipefail; for seed in $(EVENTS_SEEDS); do \
	  $(call sim_run,$(EVENTS_FILES),tb_events,$$seed,) > $(EVENTS_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "events full size, seed $$seed"; tail -n 3 $(EVENTS_BUILD)/sim_$$seed.log; \
	  $(call events_check,$(EVENTS_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; for seed in $(EVENTS_LAYOUT_SEEDS); do \
	  $(call sim_run,$(EVENTS_FILES),tb_events,$$seed,-D VFW_LAYOUT) \
	    > $(EVENTS_BUILD)/sim_layout_$$seed.log 2>&1 || exit 1; \
	  echo "events layout size, seed $$seed"; tail -n 3 $(EVENTS_BUILD)/sim_layout_$$seed.log; \
	  $(call events_check,$(EVENTS_BUILD)/sim_layout_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(EVENTS_FILES),tb_events,7,vfw_events,) \
	  > $(EVENTS_BUILD)/sim_random_7.log 2>&1
	@echo "events from a random start state, seed 7"
	$(call events_check,$(EVENTS_BUILD)/sim_random_7.log)
	@rm -rf $(EVENTS_VERILATOR)
	@mkdir -p $(EVENTS_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique -j 2 --Mdir $(EVENTS_VERILATOR) -f $(EVENTS_FILES) \
	  --top-module tb_events -o tb_events > $(EVENTS_VERILATOR)/build.log 2>&1
	set -o pipefail; for seed in 1 2; do \
	  $(EVENTS_VERILATOR)/tb_events +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(EVENTS_VERILATOR)/run_$$seed.log 2>&1 || exit 1; \
	  echo "events under Verilator, seed $$seed"; \
	  $(call events_check,$(EVENTS_VERILATOR)/run_$$seed.log) || exit 1; \
	done
