# ============================================================================
# state.mk : ICMP keys, errored reopens and flushes
# ============================================================================

TOP_REPAIR_STATE := top-icmp-echo-reply top-reopen-create-v6 top-reopen-error top-flush-walk \
                    top-flush-walk-layout top-flush-aging

$(TOP_REPAIR_STATE): TOP_FIGURES := '^(STATE|OCCUPANCY|EVENTS|TABLE):'

top-icmp-echo-reply:
	@$(call top_sim,icmp-echo-reply,91,icmp_echo_reply,icmp_echo_reply,)

top-reopen-create-v6:
	@$(call top_sim,reopen-create-v6,92,reopen_create_v6,reopen_create_v6,)

top-reopen-error:
	@$(call top_sim,reopen-error,93,reopen_error,reopen_error,)

top-flush-walk:
	@$(call top_sim,flush-walk,94,flush_walk,flush_walk,+WATCHDOG=400000)

top-flush-walk-layout:
	@$(call top_sim,flush-walk-layout,94,flush_walk,flush_walk,+define+VFW_LAYOUT +WATCHDOG=400000)

# The layout build's 512 buckets make the aging deletes dense enough that
# some of the 24 flushes meet the aging stage at work
top-flush-aging:
	@$(call top_sim,flush-aging,95,flush_aging,flush_aging,+define+VFW_LAYOUT +WATCHDOG=600000)

# Known failing, each with its reason in doc/known_issues.rst
TOP_REPAIR_STATE_KNOWN_FAILING :=

test-top-known-failing: $(TOP_REPAIR_STATE_KNOWN_FAILING)

.PHONY: $(TOP_REPAIR_STATE)

TOP_TESTS += $(filter-out $(TOP_REPAIR_STATE_KNOWN_FAILING),$(TOP_REPAIR_STATE))
