# ============================================================================
# icmp.mk : ICMP keys by type, exchange and commit walk
# ============================================================================

TOP_ICMP := top-icmp-types top-icmp-types-v6 top-icmp-types-stateless top-icmp-identifiers \
            top-icmp-revalidate top-icmp-keys

$(TOP_ICMP): TOP_FIGURES := '^(ICMP|STATE|OCCUPANCY|EVENTS|TABLE):'

top-icmp-types:
	@$(call top_sim,icmp-types,96,icmp_types,icmp_types,)

top-icmp-types-v6:
	@$(call top_sim,icmp-types-v6,96,icmp_types,icmp_types,+V6=1)

top-icmp-types-stateless:
	@$(call top_sim,icmp-types-stateless,96,icmp_types,icmp_types,+STATELESS=1)

top-icmp-identifiers:
	@$(call top_sim,icmp-identifiers,97,icmp_identifiers,icmp_identifiers,)

top-icmp-revalidate:
	@$(call top_sim,icmp-revalidate,98,icmp_revalidate,icmp_revalidate,)

top-icmp-keys:
	@$(call top_sim,icmp-keys,99,icmp_keys,icmp_keys,)

# Known failing, each with its reason in doc/known_issues.rst
TOP_ICMP_KNOWN_FAILING :=

test-top-known-failing: $(TOP_ICMP_KNOWN_FAILING)

.PHONY: $(TOP_ICMP)

TOP_TESTS += $(filter-out $(TOP_ICMP_KNOWN_FAILING),$(TOP_ICMP))
