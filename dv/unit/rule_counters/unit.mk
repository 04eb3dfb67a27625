# ============================================================================
# unit.mk : rule counters unit test
# ============================================================================

UNIT_TESTS += test-rule_counters

RULE_COUNTERS_BUILD     := $(BUILD)/rule_counters
RULE_COUNTERS_FILES     := dv/unit/rule_counters/files.f
RULE_COUNTERS_VERILATOR := $(RULE_COUNTERS_BUILD)/verilator

# Seed 1 also runs the carry phase, about 480,000 cycles of long frames on
# one rule and on the retired counter, to carry into the high words.
RULE_COUNTERS_SEEDS        := 2 3
RULE_COUNTERS_LAYOUT_SEEDS := 4 5
RULE_COUNTERS_SHORT        := +carry_cycles=0

# $(call rule_counters_check,LOG): the run printed its PASS line
rule_counters_check = grep -q "^PASS: test-rule_counters$$" $(1)

test-rule_counters:
	@mkdir -p $(RULE_COUNTERS_BUILD)
	set -o pipefail; $(call sim_run,$(RULE_COUNTERS_FILES),tb_rule_counters,1,) \
	  > $(RULE_COUNTERS_BUILD)/sim_1.log 2>&1
	@echo "rule_counters full size with carries, seed 1"; tail -n 3 $(RULE_COUNTERS_BUILD)/sim_1.log
	$(call rule_counters_check,$(RULE_COUNTERS_BUILD)/sim_1.log)
	set -o pipefail; for seed in $(RULE_COUNTERS_SEEDS); do \
	  $(call sim_run,$(RULE_COUNTERS_FILES),tb_rule_counters,$$seed,$(RULE_COUNTERS_SHORT)) \
	    > $(RULE_COUNTERS_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "rule_counters full size, seed $$seed"; tail -n 3 $(RULE_COUNTERS_BUILD)/sim_$$seed.log; \
	  $(call rule_counters_check,$(RULE_COUNTERS_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; for seed in $(RULE_COUNTERS_LAYOUT_SEEDS); do \
	  $(call sim_run,$(RULE_COUNTERS_FILES),tb_rule_counters,$$seed,-D VFW_LAYOUT $(RULE_COUNTERS_SHORT)) \
	    > $(RULE_COUNTERS_BUILD)/sim_layout_$$seed.log 2>&1 || exit 1; \
	  echo "rule_counters layout size, seed $$seed"; tail -n 3 $(RULE_COUNTERS_BUILD)/sim_layout_$$seed.log; \
	  $(call rule_counters_check,$(RULE_COUNTERS_BUILD)/sim_layout_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(RULE_COUNTERS_FILES),tb_rule_counters,7,vfw_rule_counters,$(RULE_COUNTERS_SHORT)) \
	  > $(RULE_COUNTERS_BUILD)/sim_random_7.log 2>&1
	@echo "rule_counters from a random start state, seed 7"
	$(call rule_counters_check,$(RULE_COUNTERS_BUILD)/sim_random_7.log)
	@rm -rf $(RULE_COUNTERS_VERILATOR)
	@mkdir -p $(RULE_COUNTERS_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique -j 2 --Mdir $(RULE_COUNTERS_VERILATOR) -f $(RULE_COUNTERS_FILES) \
	  --top-module tb_rule_counters -o tb_rule_counters > $(RULE_COUNTERS_VERILATOR)/build.log 2>&1
	set -o pipefail; for seed in 1 2; do \
	  $(RULE_COUNTERS_VERILATOR)/tb_rule_counters +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(RULE_COUNTERS_SHORT) > $(RULE_COUNTERS_VERILATOR)/run_$$seed.log 2>&1 || exit 1; \
	  echo "rule_counters under Verilator, seed $$seed"; \
	  $(call rule_counters_check,$(RULE_COUNTERS_VERILATOR)/run_$$seed.log) || exit 1; \
	done

# Both ports release bursts of 64 frames, one per cycle, on distinct rules of
# one bank, as often as the line rate lets their windows refill, with reads
# and clears. The update queues take what the bank slots cannot. Two
# releases in every cycle without end are beyond any engine traffic, because
# a frame takes at least two beats, so the bursts keep to the line rate.
UNIT_TESTS += test-rule_counters-overload

test-rule_counters-overload:
	@mkdir -p $(RULE_COUNTERS_BUILD)
	set -o pipefail; for seed in 1 2; do \
	  $(call sim_run,$(RULE_COUNTERS_FILES),tb_rule_counters,$$seed,+overload +main_cycles=20000 $(RULE_COUNTERS_SHORT)) \
	    > $(RULE_COUNTERS_BUILD)/sim_overload_$$seed.log 2>&1 || exit 1; \
	  echo "rule_counters bursts on one bank, seed $$seed"; tail -n 3 $(RULE_COUNTERS_BUILD)/sim_overload_$$seed.log; \
	  $(call rule_counters_check,$(RULE_COUNTERS_BUILD)/sim_overload_$$seed.log) || exit 1; \
	done
