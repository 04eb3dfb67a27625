# ============================================================================
# walk.mk : stateless walks, eviction, re-reads, reopens and walk locks
# ============================================================================

# Further seeds at which a walk's doom comes while the entry's write-back is
# unanswered: 102 and 108 on the present design, 107 and 110 on the one in
# which the case was found
TOP_WALK_REREAD_SEEDS := top-walk-reread-102 top-walk-reread-107 top-walk-reread-108 \
                         top-walk-reread-110

# Denied stateless directions and long reopening SYNs met by a walk
TOP_WALK_ORDER := top-stateless-revalidate-deny top-stateless-revalidate-deny-layout \
                  top-reopen-walk-data top-reopen-walk-data-layout \
                  top-reopen-walk-data-revalidate

# A reopening SYN answered in the old generation and restarted just before
# the walk, eight cases a run (IPv4 and IPv6, client on either port, two
# commit timings)
TOP_REOPEN_RESTART := top-reopen-restart top-reopen-restart-revalidate \
                      top-reopen-restart-layout top-reopen-restart-revalidate-layout

TOP_WALK := top-stateless-busy top-stateless-revalidate-reply \
            top-stateless-revalidate-forward top-stateless-keep top-evict-busy \
            top-walk-reread $(TOP_WALK_REREAD_SEEDS) top-walk-reread-udp top-reopen-walk \
            top-walk-lock-wait $(TOP_WALK_ORDER) $(TOP_REOPEN_RESTART)

$(TOP_WALK_ORDER): TOP_FIGURES := '^(COMMIT|OCCUPANCY|EVENTS|TABLE):'
$(TOP_REOPEN_RESTART): TOP_FIGURES := '^(RESTART|OCCUPANCY|EVENTS):'

# The layout build (512 buckets) keeps the sweeper's passes short
top-stateless-busy:
	@$(call top_sim,stateless-busy,81,stateless_busy,stateless_busy,+define+VFW_LAYOUT +WATCHDOG=600000)

top-stateless-revalidate-reply top-stateless-revalidate-forward: top-stateless-revalidate-%:
	@$(call top_sim,stateless-revalidate-$*,82,stateless_revalidate,stateless_revalidate_$*,+CASE=$*)

top-stateless-keep:
	@$(call top_sim,stateless-keep,83,stateless_keep,stateless_keep,)

# The layout build (2,048 slots) keeps the fill short
top-evict-busy:
	@$(call top_sim_check,evict-busy,84,evict_busy,evict_busy,+define+VFW_LAYOUT +WATCHDOG=800000)

top-walk-reread:
	@$(call top_sim_check,walk-reread,85,walk_reread,walk_reread,)

# The same over UDP connections, whose frames after the walk are misses
top-walk-reread-udp:
	@$(call top_sim,walk-reread-udp,86,walk_reread,walk_reread_udp,+UDP=1)

top-reopen-walk:
	@$(call top_sim_check,reopen-walk,87,reopen_walk,reopen_walk,+WATCHDOG=600000)

top-walk-lock-wait:
	@$(call top_sim_check,walk-lock-wait,88,walk_lock_wait,walk_lock_wait,+WATCHDOG=400000)

top-stateless-revalidate-deny:
	@$(call top_sim,stateless-revalidate-deny,89,stateless_revalidate_deny,stateless_revalidate_deny,)

top-stateless-revalidate-deny-layout:
	@$(call top_sim,stateless-revalidate-deny-layout,89,stateless_revalidate_deny,stateless_revalidate_deny,+define+VFW_LAYOUT)

top-reopen-walk-data:
	@$(call top_sim,reopen-walk-data,90,reopen_walk_data,reopen_walk_data,+WATCHDOG=1000000)

top-reopen-walk-data-layout:
	@$(call top_sim,reopen-walk-data-layout,90,reopen_walk_data,reopen_walk_data,+define+VFW_LAYOUT +WATCHDOG=1000000)

top-reopen-walk-data-revalidate:
	@$(call top_sim,reopen-walk-data-revalidate,96,reopen_walk_data,reopen_walk_data_revalidate,+define+VFW_LAYOUT +REVALIDATE=1 +WATCHDOG=1000000)

top-reopen-restart:
	@$(call top_sim,reopen-restart,97,reopen_restart,reopen_restart,+WATCHDOG=1000000)

top-reopen-restart-revalidate:
	@$(call top_sim,reopen-restart-revalidate,97,reopen_restart,reopen_restart_revalidate,+REVALIDATE=1 +WATCHDOG=1000000)

top-reopen-restart-layout:
	@$(call top_sim,reopen-restart-layout,97,reopen_restart,reopen_restart,+define+VFW_LAYOUT +WATCHDOG=1000000)

top-reopen-restart-revalidate-layout:
	@$(call top_sim,reopen-restart-revalidate-layout,97,reopen_restart,reopen_restart_revalidate,+define+VFW_LAYOUT +REVALIDATE=1 +WATCHDOG=1000000)

$(TOP_WALK_REREAD_SEEDS): top-walk-reread-%:
	@$(call top_sim_check,walk-reread-$*,$*,walk_reread,walk_reread,)

# Known failing, each with its reason in doc/known_issues.rst
TOP_WALK_KNOWN_FAILING :=

test-top-known-failing: $(TOP_WALK_KNOWN_FAILING)

.PHONY: $(TOP_WALK) $(TOP_WALK_REREAD_SEEDS) $(TOP_WALK_ORDER) $(TOP_REOPEN_RESTART)

TOP_TESTS += $(filter-out $(TOP_WALK_KNOWN_FAILING),$(TOP_WALK))

# ============================================================================
# Stateless decisions and connections newer than the walk's table image
# ============================================================================

# A stateless direction decided just before the flip under a revalidating
# and a keep walk, and a stateful connection held through two revalidating
# walks whose generations alias
TOP_STALE := top-stale-decision top-stale-decision-layout top-stale-decision-keep \
             top-stale-decision-keep-layout top-stale-alias top-stale-alias-layout

$(TOP_STALE): TOP_FIGURES := '^(STALE|OCCUPANCY|EVENTS):'

top-stale-decision:
	@$(call top_sim,stale-decision,98,stale_decision,stale_decision,+WATCHDOG=1600000)

top-stale-decision-layout:
	@$(call top_sim,stale-decision-layout,98,stale_decision,stale_decision,+define+VFW_LAYOUT +WATCHDOG=900000)

top-stale-decision-keep:
	@$(call top_sim,stale-decision-keep,98,stale_decision,stale_decision_keep,+KEEP=1 +WATCHDOG=2400000)

top-stale-decision-keep-layout:
	@$(call top_sim,stale-decision-keep-layout,98,stale_decision,stale_decision_keep,+define+VFW_LAYOUT +KEEP=1 +WATCHDOG=1200000)

top-stale-alias:
	@$(call top_sim,stale-alias,99,stale_alias,stale_alias,+WATCHDOG=2400000)

top-stale-alias-layout:
	@$(call top_sim,stale-alias-layout,99,stale_alias,stale_alias,+define+VFW_LAYOUT +WATCHDOG=1300000)

.PHONY: $(TOP_STALE)

TOP_TESTS += $(TOP_STALE)
