# ============================================================================
# unit.mk : connection table unit test
# ============================================================================

UNIT_TESTS += test-conn_table

CONN_TABLE_BUILD        := $(BUILD)/conn_table
CONN_TABLE_FILES        := dv/unit/conn_table/files.f
CONN_TABLE_RTL          := rtl/vfw_conn_table.f
CONN_TABLE_SEEDS        := 1 2 3
CONN_TABLE_LAYOUT_SEEDS := 4 5

# $(call conn_table_check,LOG): the run printed its PASS line
conn_table_check = grep -E "^[0-9]+ passed, [0-9]+ failed" $(1); grep -q "^PASS: test-conn_table$$" $(1)

test-conn_table:
	@mkdir -p $(CONN_TABLE_BUILD)
	set -o pipefail; for seed in $(CONN_TABLE_SEEDS); do \
	  $(call sim_run,$(CONN_TABLE_FILES),tb_conn_table,$$seed,) > $(CONN_TABLE_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "conn_table full size, seed $$seed"; $(call conn_table_check,$(CONN_TABLE_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; for seed in $(CONN_TABLE_LAYOUT_SEEDS); do \
	  $(call sim_run,$(CONN_TABLE_FILES),tb_conn_table,$$seed,-D VFW_LAYOUT) > $(CONN_TABLE_BUILD)/sim_layout_$$seed.log 2>&1 || exit 1; \
	  echo "conn_table layout size, seed $$seed"; $(call conn_table_check,$(CONN_TABLE_BUILD)/sim_layout_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(CONN_TABLE_FILES),tb_conn_table,7,vfw_conn_table,) \
	  > $(CONN_TABLE_BUILD)/sim_random_7.log 2>&1
	@echo "conn_table from a random start state, seed 7"
	$(call conn_table_check,$(CONN_TABLE_BUILD)/sim_random_7.log)

# Insert answers and the eviction sequencer, against a table and sweeper
# stand-in
UNIT_TESTS += test-conn_table-evict

CONN_TABLE_EVICT_FILES := dv/unit/conn_table/files_evict.f
CONN_TABLE_EVICT_SEEDS := 1 2 3

test-conn_table-evict:
	@mkdir -p $(CONN_TABLE_BUILD)
	set -o pipefail; for seed in $(CONN_TABLE_EVICT_SEEDS); do \
	  $(call sim_run,$(CONN_TABLE_EVICT_FILES),tb_conn_table_evict,$$seed,) \
	    > $(CONN_TABLE_BUILD)/evict_$$seed.log 2>&1 || exit 1; \
	  echo "conn_table evict sequencer, seed $$seed"; grep "^EVICT:" $(CONN_TABLE_BUILD)/evict_$$seed.log; \
	  grep -q "^PASS: test-conn_table-evict$$" $(CONN_TABLE_BUILD)/evict_$$seed.log || exit 1; \
	done

# The unit on its own, at both sizes
lint-conn_table:
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f $(MACRO_F) -f $(CONN_TABLE_RTL) \
	  --top-module vfw_conn_table
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) +define+VFW_LAYOUT -f $(MACRO_F) \
	  -f $(CONN_TABLE_RTL) --top-module vfw_conn_table
	slang --quiet -f $(MACRO_F) -f $(CONN_TABLE_RTL) --top vfw_conn_table
	slang --quiet -DVFW_LAYOUT -f $(MACRO_F) -f $(CONN_TABLE_RTL) --top vfw_conn_table

# The same testbench under Verilator, which also gives line and toggle
# coverage of the unit
CONN_TABLE_VERILATOR := $(CONN_TABLE_BUILD)/verilator

test-conn_table-verilator:
	@rm -rf $(CONN_TABLE_VERILATOR)
	@mkdir -p $(CONN_TABLE_VERILATOR)
	verilator --binary --timing -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-TIMESCALEMOD \
	  --assert --coverage-line --coverage-toggle -j $(JOBS) --Mdir $(CONN_TABLE_VERILATOR) \
	  -f $(CONN_TABLE_FILES) --top-module tb_conn_table -o tb_conn_table \
	  > $(CONN_TABLE_VERILATOR)/build.log 2>&1
	set -o pipefail; for seed in 1 2; do \
	  $(CONN_TABLE_VERILATOR)/tb_conn_table +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CONN_TABLE_VERILATOR)/coverage_$$seed.dat \
	    > $(CONN_TABLE_VERILATOR)/run_$$seed.log 2>&1 || exit 1; \
	  echo "conn_table under Verilator, seed $$seed"; $(call conn_table_check,$(CONN_TABLE_VERILATOR)/run_$$seed.log) || exit 1; \
	done
	verilator_coverage --annotate $(CONN_TABLE_VERILATOR)/annotated --annotate-min 1 \
	  $(CONN_TABLE_VERILATOR)/coverage_1.dat $(CONN_TABLE_VERILATOR)/coverage_2.dat \
	  > $(CONN_TABLE_VERILATOR)/coverage.log 2>&1
	@for f in vfw_conn_table.sv vfw_conn_table_insert.sv; do \
	  echo "$$f: $$(grep -c '^%0' $(CONN_TABLE_VERILATOR)/annotated/$$f) lines with a point never reached"; \
	done

.PHONY: lint-conn_table test-conn_table-verilator test-conn_table-evict

# ============================================================================
# Testbench check
# ============================================================================

# The testbench runs against copies of the unit, each with one deliberate
# fault from the table. The fault-free copy must pass and every faulty copy
# must fail at run time. A build error is never taken as a catch.
CONN_TABLE_CHECK   := $(CONN_TABLE_BUILD)/tb_check
CONN_TABLE_MUTANTS := $(shell tail -n +2 dv/unit/conn_table/tb_check/mutants.tsv | cut -f1)

test-conn_table-tb-check:
	@mkdir -p $(CONN_TABLE_CHECK)
	@set -u; survived=0; \
	for mutant in none $(CONN_TABLE_MUTANTS); do \
	  python3 dv/unit/conn_table/tb_check/make_mutant.py $$mutant $(CONN_TABLE_CHECK)/$$mutant || exit 1; \
	  log=$(CONN_TABLE_CHECK)/$$mutant/sim.log; \
	  $(call sim_run,$(CONN_TABLE_CHECK)/$$mutant/files.f,tb_conn_table,1,) > $$log 2>&1; rc=$$?; \
	  if [ $$rc = 0 ] && grep -q "^PASS: test-conn_table$$" $$log; then caught=0; \
	  elif grep -Eq "^not ok|^FAIL|Time: |watchdog" $$log; then caught=1; \
	  else echo "$$mutant: no result, see $$log"; exit 1; fi; \
	  if [ $$mutant = none ]; then \
	    if [ $$caught = 1 ]; then echo "fault-free copy fails"; exit 1; fi; \
	  elif [ $$caught = 1 ]; then echo "caught    $$mutant"; \
	  else echo "SURVIVED  $$mutant"; survived=$$((survived + 1)); fi; \
	done; \
	echo "$$survived deliberate faults not caught"; \
	test $$survived = 0
	@echo "PASS: test-conn_table-tb-check"

.PHONY: test-conn_table-tb-check
