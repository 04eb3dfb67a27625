# ============================================================================
# unit.mk : lookup path unit test
# ============================================================================

UNIT_TESTS += test-lookup

LOOKUP_BUILD := $(BUILD)/lookup
LOOKUP_FILES := dv/unit/lookup/files.f
LOOKUP_SEEDS := 1 2 3
LOOKUP_LAYOUT_SEEDS := 4
LOOKUP_LAYOUT_ALL_SEEDS := 1 2 3 4

# $(call lookup_check,LOG): the run passed if its log holds the PASS line and
# no failed check
lookup_check = grep -q "^PASS: lookup" $(1) && grep -q "^[0-9]* passed, 0 failed" $(1)

test-lookup:
	@mkdir -p $(LOOKUP_BUILD)
	set -o pipefail; for seed in $(LOOKUP_SEEDS); do \
	  $(call sim_run,$(LOOKUP_FILES),tb_lookup,$$seed,+SEED=$$seed) 2>&1 \
	    | tee $(LOOKUP_BUILD)/sim_$$seed.log || exit 1; \
	  $(call lookup_check,$(LOOKUP_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(LOOKUP_FILES),tb_lookup,7,vfw_lookup,+SEED=7) 2>&1 \
	  | tee $(LOOKUP_BUILD)/sim_random_7.log
	$(call lookup_check,$(LOOKUP_BUILD)/sim_random_7.log)
	$(call lookup_layout_runs,$(LOOKUP_LAYOUT_SEEDS))

# $(call lookup_layout_runs,SEEDS): runs at the layout size
lookup_layout_runs = set -o pipefail; for seed in $(1); do \
	  $(call sim_run,$(LOOKUP_FILES),tb_lookup,$$seed,-D VFW_LAYOUT +SEED=$$seed) \
	    > $(LOOKUP_BUILD)/sim_layout_$$seed.log 2>&1 || exit 1; \
	  echo "lookup layout size, seed $$seed"; \
	  grep -E "refused as|^[0-9]* passed" $(LOOKUP_BUILD)/sim_layout_$$seed.log; \
	  $(call lookup_check,$(LOOKUP_BUILD)/sim_layout_$$seed.log) || exit 1; \
	done

# Every layout-size seed that is known to pass, outside make test
test-lookup-layout:
	@mkdir -p $(LOOKUP_BUILD)
	$(call lookup_layout_runs,$(LOOKUP_LAYOUT_ALL_SEEDS))

# The same testbench under Verilator, with line coverage of the lookup core
LOOKUP_VERILATOR := $(LOOKUP_BUILD)/verilator

test-lookup-verilator:
	@rm -rf $(LOOKUP_VERILATOR)
	@mkdir -p $(LOOKUP_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --coverage-line -j $(JOBS) --Mdir $(LOOKUP_VERILATOR) \
	  -f $(LOOKUP_FILES) --top-module tb_lookup -o tb_lookup > $(LOOKUP_VERILATOR)/build.log 2>&1
	set -e; for seed in 1 2; do \
	  $(LOOKUP_VERILATOR)/tb_lookup +SEED=$$seed \
	    +verilator+coverage+file+$(LOOKUP_VERILATOR)/cov_$$seed.dat \
	    > $(LOOKUP_VERILATOR)/sim_$$seed.log 2>&1; \
	  $(call lookup_check,$(LOOKUP_VERILATOR)/sim_$$seed.log); \
	  echo "test-lookup seed $$seed under Verilator: passed"; \
	done

.PHONY: test-lookup-verilator test-lookup-layout

# ============================================================================
# Deliberate test bugs
# ============================================================================

# Each bug is applied to a copy of the RTL under the build folder and never
# to the design. The copy runs seed 1, which stops at its first error, and
# the target passes only if that error is the assertion named. These are
# deliberate test bugs.
#
#   Bug                     Change in the copy                       Caught by
#   lock_skips_free_cycle   A lock taken in a cycle without a        a_lock_first_free
#                           descriptor waits a cycle in its register
#   fetch_skips_free_cycle  The bucket read stage asks for no key    a_fetch_first_free
#                           in the cycle after a fetch
LOOKUP_FAULT_BUILD := $(LOOKUP_BUILD)/faults
LOOKUP_FAULTS      := lock_skips_free_cycle fetch_skips_free_cycle

lookup_fault_file_lock_skips_free_cycle   := rtl/vfw_lookup.sv
lookup_fault_lines_lock_skips_free_cycle  := 2
lookup_fault_assert_lock_skips_free_cycle := a_lock_first_free
lookup_fault_edit_lock_skips_free_cycle   := \
  -e 's/lock_enter       = (lock_pending_q || lock_accept) \&\& !in_valid;/lock_enter       = lock_pending_q \&\& !in_valid;/' \
  -e 's/lock_pending_q <= (lock_pending_q || lock_accept) \&\& in_valid;/lock_pending_q <= (lock_pending_q || lock_accept) \&\& !lock_enter;/'

lookup_fault_file_fetch_skips_free_cycle   := rtl/vfw_lookup_read.sv
lookup_fault_lines_fetch_skips_free_cycle  := 1
lookup_fault_assert_fetch_skips_free_cycle := a_fetch_first_free
lookup_fault_edit_fetch_skips_free_cycle   := \
  -e 's/key_read       = fetch_want;/key_read       = fetch_want \&\& !(fetched_head_q || fetched_next_q);/'

test-lookup-wait-faults: $(addprefix lookup-fault-,$(LOOKUP_FAULTS))

# The copy keeps its compiled images in a folder of its own
lookup-fault-%: SIM_STOP_ON_ERROR = 1
lookup-fault-%: SIM_CACHE = sim-cache
lookup-fault-%:
	@rm -rf $(LOOKUP_FAULT_BUILD)/$*
	@mkdir -p $(LOOKUP_FAULT_BUILD)/$*
	cp -r rtl dv $(LOOKUP_FAULT_BUILD)/$*/
	sed $(lookup_fault_edit_$*) $(lookup_fault_file_$*) > $(LOOKUP_FAULT_BUILD)/$*/$(lookup_fault_file_$*)
	test "$$(diff $(lookup_fault_file_$*) $(LOOKUP_FAULT_BUILD)/$*/$(lookup_fault_file_$*) \
	  | grep -c '^>')" -eq $(lookup_fault_lines_$*)
	-cd $(LOOKUP_FAULT_BUILD)/$* && $(call sim_run,$(LOOKUP_FILES),tb_lookup,1,+SEED=1) > run.log 2>&1
	grep -A1 "^ERROR" $(LOOKUP_FAULT_BUILD)/$*/run.log | head -n 2
	grep -A1 "^ERROR" $(LOOKUP_FAULT_BUILD)/$*/run.log | head -n 2 | grep -q "$(lookup_fault_assert_$*)"

.PHONY: test-lookup-wait-faults
