# ============================================================================
# unit.mk : parser smoke test
# ============================================================================

UNIT_TESTS += test-parser_smoke

PARSER_SMOKE_BUILD := $(BUILD)/parser_smoke

.PHONY: test-parser_smoke

test-parser_smoke:
	@mkdir -p $(PARSER_SMOKE_BUILD)
	set -o pipefail; $(call sim_run,dv/unit/parser_smoke/files.f,tb_parser_smoke,$(SEED),) \
	  2>&1 | tee $(PARSER_SMOKE_BUILD)/sim.log
	grep -q "^PASS: test-parser_smoke" $(PARSER_SMOKE_BUILD)/sim.log
