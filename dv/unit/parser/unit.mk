# ============================================================================
# unit.mk : parser unit tests
# ============================================================================

PARSER_BUILD := $(BUILD)/parser
PARSER_FILES := dv/unit/parser/files.f
PARSER_TOP   := vfw_parser_tb
PARSER_DUT   := vfw_parser

# Runs as test.seed.frames. Runs that still fail go in the known-failing list.
PARSER_RUNS          := directed.1.0 random.1.50000 random.2.50000 random.3.50000 \
                        b2b.4.20000 reset.5.20000
PARSER_RANDOM_INIT   := random_init.6.3000
PARSER_KNOWN_FAILING :=

parser_word = $(word $(2),$(subst ., ,$(1)))

# $(call parser_check,LOG,TEST): the run passed if its log ends with the test's
# PASS line; the caller also requires the simulator's exit code to be 0, so a
# failed assertion fails the run.
parser_check = grep -E "^[0-9]+ passed, [0-9]+ failed|^PASS: " $(1); grep -q "^PASS: parser-$(2)$$" $(1)

parser-run-%:
	@mkdir -p $(PARSER_BUILD)
	@set -o pipefail; run='$*'; \
	  $(call sim_run,$(PARSER_FILES),$(PARSER_TOP),$(call parser_word,$*,2),+TEST=$(call parser_word,$*,1) +FRAMES=$(call parser_word,$*,3)) \
	    > $(PARSER_BUILD)/$*.log 2>&1; rc=$$?; \
	  echo "parser $$run, exit $$rc"; $(call parser_check,$(PARSER_BUILD)/$*.log,$(call parser_word,$*,1)) \
	  && [ $$rc -eq 0 ]

parser-random-init-%:
	@mkdir -p $(PARSER_BUILD)
	@set -o pipefail; run='$*'; \
	  $(call sim_run_random,$(PARSER_FILES),$(PARSER_TOP),$(call parser_word,$*,2),$(PARSER_DUT),+TEST=$(call parser_word,$*,1) +FRAMES=$(call parser_word,$*,3)) \
	    > $(PARSER_BUILD)/$*.log 2>&1; rc=$$?; \
	  echo "parser $$run from a random start state, exit $$rc"; \
	  $(call parser_check,$(PARSER_BUILD)/$*.log,$(call parser_word,$*,1)) && [ $$rc -eq 0 ]

test-parser: $(addprefix parser-run-,$(PARSER_RUNS)) $(addprefix parser-random-init-,$(PARSER_RANDOM_INIT))
	@echo "PASS: test-parser"

test-parser-known-failing: $(addprefix parser-run-,$(PARSER_KNOWN_FAILING))
	@echo "known-failing parser runs: $(words $(PARSER_KNOWN_FAILING))"

# The same testbench under Verilator, which also gives line and branch coverage
PARSER_VERILATOR := $(PARSER_BUILD)/verilator

test-parser-verilator:
	@rm -rf $(PARSER_VERILATOR)
	@mkdir -p $(PARSER_VERILATOR)
	verilator --binary --timing -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-TIMESCALEMOD \
	  --coverage-line --coverage-user --x-initial unique -j $(JOBS) --Mdir $(PARSER_VERILATOR) \
	  -f $(PARSER_FILES) --top-module $(PARSER_TOP) -o vfw_parser_tb > $(PARSER_VERILATOR)/build.log 2>&1
	@set -e; for run in directed.1.0 random.1.5000 b2b.4.5000 reset.5.5000 random_init.6.3000; do \
	  test=$${run%%.*}; rest=$${run#*.}; seed=$${rest%%.*}; frames=$${rest#*.}; \
	  $(PARSER_VERILATOR)/vfw_parser_tb +TEST=$$test +FRAMES=$$frames +verilator+seed+$$seed \
	    $$( [ $$test = random_init ] && echo +verilator+rand+reset+2 ) \
	    +verilator+coverage+file+$(PARSER_VERILATOR)/$$test.dat > $(PARSER_VERILATOR)/$$test.log 2>&1 || true; \
	  echo "parser $$run under Verilator"; $(call parser_check,$(PARSER_VERILATOR)/$$test.log,$$test); \
	done

.PHONY: test-parser test-parser-known-failing test-parser-verilator

UNIT_TESTS += test-parser

# ============================================================================
# Testbench check
# ============================================================================

# The testbench runs against a behavioral parser built on copies of the
# reference model, each with one deliberate fault. The fault-free copy must
# pass, and every faulty copy must be reported by the scoreboard. A build
# error is never taken as a catch.
PARSER_CHECK   := $(PARSER_BUILD)/tb_check
PARSER_MUTANTS := $(shell grep -v '^\#' dv/unit/parser/tb_check/mutants.tsv | cut -f1)

test-parser-tb-check:
	@mkdir -p $(PARSER_CHECK)
	@set -u; survived=0; \
	for mutant in none $(PARSER_MUTANTS); do \
	  python3 dv/unit/parser/tb_check/make_mutant.py $$mutant $(PARSER_CHECK)/$$mutant || exit 1; \
	  caught=0; \
	  for run in directed.1.0 random.7.5000; do \
	    test=$${run%%.*}; rest=$${run#*.}; seed=$${rest%%.*}; frames=$${rest#*.}; \
	    log=$(PARSER_CHECK)/$$mutant/$$test.log; \
	    $(call sim_run,$(PARSER_CHECK)/$$mutant/files.f,$(PARSER_TOP),$$seed,+TEST=$$test +FRAMES=$$frames) > $$log 2>&1; \
	    if grep -q "^PASS: parser-$$test$$" $$log; then :; \
	    elif grep -Eq "^[0-9]+ passed, [1-9][0-9]* failed" $$log; then caught=1; \
	    else echo "$$mutant $$test: no result, see $$log"; exit 1; fi; \
	  done; \
	  if [ $$mutant = none ]; then \
	    if [ $$caught = 1 ]; then echo "fault-free model copy fails"; exit 1; fi; \
	  elif [ $$caught = 1 ]; then echo "caught    $$mutant"; \
	  else echo "SURVIVED  $$mutant"; survived=$$((survived + 1)); fi; \
	done; \
	echo "$$survived deliberate model faults not caught"; \
	test $$survived = 0
	@echo "PASS: test-parser-tb-check"

.PHONY: test-parser-tb-check
