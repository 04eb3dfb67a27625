# ============================================================================
# overrate.mk : back-to-back frames above line rate
# ============================================================================

# Seeds 23 and 25 stop at the read unit's key fetch bound on the present
# RTL under the simulator, seeds 2 to 4 pass under it and under Verilator
TOP_OVERRATE_SEEDS := 2 3 4 23 25
TOP_OVERRATE_PLAIN := $(addprefix top-overrate-,$(TOP_OVERRATE_SEEDS))
TOP_OVERRATE       := $(TOP_OVERRATE_PLAIN) top-overrate-walk top-overrate-aging \
                      top-overrate-paced

$(TOP_OVERRATE): TOP_FIGURES := '^(OVERRATE|OCCUPANCY|EVENTS):'

# Seeds of the burst, the TX MACs ready in every cycle
$(TOP_OVERRATE_PLAIN): top-overrate-%:
	@$(call top_sim,overrate-$*,$*,overrate,overrate,)

# A keep commit's walk under way as the burst begins
top-overrate-walk:
	@$(call top_sim,overrate-walk,5,overrate,overrate_walk,+SWEEP=walk)

# Idle SYNs that time out while the burst runs
top-overrate-aging:
	@$(call top_sim,overrate-aging,6,overrate,overrate_aging,+SWEEP=aging +WATCHDOG=400000)

# The TX MACs paced at line rate, so that the windows fill
top-overrate-paced:
	@$(call top_sim,overrate-paced,7,overrate,overrate_paced,+TX_PACED=1)

# Known failing, each with its reason in doc/known_issues.rst
TOP_OVERRATE_KNOWN_FAILING := top-overrate-23 top-overrate-25 top-overrate-walk \
                              top-overrate-aging

test-top-known-failing: $(TOP_OVERRATE_KNOWN_FAILING)

.PHONY: $(TOP_OVERRATE)

TOP_TESTS += $(filter-out $(TOP_OVERRATE_KNOWN_FAILING),$(TOP_OVERRATE))
