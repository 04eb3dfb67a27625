# ============================================================================
# unit.mk : RAM wrapper unit test
# ============================================================================

UNIT_TESTS += test-ram

RAM_BUILD := $(BUILD)/ram

test-ram:
	@mkdir -p $(RAM_BUILD)
	set -o pipefail; $(call sim_run,dv/unit/ram/files.f,tb_ram,$(SEED),) 2>&1 | tee $(RAM_BUILD)/sim.log
	grep -q "^PASS: test-ram" $(RAM_BUILD)/sim.log
