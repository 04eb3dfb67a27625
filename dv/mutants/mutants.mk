# ============================================================================
# mutants.mk : mutant table run
# ============================================================================

# Tests whose units have a share of the table in CI
MUTANT_TESTS ?=

.PHONY: mutants mutants-all
mutants:
	python3 dv/mutants/run.py $(MUTANT_TESTS)

mutants-all:
	python3 dv/mutants/run.py
