# ============================================================================
# datapath.mk : discard latency, ACL choice, host copies, buckets
# ============================================================================

TOP_DISCARD_KINDS   := non-ip acl-deny mixed
TOP_DISCARD_LATENCY := $(addprefix top-discard-latency-,$(TOP_DISCARD_KINDS))
TOP_FLOOD_CAPS      := 24 16 32
TOP_HIT_FLOOD       := $(addprefix top-hit-behind-flood-,$(TOP_FLOOD_CAPS))
TOP_REPAIR_PATH     := $(TOP_DISCARD_LATENCY) $(TOP_HIT_FLOOD) top-hit-behind-flood-layout \
                       top-host-pause top-host-pause-punt \
                       top-host-tail-drop top-bucket-choice top-bucket-choice-layout

# Bypass frames behind a 9,212-byte frame dropped without a lookup
# (non-ip), after an ACL miss (acl-deny), or behind random long drops (mixed)
$(TOP_DISCARD_LATENCY): top-discard-latency-%:
	@$(call top_sim,discard-latency-$*,81,discard_latency,discard_latency_$(subst -,_,$*),+DISCARD=$(subst -,_,$*))

# Port 0 hits behind its own SYNs with a SYN flood on port 1, at each MISS_CAP
$(TOP_HIT_FLOOD): top-hit-behind-flood-%:
	@$(call top_sim,hit-behind-flood-$*,82,hit_behind_flood,hit_behind_flood_$*,+MISS_CAP=$* +WATCHDOG=400000)

top-hit-behind-flood-layout:
	@$(call top_sim,hit-behind-flood-layout,82,hit_behind_flood,hit_behind_flood_24,+define+VFW_LAYOUT +MISS_CAP=24 +WATCHDOG=400000)

top-host-pause:
	@$(call top_sim,host-pause,83,host_pause,host_pause,+WATCHDOG=50000)

top-host-pause-punt:
	@$(call top_sim,host-pause-punt,83,host_pause,host_pause_punt,+PUNT=1 +WATCHDOG=50000)

top-host-tail-drop:
	@$(call top_sim,host-tail-drop,84,host_tail_drop,host_tail_drop,+WATCHDOG=50000)

# Refused share of new keys from 60% to 80% of the ways, one fill of 400-key
# batches at the full size
top-bucket-choice:
	@$(call top_sim,bucket-choice,85,bucket_choice,bucket_choice,+WATCHDOG=600000)

# From 50% to 80% at the layout size, four fills of 50-key batches, so that
# the share has about the spread of one fill at the full size
top-bucket-choice-layout:
	@$(call top_sim,bucket-choice-layout,85,bucket_choice,bucket_choice,+define+VFW_LAYOUT +BATCH=50 +FILLS=4 +BAND_LOW=50 +WATCHDOG=600000)

.PHONY: $(TOP_REPAIR_PATH)

TOP_TESTS += $(TOP_REPAIR_PATH)
