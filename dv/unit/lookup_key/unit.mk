# ============================================================================
# unit.mk : lookup key and bucket hash unit test
# ============================================================================

UNIT_TESTS += test-lookup_key

LOOKUP_KEY_BUILD := $(BUILD)/lookup_key
LOOKUP_KEY_FILES := dv/unit/lookup_key/files.f

# $(call lookup_key_run,FIELD): both directions and one changed key field
define lookup_key_run
	@mkdir -p $(LOOKUP_KEY_BUILD)
	set -o pipefail; $(call sim_run,$(LOOKUP_KEY_FILES),tb_lookup_key,$(SEED),+SEED=$(SEED) +FIELD=$(1)) \
	  2>&1 | tee $(LOOKUP_KEY_BUILD)/sim_$(1).log
	grep -q "^PASS: test-lookup_key" $(LOOKUP_KEY_BUILD)/sim_$(1).log
	grep -q "^[0-9]* passed, 0 failed" $(LOOKUP_KEY_BUILD)/sim_$(1).log
endef

test-lookup_key: test-lookup_key-protocol test-lookup_key-zone

test-lookup_key-protocol:
	$(call lookup_key_run,protocol)

test-lookup_key-zone:
	$(call lookup_key_run,zone)

.PHONY: test-lookup_key-protocol test-lookup_key-zone
