# ============================================================================
# sweep.mk : aging, admission, overflow, commit walk and flush tests
# ============================================================================

# Figures of these tests, copied from each log to the make output
TOP_SWEEP_FIGURES_OLD := |TABLE)
TOP_SWEEP_FIGURES_NEW := |TABLE|TOKEN|AGING|FLOW_CASE)
TOP_FIGURES := $(subst $(TOP_SWEEP_FIGURES_OLD),$(TOP_SWEEP_FIGURES_NEW),$(TOP_FIGURES))

TOP_SWEEP_OVERFLOW := $(addprefix top-overflow-,refuse evict random)
TOP_SWEEP := top-token-bucket $(TOP_SWEEP_OVERFLOW) top-aging-states top-aging-refresh \
             top-commit-revalidate top-commit-retired top-commit-flood top-flush-events \
             top-reset-walk

top-token-bucket:
	@$(call top_sim,token-bucket,61,token_bucket,token_bucket,)

# The layout build (2,048 slots) keeps the fill short
$(TOP_SWEEP_OVERFLOW): top-overflow-%:
	@$(call top_sim,overflow-$*,62,overflow,overflow_$*,+define+VFW_LAYOUT +POLICY=$* +WATCHDOG=600000)

top-aging-states:
	@$(call top_sim,aging-states,63,aging_states,aging_states,+WATCHDOG=400000)

top-aging-refresh:
	@$(call top_sim_check,aging-refresh,69,aging_refresh,aging_refresh,+WATCHDOG=400000)

top-commit-revalidate:
	@$(call top_sim_check,commit-revalidate,64,commit_revalidate,commit_revalidate,)

top-commit-retired:
	@$(call top_sim,commit-retired,65,commit_retired,commit_retired,)

top-commit-flood:
	@$(call top_sim_check,commit-flood,66,commit_flood,commit_flood,+WATCHDOG=600000)

top-flush-events:
	@$(call top_sim,flush-events,67,flush_events,flush_events,)

top-reset-walk:
	@$(call top_sim,reset-walk,68,reset_walk,reset_walk,)

# A seed at which a walk delete met an unanswered write-back of its entry
TOP_COMMIT_REVALIDATE_SEEDS := top-commit-revalidate-327

$(TOP_COMMIT_REVALIDATE_SEEDS): top-commit-revalidate-%:
	@$(call top_sim_check,commit-revalidate-$*,$*,commit_revalidate,commit_revalidate,)

# Known failing, each with its reason in doc/known_issues.rst
TOP_SWEEP_KNOWN_FAILING :=

test-top-known-failing: $(TOP_SWEEP_KNOWN_FAILING)

.PHONY: $(TOP_SWEEP) $(TOP_COMMIT_REVALIDATE_SEEDS)

TOP_TESTS += $(filter-out $(TOP_SWEEP_KNOWN_FAILING),$(TOP_SWEEP)) $(TOP_COMMIT_REVALIDATE_SEEDS)

# Case 2.5 fills the table, so it runs on the layout build (2,048 slots)
top-flow-case-5: TOP_ARGS += +define+VFW_LAYOUT +WATCHDOG=600000
