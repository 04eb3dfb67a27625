# ============================================================================
# unit.mk : ACL engine unit test
# ============================================================================

UNIT_TESTS += test-acl

ACL_BUILD := $(BUILD)/acl
ACL_FILES := dv/unit/acl/files.f
ACL_SEEDS := 1 2

# $(call acl_check,LOG,NAME): the run passed if its log holds the PASS line
acl_check = grep -q "^PASS: $(2)$$" $(1)

test-acl:
	@mkdir -p $(ACL_BUILD)
	set -o pipefail; for seed in $(ACL_SEEDS); do \
	  for size in full layout; do \
	    $(call sim_run,$(ACL_FILES),tb_acl_$$size,$$seed,) 2>&1 \
	      | tee $(ACL_BUILD)/sim_$${size}_$$seed.log || exit 1; \
	    $(call acl_check,$(ACL_BUILD)/sim_$${size}_$$seed.log,acl_$$size) || exit 1; \
	  done; \
	done
	set -o pipefail; for size in full layout; do \
	  $(call sim_run_random,$(ACL_FILES),tb_acl_$$size,3,vfw_acl,+random_start) 2>&1 \
	    | tee $(ACL_BUILD)/sim_$${size}_random_3.log || exit 1; \
	  $(call acl_check,$(ACL_BUILD)/sim_$${size}_random_3.log,acl_$$size) || exit 1; \
	done
