# ============================================================================
# tcp.mk : top-level TCP tracking tests
# ============================================================================

TOP_TCP := top-tcp-rst top-tcp-close top-tcp-retransmit top-tcp-scale top-tcp-wrap \
           top-tcp-reopen top-tcp-reopen-deny top-tcp-fcs top-tcp-syn-ack-early \
           top-tcp-merged top-tcp-stateless top-tcp-bidir-sweep

top-tcp-rst:
	@$(call top_sim,tcp-rst,61,tcp_rst,tcp_rst,)

top-tcp-close:
	@$(call top_sim,tcp-close,62,tcp_close,tcp_close,)

top-tcp-retransmit:
	@$(call top_sim,tcp-retransmit,63,tcp_retransmit,tcp_retransmit,)

top-tcp-scale:
	@$(call top_sim,tcp-scale,64,tcp_scale,tcp_scale,)

top-tcp-wrap:
	@$(call top_sim,tcp-wrap,65,tcp_wrap,tcp_wrap,)

top-tcp-reopen:
	@$(call top_sim,tcp-reopen,66,tcp_reopen,tcp_reopen,)

top-tcp-reopen-deny:
	@$(call top_sim,tcp-reopen-deny,67,tcp_reopen_deny,tcp_reopen_deny,)

top-tcp-fcs:
	@$(call top_sim,tcp-fcs,68,tcp_fcs,tcp_fcs,)

top-tcp-syn-ack-early:
	@$(call top_sim,tcp-syn-ack-early,69,tcp_syn_ack_early,tcp_syn_ack_early,)

top-tcp-merged:
	@$(call top_sim,tcp-merged,70,tcp_merged,tcp_merged,)

top-tcp-stateless:
	@$(call top_sim,tcp-stateless,71,tcp_stateless,tcp_stateless,)

top-tcp-bidir-sweep:
	@$(call top_sim,tcp-bidir-sweep,72,tcp_bidir_sweep,tcp_bidir_sweep,)

.PHONY: $(TOP_TCP)

TOP_TESTS += $(TOP_TCP)

# Deliberate faults in a copy of the model, each to be told apart from the
# engine by the scoreboard; about ten minutes, not part of TOP_TESTS
top-tcp-faults:
	python3 dv/top/tcp_faults.py

.PHONY: top-tcp-faults
