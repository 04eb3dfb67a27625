# ============================================================================
# stats.mk : counter, event, register and reset tests at the top
# ============================================================================

STATS_REGS_H := $(TOP_BUILD)/vfw_regs_h.txt

# Header values listed by a program built from the header itself
$(STATS_REGS_H): dv/top/vfw_tb_regs_h.c sw/vfw_regs.h
	@mkdir -p $(TOP_BUILD)
	cc -std=c99 -Wall -Werror -O1 -Isw -o $(TOP_BUILD)/vfw_tb_regs_h dv/top/vfw_tb_regs_h.c
	$(TOP_BUILD)/vfw_tb_regs_h > $@

STATS_REVALIDATED_SEEDS := top-drop-revalidated-73 top-drop-revalidated-74 \
                           top-drop-revalidated-75

# Further seeds outside make ci
STATS_REVALIDATED_EXTRA := top-drop-revalidated-76 top-drop-revalidated-77

STATS_TESTS := top-rule-counters top-rule-counter-burst top-rule-counter-reuse \
               top-event-fields top-event-mask top-event-flood top-control top-reset-stats \
               top-drop-reasons top-rule-counter-retired top-event-delete \
               top-rule-counters-retire top-drop-revalidated $(STATS_REVALIDATED_SEEDS)

# Each with its reason in doc/known_issues.rst
STATS_KNOWN_FAILING :=

# Reads during traffic take a frame as counted once its last TX beat is out
top-rule-counters:
	@$(call top_sim,rule-counters,61,rule_counters,rule_counters,+WATCHDOG=400000 +SENT_ONLY=1)

# The same, and no frame counted before it can have retired
top-rule-counters-retire:
	@$(call top_sim,rule-counters-retire,61,rule_counters,rule_counters,+WATCHDOG=400000 +SENT_ONLY=1 +RETIRE=1)

top-rule-counter-burst:
	@$(call top_sim,rule-counter-burst,62,rule_counter_burst,rule_counter_burst,)

top-rule-counter-reuse:
	@$(call top_sim,rule-counter-reuse,63,rule_counter_reuse,rule_counter_reuse,+WATCHDOG=400000)

top-rule-counter-retired:
	@$(call top_sim,rule-counter-retired,64,rule_counter_retired,rule_counter_retired,)

top-event-fields:
	@$(call top_sim,event-fields,65,event_fields,event_fields,)

top-event-mask:
	@$(call top_sim,event-mask,66,event_mask,event_mask,)

top-event-flood:
	@$(call top_sim,event-flood,67,event_flood,event_flood,)

top-event-delete:
	@$(call top_sim,event-delete,68,event_delete,event_delete,)

top-control: $(STATS_REGS_H)
	@$(call top_sim,control,69,control,control,+REGS_H=$(STATS_REGS_H) +WATCHDOG=2000000)

top-reset-stats:
	@$(call top_sim,reset-stats,70,reset_stats,reset_stats,+WATCHDOG=1500000)

top-drop-reasons:
	@$(call top_sim,drop-reasons,71,drop_reasons,drop_reasons,+WATCHDOG=600000)

# Four revalidating commits of about 35,000 cycles each
top-drop-revalidated:
	@$(call top_sim,drop-revalidated,72,drop_revalidated,drop_revalidated,+WATCHDOG=300000)

$(STATS_REVALIDATED_SEEDS) $(STATS_REVALIDATED_EXTRA): top-drop-revalidated-%:
	@$(call top_sim,drop-revalidated-$*,$*,drop_revalidated,drop_revalidated,+WATCHDOG=300000)

.PHONY: $(STATS_TESTS) $(STATS_KNOWN_FAILING) $(STATS_REVALIDATED_EXTRA)

TOP_TESTS += $(STATS_TESTS)

test-top-known-failing: $(STATS_KNOWN_FAILING)
