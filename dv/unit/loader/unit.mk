# ============================================================================
# unit.mk : policy loader unit tests
# ============================================================================

UNIT_TESTS += test-loader test-loader-model test-loader-selfcheck

LOADER_BUILD     := $(BUILD)/loader
LOADER_FILES     := dv/unit/loader/files.f
LOADER_STANDIN   := dv/unit/loader/selfcheck/files.f
LOADER_MODEL     := dv/unit/loader/files_model.f

# Runs as size.seed, and one start from a random loader state
LOADER_RUNS        := layout.1 layout.2 full.1 full.2
LOADER_RANDOM_INIT := layout.3

# Deliberate faults of the behavioural stand-in, each of which the testbench
# must catch at run time
LOADER_FAULTS := early_flip walk_early clear_wrong no_row_missing free_off range_edge \
                 commits_stuck busy_accept

loader_word = $(word $(2),$(subst ., ,$(1)))

# $(call loader_check,LOG,NAME): the summary line and the PASS line are there
loader_check = grep -E "^[0-9]+ passed, [0-9]+ failed" $(1) && grep -q "^PASS: $(2)$$" $(1)

# ============================================================================
# Against the loader RTL
# ============================================================================

loader-run-%:
	@mkdir -p $(LOADER_BUILD)
	@size=$(call loader_word,$*,1); seed=$(call loader_word,$*,2); \
	  $(call sim_run,$(LOADER_FILES),tb_loader_$$size,$$seed,) > $(LOADER_BUILD)/$*.log 2>&1; rc=$$?; \
	  echo "loader $$size size, seed $$seed, exit $$rc"; \
	  grep -E "^loader_$$size: (build|flood|load)" $(LOADER_BUILD)/$*.log; \
	  $(call loader_check,$(LOADER_BUILD)/$*.log,loader_$$size) && [ $$rc -eq 0 ]

loader-random-init-%:
	@mkdir -p $(LOADER_BUILD)
	@size=$(call loader_word,$*,1); seed=$(call loader_word,$*,2); \
	  $(call sim_run_random,$(LOADER_FILES),tb_loader_$$size,$$seed,vfw_policy_loader,) \
	    > $(LOADER_BUILD)/random_init_$*.log 2>&1; rc=$$?; \
	  echo "loader $$size size from a random start state, seed $$seed, exit $$rc"; \
	  $(call loader_check,$(LOADER_BUILD)/random_init_$*.log,loader_$$size) && [ $$rc -eq 0 ]

test-loader: $(addprefix loader-run-,$(LOADER_RUNS)) \
             $(addprefix loader-random-init-,$(LOADER_RANDOM_INIT))
	@echo "PASS: test-loader"

# More seeds, and a register bus with idle cycles on 70% of cycles, outside
# make test
LOADER_SOAK_SEEDS := 3 4 5 6 7 8 9 10

loader-slow-bus-%:
	@mkdir -p $(LOADER_BUILD)
	@size=$(call loader_word,$*,1); seed=$(call loader_word,$*,2); \
	  $(call sim_run,$(LOADER_FILES),tb_loader_$$size,$$seed,+slow_bus) > $(LOADER_BUILD)/slow_$*.log 2>&1; \
	  rc=$$?; echo "loader $$size size, seed $$seed, slow bus, exit $$rc"; \
	  $(call loader_check,$(LOADER_BUILD)/slow_$*.log,loader_$$size) && [ $$rc -eq 0 ]

test-loader-soak: $(foreach seed,$(LOADER_SOAK_SEEDS),loader-run-layout.$(seed) loader-run-full.$(seed)) \
                  loader-slow-bus-layout.11 loader-slow-bus-full.12
	@echo "PASS: test-loader-soak"

# The same testbench under Verilator with assertions on. The test sequence
# becomes one large C++ function, which the compiler optimizes for far longer
# than the run takes, so the model is built without optimization.
LOADER_VERILATOR := $(LOADER_BUILD)/verilator
LOADER_VERILATOR_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

test-loader-verilator:
	@rm -rf $(LOADER_VERILATOR)
	@mkdir -p $(LOADER_VERILATOR)
	@set -e; for size in layout full; do \
	  verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	    --timescale 1ns/1ps --assert -j $(JOBS) -MAKEFLAGS "$(LOADER_VERILATOR_OPT)" \
	    --Mdir $(LOADER_VERILATOR)/$$size \
	    -f $(LOADER_FILES) --top-module tb_loader_$$size -o tb_loader \
	    > $(LOADER_VERILATOR)/build_$$size.log 2>&1; \
	  rc=0; $(LOADER_VERILATOR)/$$size/tb_loader +verilator+seed+1 > $(LOADER_VERILATOR)/$$size.log 2>&1 \
	    || rc=$$?; \
	  echo "loader $$size size under Verilator, exit $$rc"; \
	  { $(call loader_check,$(LOADER_VERILATOR)/$$size.log,loader_$$size) && [ $$rc -eq 0 ]; } || exit 1; \
	done

# ============================================================================
# Model and testbench checks, with no loader RTL
# ============================================================================

# The model against written-out rule sets and results
test-loader-model:
	@mkdir -p $(LOADER_BUILD)
	$(call sim_run,$(LOADER_MODEL),tb_loader_model,1,) > $(LOADER_BUILD)/model.log 2>&1; \
	  rc=$$?; $(call loader_check,$(LOADER_BUILD)/model.log,loader_model) && [ $$rc -eq 0 ]

# The testbench against the behavioural stand-in: the fault-free stand-in
# passes at the layout size and every deliberate fault fails at run time. A
# run that ends with neither a PASS line nor a failure report is no catch.
LOADER_SELFCHECK := $(LOADER_BUILD)/selfcheck

loader-standin-%:
	@mkdir -p $(LOADER_SELFCHECK)
	@log=$(LOADER_SELFCHECK)/$*.log; \
	  $(call sim_run,$(LOADER_STANDIN),tb_loader_layout,1,+FAULT=$*) > $$log 2>&1; rc=$$?; \
	  if [ $* = none ]; then \
	    $(call loader_check,$$log,loader_layout) >/dev/null && [ $$rc -eq 0 ] \
	      && echo "stand-in without fault passes" || { echo "stand-in without fault fails, see $$log"; exit 1; }; \
	  elif [ $$rc -ne 0 ] && grep -Eq "FAIL|watchdog|never" $$log; then \
	    echo "caught    $*: $$(grep -m1 -E 'FAIL \[|watchdog|never' $$log)"; \
	  else \
	    echo "SURVIVED  $*"; exit 1; \
	  fi

test-loader-selfcheck: loader-standin-none $(addprefix loader-standin-,$(LOADER_FAULTS))
	@echo "PASS: test-loader-selfcheck"

.PHONY: test-loader test-loader-soak test-loader-verilator test-loader-model test-loader-selfcheck
