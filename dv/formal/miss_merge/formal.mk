# ============================================================================
# formal.mk : miss tracker merge proof at small sizes
# ============================================================================

FORMAL += formal-miss_merge

MISS_MERGE_BUILD := $(BUILD)/formal/miss_merge
MISS_MERGE_SBY   := dv/formal/miss_merge/miss_merge.sby

# $(call miss_merge_task,TASK): one task of the proof, which must end in PASS
miss_merge_task = sby -f -d $(MISS_MERGE_BUILD)/$(1) $(MISS_MERGE_SBY) $(1) && \
  grep -q "^PASS" $(MISS_MERGE_BUILD)/$(1)/status

# One entry per key by k-induction (depth 4), the merge lists by k-induction
# (depth 2) and from reset (10 steps), the sweeper side by k-induction
# (depth 4), the lists with the sweeper from reset (8 steps), and the cover
# runs (24 and 12 steps)
formal-miss_merge:
	@mkdir -p $(MISS_MERGE_BUILD)
	$(call miss_merge_task,keys)
	$(call miss_merge_task,lists)
	$(call miss_merge_task,lists_bmc)
	$(call miss_merge_task,sweep)
	$(call miss_merge_task,sweep_lists_bmc)
	$(call miss_merge_task,cover)
	$(call miss_merge_task,sweep_cover)

# Deliberate test bugs in copies of the tracker, each of which must fail the
# sweeper run from reset (10 steps) on its own property
formal-miss_merge-faults:
	@mkdir -p $(MISS_MERGE_BUILD)
	python3 dv/formal/miss_merge/faults.py --build $(MISS_MERGE_BUILD)/faults

.PHONY: formal-miss_merge formal-miss_merge-faults
