# ============================================================================
# flood.mk : floods against aging and a full table
# ============================================================================

TOP_FLOOD_POLICIES := refuse evict random
TOP_FLOOD_TABLE    := $(addprefix top-flood-table-,$(TOP_FLOOD_POLICIES))
TOP_FLOOD_LARGE    := $(addsuffix -full,$(TOP_FLOOD_TABLE))
TOP_FLOOD          := top-aging-walk-flood $(TOP_FLOOD_TABLE)

top-aging-walk-flood:
	@$(call top_sim,aging-walk-flood,71,aging_walk_flood,aging_walk_flood,+WATCHDOG=400000)

# The layout build (2,048 slots) keeps the flood short enough for CI
$(TOP_FLOOD_TABLE): top-flood-table-%:
	@$(call top_sim,flood-table-$*,72,flood_table,flood_table_$*,+define+VFW_LAYOUT +POLICY=$* +WATCHDOG=300000)

# The full configuration (16,384 slots), outside CI
$(TOP_FLOOD_LARGE): top-flood-table-%-full:
	@$(call top_sim,flood-table-$*-full,72,flood_table,flood_table_$*,+POLICY=$* +WATCHDOG=800000)

# Known failing, each with its reason in doc/known_issues.rst
TOP_FLOOD_KNOWN_FAILING :=

test-top-known-failing: $(TOP_FLOOD_KNOWN_FAILING)

.PHONY: $(TOP_FLOOD) $(TOP_FLOOD_LARGE)

TOP_TESTS += $(filter-out $(TOP_FLOOD_KNOWN_FAILING),$(TOP_FLOOD))
