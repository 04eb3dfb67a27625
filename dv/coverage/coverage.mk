# ============================================================================
# coverage.mk : line, branch and cover point coverage under Verilator
# ============================================================================

COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_TIMEOUT ?= 900

coverage_run = python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) \
  --top-tests "$(TOP_TESTS)"

# Files that top-level tests read and make writes first
COVERAGE_INPUTS := $(STATS_REGS_H)

# Collects and checks, as make ci runs it
coverage: coverage-collect
	@$(MAKE) --no-print-directory coverage-check

# Builds, runs and reports. Fails on a build or run that fails, a data file
# that is missing or not understood, or an exclusion that leaves out nothing
# or something reached, never on the figures themselves.
coverage-collect: $(COVERAGE_INPUTS)
	@echo "coverage: $(words $(TOP_TESTS)) top-level targets, unit runs of dv/coverage/runs.tsv"
	@$(coverage_run) --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT)

# The report again from the data of the last run
coverage-report:
	@$(coverage_run) --report-only

# The run order table again from the times of the last complete run
coverage-run-times:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --write-run-times

# Fails below 90% of lines or branches, or on a cover point never reached
# that unreached.tsv does not list, in the figures of the last complete run
coverage-check:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --check

# The same with no cover point let off, known failing
coverage-check-all:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --check --strict

.PHONY: coverage coverage-collect coverage-report coverage-check coverage-check-all \
        coverage-run-times
