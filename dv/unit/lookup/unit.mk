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
