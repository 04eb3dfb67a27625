# ============================================================================
# coverage.mk : line and branch coverage of the RTL under Verilator
# ============================================================================

COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_TIMEOUT ?= 1800

# Fails on a build, run or data file that is missing or failed, never on the
# figures themselves. The shortfall against 90% is printed.
coverage:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT)

# The summary again from the data of the last run
coverage-report:
	python3 dv/coverage/coverage.py --out $(COVERAGE_BUILD) --report-only

.PHONY: coverage coverage-report
