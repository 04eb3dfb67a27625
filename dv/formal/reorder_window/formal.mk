# ============================================================================
# formal.mk : reorder window order proof at depth 4
# ============================================================================

FORMAL += formal-reorder_window

REORDER_WINDOW_BUILD := $(BUILD)/formal/reorder_window

# Unbounded proof by k-induction (k = 20) and a cover run of 24 steps. Both
# tasks must end in PASS.
formal-reorder_window:
	@mkdir -p $(REORDER_WINDOW_BUILD)
	sby -f -d $(REORDER_WINDOW_BUILD)/prove dv/formal/reorder_window/reorder_window.sby prove
	sby -f -d $(REORDER_WINDOW_BUILD)/cover dv/formal/reorder_window/reorder_window.sby cover
	grep -q "^PASS" $(REORDER_WINDOW_BUILD)/prove/status
	grep -q "^PASS" $(REORDER_WINDOW_BUILD)/cover/status
