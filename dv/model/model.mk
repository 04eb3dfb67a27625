# ============================================================================
# model.mk : flow-state protocol models, run outside CI
# ============================================================================

MODEL_BUILD   := $(BUILD)/model
MODEL_THREADS ?= 2
MODEL_RUN     := MODEL_BUILD=$(MODEL_BUILD) MODEL_THREADS=$(MODEL_THREADS) \
                 bash dv/model/run_variant.sh
MODEL_MSG     := dv/model/flow_msg.m
MODEL_PIPE    := dv/model/flow_pipe.m

# Message model configurations
MSG_BASE  := FRAMES=3 AGING=false COMMITS=0 FLUSHES=0 PRESETS=1
MSG_SWEEP := FRAMES=2 AGING=true  COMMITS=0 FLUSHES=0 PRESETS=2
MSG_WALK  := FRAMES=2 AGING=false COMMITS=1 FLUSHES=0 PRESETS=2
MSG_FLUSH := FRAMES=2 AGING=false COMMITS=0 FLUSHES=1 PRESETS=2

.PHONY: model

# Every variant runs. The target fails if a fixed variant finds an error or a
# plan variant does not fail on its own property.
model:
	@mkdir -p $(MODEL_BUILD)
	@rm -f $(MODEL_BUILD)/summary.txt
	@status=0; \
	$(MODEL_RUN) $(MODEL_MSG) msg_base pass $(MSG_BASE) || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_sweep pass $(MSG_SWEEP) || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_walk pass $(MSG_WALK) || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_flush pass $(MSG_FLUSH) || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_noconn_share \
	  "plain SYN dropped as tcp_no_conn" $(MSG_BASE) PLAN_NOCONN_SHARE=true || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_allow_share \
	  "allowed frame fails its state check" $(MSG_BASE) PLAN_ALLOW_SHARE=true || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_insert_perm \
	  "no slot without a committed originator frame" $(MSG_BASE) PLAN_INSERT_PERM=true || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_age_stale \
	  "aging deletes a slot that is not idle" $(MSG_SWEEP) PLAN_AGE_STALE=true || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_evict_stale \
	  "eviction deletes a slot that is not idle" $(MSG_SWEEP) PLAN_EVICT_STALE=true || status=1; \
	$(MODEL_RUN) $(MODEL_MSG) msg_plan_walk_stale \
	  "slot holds the committed state" $(MSG_WALK) PLAN_WALK_STALE=true || status=1; \
	$(MODEL_RUN) $(MODEL_PIPE) pipe pass || status=1; \
	$(MODEL_RUN) $(MODEL_PIPE) pipe_no_forward \
	  "entry released with an update lost" FORWARD=false SEEN_AGE=8 || status=1; \
	$(MODEL_RUN) $(MODEL_PIPE) pipe_short_parse \
	  "check misses an earlier frame of its port" PARSE=2 || status=1; \
	$(MODEL_RUN) $(MODEL_PIPE) pipe_seen_age_2 \
	  "check misses an update whose last beat is old" SEEN_AGE=2 || status=1; \
	cat $(MODEL_BUILD)/summary.txt; \
	exit $$status
