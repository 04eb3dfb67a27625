# ============================================================================
# mutants.mk : mutant table run
# ============================================================================

# Tests whose units have a share of the table in CI
MUTANT_TESTS ?=

.PHONY: mutants mutants-all mutants-open
# Under make -j the runner takes its slots from make, otherwise JOBS at a time
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) $(MUTANT_TESTS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(JOBS)

# Survivors listed in open.tsv, which still wait for a test or a proof
mutants-open:
	python3 dv/mutants/run.py --jobs $(JOBS) --open

# Top-level tests that together exercise the units without a testbench of
# their own (RX gate and flow controller)
mutant-top: top-classify top-vlan-zone top-parse-cases top-reset-boundary top-first-cycle-access \
            top-line-rate-64 top-rx-error
.PHONY: mutant-top

# Surviving mutants proved equal to the design, each beside a control copy
# with a deliberate difference that the same proof must refute
.PHONY: mutants-equiv
mutants-equiv:
	python3 dv/mutants/equiv.py
