# ============================================================================
# formal.mk : tracker merge proof at 3 entries and 8 frame handles
# ============================================================================

FORMAL += formal-miss_merge

MISS_MERGE_BUILD := $(BUILD)/formal/miss_merge
MISS_MERGE_SBY   := dv/formal/miss_merge/miss_merge.sby

# $(call miss_merge_task,TASK): one task of the proof, which must end in PASS
miss_merge_task = sby -f -d $(MISS_MERGE_BUILD)/$(1) $(MISS_MERGE_SBY) $(1) && \
  grep -q "^PASS" $(MISS_MERGE_BUILD)/$(1)/status

# One entry per key by k-induction, and the cover run
formal-miss_merge:
	@mkdir -p $(MISS_MERGE_BUILD)
	$(call miss_merge_task,keys)
	$(call miss_merge_task,cover)

# Known failing: the merge lists, by k-induction and from reset. Both fail on
# the link written through the stale tail of an empty list.
formal-miss_merge-lists:
	@mkdir -p $(MISS_MERGE_BUILD)
	$(call miss_merge_task,lists_bmc)
	$(call miss_merge_task,lists)

.PHONY: formal-miss_merge-lists
