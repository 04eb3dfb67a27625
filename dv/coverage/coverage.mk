# ============================================================================
# coverage.mk : line, branch and cover point coverage under Verilator
# ============================================================================

COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_TIMEOUT ?= 900

coverage_run = python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) \
  --top-tests "$(TOP_TESTS)"

# Files that top-level tests read and make writes first
COVERAGE_INPUTS := $(STATS_REGS_H)

# Builds, runs and reports. Fails on a build or run that fails, a data file
# that is missing or not understood, or an exclusion that leaves out nothing
# or something reached, never on the figures themselves.
coverage: $(COVERAGE_INPUTS)
	@echo "coverage: $(words $(TOP_TESTS)) top-level targets, unit runs of dv/coverage/runs.tsv"
	@$(coverage_run) --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT)

# The report again from the data of the last run
coverage-report:
	@$(coverage_run) --report-only

# Fails below 90% of lines or branches, or on a cover point never reached, in
# the figures of the last complete coverage run
coverage-check:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --check

.PHONY: coverage coverage-report coverage-check
