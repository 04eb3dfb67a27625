# ============================================================================
# unit.mk : egress and host multiplexer unit test
# ============================================================================

UNIT_TESTS += test-egress

EGRESS_BUILD := $(BUILD)/egress
EGRESS_FILES := dv/unit/egress/files.f
EGRESS_SEEDS := 1 2 3

test-egress:
	@mkdir -p $(EGRESS_BUILD)
	set -o pipefail; for seed in $(EGRESS_SEEDS); do \
	  $(call sim_run,$(EGRESS_FILES),tb_egress,$$seed,) 2>&1 | tee $(EGRESS_BUILD)/sim_$$seed.log || exit 1; \
	  grep -q "^PASS: test-egress" $(EGRESS_BUILD)/sim_$$seed.log || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(EGRESS_FILES),tb_egress,7,vfw_egress,) 2>&1 \
	  | tee $(EGRESS_BUILD)/sim_random_7.log
	grep -q "^PASS: test-egress" $(EGRESS_BUILD)/sim_random_7.log
	set -o pipefail; $(call sim_run,$(EGRESS_FILES),tb_egress,1,+PAUSE) 2>&1 \
	  | tee $(EGRESS_BUILD)/sim_pause.log
	grep -q "^PASS: test-egress" $(EGRESS_BUILD)/sim_pause.log
