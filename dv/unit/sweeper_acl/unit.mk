# ============================================================================
# unit.mk : sweeper ACL share unit test
# ============================================================================

UNIT_TESTS += test-sweeper_acl

SWEEPER_ACL_BUILD := $(BUILD)/sweeper_acl
SWEEPER_ACL_FILES := dv/unit/sweeper_acl/files.f

# $(call sweeper_acl_check,LOG): the run printed its PASS line
sweeper_acl_check = grep -q "^PASS: test-sweeper_acl$$" $(1)

test-sweeper_acl:
	@mkdir -p $(SWEEPER_ACL_BUILD)
	set -o pipefail; for seed in 1 2; do \
	  $(call sim_run,$(SWEEPER_ACL_FILES),tb_sweeper_acl,$$seed,) > $(SWEEPER_ACL_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "sweeper ACL share, seed $$seed"; tail -n 2 $(SWEEPER_ACL_BUILD)/sim_$$seed.log; \
	  $(call sweeper_acl_check,$(SWEEPER_ACL_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(SWEEPER_ACL_FILES),tb_sweeper_acl,7,vfw_sweeper_acl,) \
	  > $(SWEEPER_ACL_BUILD)/sim_random_7.log 2>&1
	@echo "sweeper ACL share from a random start state, seed 7"
	$(call sweeper_acl_check,$(SWEEPER_ACL_BUILD)/sim_random_7.log)
