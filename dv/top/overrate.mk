# ============================================================================
# overrate.mk : back-to-back frames above line rate
# ============================================================================

# Seeds 23 and 25 hold a queued key fetch past its line-rate figure of nine
# cycles under the simulator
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

.PHONY: $(TOP_OVERRATE)

TOP_TESTS += $(TOP_OVERRATE)
